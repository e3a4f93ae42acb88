// =============================================================================
// qm_ref.h : transaction-level reference model of Quamash-TBR
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "qm_shader_fn.h"

namespace qm {

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
constexpr int kTilePixels    = 32;
constexpr int kSamples       = 4;
constexpr int kTileSamples   = kTilePixels * kTilePixels * kSamples;
constexpr int kMaxInstances  = 4;
constexpr int kDescBytes     = 384;
constexpr int kStateBytes    = 32;
constexpr int kBlockBytes    = 128;
constexpr int kBlockTris     = 8;
constexpr int kBlockVerts    = 10;

constexpr uint8_t kFlagColorLoad  = 0x01;
constexpr uint8_t kFlagZsLoad     = 0x02;
constexpr uint8_t kFlagStoreColor = 0x04;
constexpr uint8_t kFlagStoreSamp  = 0x08;
constexpr uint8_t kFlagStoreZs    = 0x10;

constexpr uint8_t kFormatRgba8    = 0;
constexpr uint8_t kFormatRgba16f  = 1;

constexpr int kSampleX[4] = {6, 14, 2, 10};
constexpr int kSampleY[4] = {2, 6, 10, 14};

// -----------------------------------------------------------------------------
// Job descriptor and state table
// -----------------------------------------------------------------------------
struct InstanceDesc {
  uint64_t ring_addr   = 0;
  uint32_t ring_size   = 64;
  uint32_t list_wm     = 0;
  uint64_t prim_base   = 0;
  uint32_t prim_blocks = 0;
  uint32_t prim_wm     = 0;
  uint64_t rec_base    = 0;
  uint64_t bmp_base    = 0;
};

struct JobDesc {
  uint16_t width      = 64;
  uint16_t height     = 64;
  uint8_t  format     = kFormatRgba8;
  uint8_t  flags      = kFlagStoreColor;
  uint8_t  insts      = 1;
  uint64_t clear      = 0;
  uint32_t zclear     = 0xffffff;
  uint8_t  sclear     = 0;
  uint32_t window     = 1024;
  uint64_t color_addr = 0;
  uint32_t pitch      = 0;
  uint64_t samp_addr  = 0;
  uint64_t zs_addr    = 0;
  uint64_t st_addr    = 0;
  uint16_t st_count   = 1;
  InstanceDesc inst[kMaxInstances];

  void encode(uint8_t *bytes) const;
  static JobDesc decode(const uint8_t *bytes);
};

struct StencilFace {
  uint8_t func  = 7;
  uint8_t ref   = 0;
  uint8_t rmask = 0xff;
  uint8_t wmask = 0xff;
  uint8_t fail  = 0;
  uint8_t zfail = 0;
  uint8_t zpass = 0;
};

struct StateEntry {
  uint8_t     cull       = 0;
  bool        front_cw   = false;
  bool        scissor_en = false;
  uint16_t    sx0 = 0, sy0 = 0, sx1 = 0, sy1 = 0;
  bool        ztest      = false;
  uint8_t     zfunc      = 7;
  bool        zwrite     = false;
  bool        sten       = false;
  StencilFace sfront;
  StencilFace sback;
  bool        discard    = false;
  bool        zout       = false;
  bool        blend_en   = false;
  uint8_t     srcc = 1, dstc = 0, opc = 0;
  uint8_t     srca = 1, dsta = 0, opa = 0;
  uint8_t     wmask      = 0xf;
  uint16_t    constant[4] = {0, 0, 0, 0};

  void encode(uint8_t *bytes) const;
  static StateEntry decode(const uint8_t *bytes);
};

// -----------------------------------------------------------------------------
// Triangle input
// -----------------------------------------------------------------------------
struct Vertex {
  int32_t  x = 0;  // signed 16.8
  int32_t  y = 0;
  uint32_t z = 0;  // unorm24
  bool operator==(const Vertex &o) const { return x == o.x && y == o.y && z == o.z; }
};

struct InputBeat {
  bool     marker = false;
  bool     last   = false;
  uint32_t seq    = 0;
  uint8_t  state  = 0;
  Vertex   v[3];

  void to_tdata(uint32_t words[8]) const;
  static InputBeat from_tdata(const uint32_t words[8], bool tuser, bool tlast);
};

// -----------------------------------------------------------------------------
// Geometry (numeric definitions)
// -----------------------------------------------------------------------------
struct Box {
  int32_t x0 = 0, y0 = 0, x1 = -1, y1 = -1;  // inclusive
  bool empty() const { return x1 < x0 || y1 < y0; }
};

struct Edge {
  int64_t a = 0, b = 0, c = 0;
  bool top_left = false;
  int64_t biased(int64_t x, int64_t y) const { return a * x + b * y + c - (top_left ? 0 : 1); }
};

struct Setup {
  int64_t area2  = 0;
  bool    front  = false;
  bool    culled = false;
  Box     pixel_box;
  Box     tile_box;
  Vertex  v[3];  // after the exchange, area2 > 0
  Edge    edge[3];
  int64_t area_pos = 0;
  __int128 gx = 0, gy = 0;  // depth slopes with 27 fraction bits
};

Setup triangle_setup(const InputBeat &tri, const StateEntry &state, int width, int height);
bool sample_covered(const Setup &setup, int px, int py, int sample);
bool tile_listed(const Setup &setup, int tx, int ty);
uint32_t plane_depth(const Setup &setup, int px, int py, int sample);

// -----------------------------------------------------------------------------
// Tile ownership
// -----------------------------------------------------------------------------
int tile_owner(int insts, int tx, int ty);
uint32_t tile_order(int insts, int tx, int ty);

// -----------------------------------------------------------------------------
// Parameter buffer and lists
// -----------------------------------------------------------------------------
struct ListEntry {
  uint32_t seq = 0;
  uint32_t ref = 0;
  bool operator==(const ListEntry &o) const { return seq == o.seq && ref == o.ref; }
  bool operator<(const ListEntry &o) const { return seq < o.seq || (seq == o.seq && ref < o.ref); }
};

struct PrimBlock {
  std::vector<uint32_t> tri_words;
  std::vector<Vertex>   verts;
  void encode(uint8_t *bytes) const;
};

struct BinnerEpoch {
  std::vector<PrimBlock>                      blocks;
  std::map<uint32_t, std::vector<ListEntry>>  lists;  // tile index 256 ty + tx
};

// -----------------------------------------------------------------------------
// Job, surfaces and results
// -----------------------------------------------------------------------------
struct TileColor {
  std::array<uint64_t, kTileSamples> sample;
};

struct TileZs {
  std::array<uint32_t, kTileSamples> sample;  // stencil in 31:24, depth in 23:0
};

struct Job {
  JobDesc                 desc;
  std::vector<StateEntry> states;
  std::vector<InputBeat>  stream[kMaxInstances];
  std::vector<uint32_t>   cuts;  // epoch boundaries, increasing
  ShaderKnobs             shader;

  // Load sources, absent tiles read as zero
  std::unordered_map<uint32_t, TileColor> load_color;
  std::unordered_map<uint32_t, TileZs>    load_zs;
};

// Discard errors are counted at the tile owner. A quad whose samples all
// fail an early test may never reach the shader, so only bad_discard_passing
// is certain to raise the error.
struct ErrorCounts {
  uint32_t seq_drops           = 0;
  uint32_t state_drops         = 0;
  uint8_t  last_drop_cause     = 0;  // 1 sequence, 2 state handle
  uint32_t bad_discard_quads   = 0;
  uint32_t bad_discard_passing = 0;
};

// Countable events per instance. Binning figures belong to the binner of the
// stream, render figures to the tile owner. Quads are those with coverage, so
// they equal the dispatched quads only when no early test removes a quad.
struct EventCounts {
  uint32_t triangles      = 0;  // triangle beats taken up to TLAST
  uint32_t markers        = 0;
  uint32_t dropped        = 0;
  uint32_t accepted       = 0;
  uint32_t culled_area    = 0;  // zero area
  uint32_t culled_facing  = 0;  // cull mode, nonzero area
  uint32_t culled_guard   = 0;  // vertex box outside the target
  uint32_t culled_scissor = 0;  // box empty only after the scissor
  uint32_t binned         = 0;  // triangles written to primitive blocks
  uint32_t prim_blocks    = 0;
  uint32_t list_blocks    = 0;
  uint32_t tile_refs      = 0;  // list entries
  uint32_t partial_renders = 0;
  uint32_t tiles_rendered = 0;
  uint32_t tiles_touched  = 0;
  uint32_t tiles_cleared  = 0;  // color or depth cleared
  uint32_t tiles_loaded   = 0;  // color or depth loaded
  uint32_t color_loaded   = 0;
  uint32_t tiles_stored   = 0;  // tiles with any store
  uint64_t quads          = 0;
};

// One tile command of a render phase
struct TileCommand {
  uint32_t tile       = 0;  // 256 ty + tx
  bool     touched    = false;
  bool     color_load = false;
  bool     zs_load    = false;
  bool     partial    = false;
  bool     last       = false;
};

// Cover counts of the binning and pixel paths. A primitive block is closed
// by the triangle that opens the next one, for its ninth slot, its eleventh
// vertex or both. Factors and operations count only where they reach a
// written channel, so min and max leave the factors out.
struct CoverCounts {
  uint32_t closed_by_slot   = 0;
  uint32_t closed_by_vertex = 0;
  uint32_t closed_by_both   = 0;
  uint16_t color_factors    = 0;  // bit per factor code, source or destination
  uint16_t alpha_factors    = 0;
  uint8_t  color_ops        = 0;
  uint8_t  alpha_ops        = 0;
  uint8_t  stencil_ops      = 0;  // applied with a nonzero write mask
};

enum CullReason { kCullNone = 0, kCullArea = 1, kCullFacing = 2, kCullGuard = 3, kCullScissor = 4 };
int cull_reason(const InputBeat &tri, const StateEntry &state, int width, int height);
uint32_t list_blocks_of(const std::vector<ListEntry> &list);

struct Fragment {
  uint32_t seq;
  int      instance;
  InputBeat tri;
};

class RefModel {
 public:
  explicit RefModel(const Job &job);
  void run();

  // Binning results per binner and epoch
  int epochs() const { return (int)job_.cuts.size() + 1; }
  const BinnerEpoch &binned(int instance, int epoch) const { return binned_[instance][epoch]; }
  const ErrorCounts &errors(int instance) const { return errors_[instance]; }
  uint32_t bad_discard_quads() const { return bad_discard_quads_; }

  // Tile commands of render phase `epoch` at one owner, in scan order, and
  // the event counts of one instance over the whole job
  std::vector<TileCommand> tile_commands(int instance, int epoch) const;
  const EventCounts &events(int instance) const { return events_[instance]; }
  const CoverCounts &cover() const { return cover_; }

  // Final images
  int tiles_x() const { return (job_.desc.width + 31) / 32; }
  int tiles_y() const { return (job_.desc.height + 31) / 32; }
  uint64_t color_sample(int x, int y, int sample) const;
  uint32_t zs_sample(int x, int y, int sample) const;
  uint64_t resolved(int x, int y) const;
  bool tile_rendered(int tx, int ty) const;

  // Accepted triangles in global sequence order
  const std::vector<Fragment> &accepted() const { return accepted_; }

  const Job &job() const { return job_; }

  // Rendering of one quad, shared with the order-independence test
  struct QuadWork {
    uint32_t seq;
    uint8_t  state;
    bool     front;
    int      x, y;      // top-left pixel of the quad
    uint16_t mask;      // coverage
    uint32_t depth[16]; // plane depth per sample
  };
  std::vector<QuadWork> quads_of(const Fragment &frag) const;
  void apply_quad(const QuadWork &quad, const PixelShade shade[4]);

 private:
  void bin_stream(int instance);
  void bin_triangle(int instance, const InputBeat &beat, int &open_epoch, bool &block_open);
  void render();
  void count_tiles();
  void note_blend(const StateEntry &st);
  TileColor &color_tile(uint32_t tile);
  TileZs &zs_tile(uint32_t tile);
  const TileColor *find_color(uint32_t tile) const;
  const TileZs *find_zs(uint32_t tile) const;
  int epoch_of(uint32_t seq) const;

  Job job_;
  std::vector<BinnerEpoch> binned_[kMaxInstances];
  ErrorCounts errors_[kMaxInstances];
  EventCounts events_[kMaxInstances];
  CoverCounts cover_;
  uint32_t bad_discard_quads_ = 0;
  std::vector<Fragment> accepted_;
  std::unordered_map<uint32_t, TileColor> color_;
  std::unordered_map<uint32_t, TileZs> zs_;
};

// -----------------------------------------------------------------------------
// Pixel operations
// -----------------------------------------------------------------------------
bool depth_compare(uint8_t func, uint32_t incoming, uint32_t stored);
uint8_t stencil_op(uint8_t op, uint8_t stored, uint8_t ref);
uint16_t blend_channel16(uint8_t op, uint8_t src_factor, uint8_t dst_factor, int channel,
                         const uint16_t src[4], const uint16_t dst[4], const uint16_t cst[4]);
uint8_t f16_to_unorm8(uint16_t h);
uint64_t blend_rgba16f(const StateEntry &state, uint64_t src, uint64_t dst);
uint32_t blend_rgba8(const StateEntry &state, uint64_t src, uint32_t dst);
uint32_t rgba16f_to_rgba8(uint64_t color);
uint64_t resolve_rgba16f(const uint64_t samples[4]);
uint32_t resolve_rgba8(const uint32_t samples[4]);

// -----------------------------------------------------------------------------
// Scene files
// -----------------------------------------------------------------------------
bool load_scene(const std::string &path, Job &job, std::string &error);

}  // namespace qm
