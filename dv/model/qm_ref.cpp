// =============================================================================
// qm_ref.cpp : binning, coverage and ordered rendering
// =============================================================================
#include "qm_ref.h"

#include <algorithm>
#include <functional>

namespace qm {

// -----------------------------------------------------------------------------
// Little-endian bit fields
// -----------------------------------------------------------------------------
static void put_bits(uint8_t *bytes, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint8_t mask = (uint8_t)(1u << (bit & 7));
    if ((value >> i) & 1)
      bytes[bit >> 3] |= mask;
    else
      bytes[bit >> 3] &= (uint8_t)~mask;
  }
}

static uint64_t get_bits(const uint8_t *bytes, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((bytes[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return value;
}

static int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  return (int64_t)((value ^ sign) - sign);
}

static void put_le(uint8_t *bytes, int offset, int size, uint64_t value) {
  for (int i = 0; i < size; i++) bytes[offset + i] = (uint8_t)(value >> (8 * i));
}

static uint64_t get_le(const uint8_t *bytes, int offset, int size) {
  uint64_t value = 0;
  for (int i = 0; i < size; i++) value |= (uint64_t)bytes[offset + i] << (8 * i);
  return value;
}

// -----------------------------------------------------------------------------
// Descriptor
// -----------------------------------------------------------------------------
void JobDesc::encode(uint8_t *bytes) const {
  std::fill(bytes, bytes + kDescBytes, 0);
  put_le(bytes, 0x000, 2, width);
  put_le(bytes, 0x002, 2, height);
  put_le(bytes, 0x004, 1, format);
  put_le(bytes, 0x005, 1, flags);
  put_le(bytes, 0x006, 1, insts);
  put_le(bytes, 0x008, 8, clear);
  put_le(bytes, 0x010, 4, zclear & 0xffffff);
  put_le(bytes, 0x014, 1, sclear);
  put_le(bytes, 0x018, 4, window);
  put_le(bytes, 0x020, 8, color_addr);
  put_le(bytes, 0x028, 4, pitch);
  put_le(bytes, 0x030, 8, samp_addr);
  put_le(bytes, 0x038, 8, zs_addr);
  put_le(bytes, 0x040, 8, st_addr);
  put_le(bytes, 0x048, 2, st_count);
  for (int i = 0; i < kMaxInstances; i++) {
    int base = 0x080 + 64 * i;
    put_le(bytes, base + 0x00, 8, inst[i].ring_addr);
    put_le(bytes, base + 0x08, 4, inst[i].ring_size);
    put_le(bytes, base + 0x0c, 4, inst[i].list_wm);
    put_le(bytes, base + 0x10, 8, inst[i].prim_base);
    put_le(bytes, base + 0x18, 4, inst[i].prim_blocks);
    put_le(bytes, base + 0x1c, 4, inst[i].prim_wm);
    put_le(bytes, base + 0x20, 8, inst[i].rec_base);
    put_le(bytes, base + 0x28, 8, inst[i].bmp_base);
  }
}

JobDesc JobDesc::decode(const uint8_t *bytes) {
  JobDesc d;
  d.width      = (uint16_t)get_le(bytes, 0x000, 2);
  d.height     = (uint16_t)get_le(bytes, 0x002, 2);
  d.format     = (uint8_t)get_le(bytes, 0x004, 1);
  d.flags      = (uint8_t)get_le(bytes, 0x005, 1);
  d.insts      = (uint8_t)get_le(bytes, 0x006, 1);
  d.clear      = get_le(bytes, 0x008, 8);
  d.zclear     = (uint32_t)get_le(bytes, 0x010, 4) & 0xffffff;
  d.sclear     = (uint8_t)get_le(bytes, 0x014, 1);
  d.window     = (uint32_t)get_le(bytes, 0x018, 4);
  d.color_addr = get_le(bytes, 0x020, 8);
  d.pitch      = (uint32_t)get_le(bytes, 0x028, 4);
  d.samp_addr  = get_le(bytes, 0x030, 8);
  d.zs_addr    = get_le(bytes, 0x038, 8);
  d.st_addr    = get_le(bytes, 0x040, 8);
  d.st_count   = (uint16_t)get_le(bytes, 0x048, 2);
  for (int i = 0; i < kMaxInstances; i++) {
    int base = 0x080 + 64 * i;
    d.inst[i].ring_addr   = get_le(bytes, base + 0x00, 8);
    d.inst[i].ring_size   = (uint32_t)get_le(bytes, base + 0x08, 4);
    d.inst[i].list_wm     = (uint32_t)get_le(bytes, base + 0x0c, 4);
    d.inst[i].prim_base   = get_le(bytes, base + 0x10, 8);
    d.inst[i].prim_blocks = (uint32_t)get_le(bytes, base + 0x18, 4);
    d.inst[i].prim_wm     = (uint32_t)get_le(bytes, base + 0x1c, 4);
    d.inst[i].rec_base    = get_le(bytes, base + 0x20, 8);
    d.inst[i].bmp_base    = get_le(bytes, base + 0x28, 8);
  }
  return d;
}

// -----------------------------------------------------------------------------
// State entry
// -----------------------------------------------------------------------------
static void put_face(uint8_t *bytes, int lsb, const StencilFace &f) {
  put_bits(bytes, lsb + 0, 3, f.func);
  put_bits(bytes, lsb + 3, 8, f.ref);
  put_bits(bytes, lsb + 11, 8, f.rmask);
  put_bits(bytes, lsb + 19, 8, f.wmask);
  put_bits(bytes, lsb + 27, 3, f.fail);
  put_bits(bytes, lsb + 30, 3, f.zfail);
  put_bits(bytes, lsb + 33, 3, f.zpass);
}

static StencilFace get_face(const uint8_t *bytes, int lsb) {
  StencilFace f;
  f.func  = (uint8_t)get_bits(bytes, lsb + 0, 3);
  f.ref   = (uint8_t)get_bits(bytes, lsb + 3, 8);
  f.rmask = (uint8_t)get_bits(bytes, lsb + 11, 8);
  f.wmask = (uint8_t)get_bits(bytes, lsb + 19, 8);
  f.fail  = (uint8_t)get_bits(bytes, lsb + 27, 3);
  f.zfail = (uint8_t)get_bits(bytes, lsb + 30, 3);
  f.zpass = (uint8_t)get_bits(bytes, lsb + 33, 3);
  return f;
}

void StateEntry::encode(uint8_t *bytes) const {
  std::fill(bytes, bytes + kStateBytes, 0);
  put_bits(bytes, 0, 2, cull);
  put_bits(bytes, 2, 1, front_cw);
  put_bits(bytes, 3, 1, scissor_en);
  put_bits(bytes, 4, 14, sx0);
  put_bits(bytes, 18, 14, sy0);
  put_bits(bytes, 32, 14, sx1);
  put_bits(bytes, 46, 14, sy1);
  put_bits(bytes, 60, 1, ztest);
  put_bits(bytes, 61, 3, zfunc);
  put_bits(bytes, 64, 1, zwrite);
  put_bits(bytes, 65, 1, sten);
  put_face(bytes, 66, sfront);
  put_face(bytes, 102, sback);
  put_bits(bytes, 138, 1, discard);
  put_bits(bytes, 139, 1, zout);
  put_bits(bytes, 140, 1, blend_en);
  put_bits(bytes, 141, 4, srcc);
  put_bits(bytes, 145, 4, dstc);
  put_bits(bytes, 149, 3, opc);
  put_bits(bytes, 152, 4, srca);
  put_bits(bytes, 156, 4, dsta);
  put_bits(bytes, 160, 3, opa);
  put_bits(bytes, 163, 4, wmask);
  for (int c = 0; c < 4; c++) put_bits(bytes, 176 + 16 * c, 16, constant[c]);
}

StateEntry StateEntry::decode(const uint8_t *bytes) {
  StateEntry s;
  s.cull       = (uint8_t)get_bits(bytes, 0, 2);
  s.front_cw   = get_bits(bytes, 2, 1);
  s.scissor_en = get_bits(bytes, 3, 1);
  s.sx0        = (uint16_t)get_bits(bytes, 4, 14);
  s.sy0        = (uint16_t)get_bits(bytes, 18, 14);
  s.sx1        = (uint16_t)get_bits(bytes, 32, 14);
  s.sy1        = (uint16_t)get_bits(bytes, 46, 14);
  s.ztest      = get_bits(bytes, 60, 1);
  s.zfunc      = (uint8_t)get_bits(bytes, 61, 3);
  s.zwrite     = get_bits(bytes, 64, 1);
  s.sten       = get_bits(bytes, 65, 1);
  s.sfront     = get_face(bytes, 66);
  s.sback      = get_face(bytes, 102);
  s.discard    = get_bits(bytes, 138, 1);
  s.zout       = get_bits(bytes, 139, 1);
  s.blend_en   = get_bits(bytes, 140, 1);
  s.srcc       = (uint8_t)get_bits(bytes, 141, 4);
  s.dstc       = (uint8_t)get_bits(bytes, 145, 4);
  s.opc        = (uint8_t)get_bits(bytes, 149, 3);
  s.srca       = (uint8_t)get_bits(bytes, 152, 4);
  s.dsta       = (uint8_t)get_bits(bytes, 156, 4);
  s.opa        = (uint8_t)get_bits(bytes, 160, 3);
  s.wmask      = (uint8_t)get_bits(bytes, 163, 4);
  for (int c = 0; c < 4; c++) s.constant[c] = (uint16_t)get_bits(bytes, 176 + 16 * c, 16);
  return s;
}

// -----------------------------------------------------------------------------
// Triangle beat
// -----------------------------------------------------------------------------
void InputBeat::to_tdata(uint32_t words[8]) const {
  uint8_t bytes[32] = {0};
  if (!marker) {
    for (int k = 0; k < 3; k++) {
      put_bits(bytes, 72 * k + 0, 24, (uint32_t)v[k].x);
      put_bits(bytes, 72 * k + 24, 24, (uint32_t)v[k].y);
      put_bits(bytes, 72 * k + 48, 24, v[k].z);
    }
    put_bits(bytes, 248, 8, state);
  }
  put_bits(bytes, 216, 32, seq);
  for (int w = 0; w < 8; w++) words[w] = (uint32_t)get_le(bytes, 4 * w, 4);
}

InputBeat InputBeat::from_tdata(const uint32_t words[8], bool tuser, bool tlast) {
  uint8_t bytes[32];
  for (int w = 0; w < 8; w++) put_le(bytes, 4 * w, 4, words[w]);
  InputBeat beat;
  beat.marker = tuser;
  beat.last   = tlast;
  beat.seq    = (uint32_t)get_bits(bytes, 216, 32);
  if (!tuser) {
    for (int k = 0; k < 3; k++) {
      beat.v[k].x = (int32_t)sign_extend(get_bits(bytes, 72 * k + 0, 24), 24);
      beat.v[k].y = (int32_t)sign_extend(get_bits(bytes, 72 * k + 24, 24), 24);
      beat.v[k].z = (uint32_t)get_bits(bytes, 72 * k + 48, 24);
    }
    beat.state = (uint8_t)get_bits(bytes, 248, 8);
  }
  return beat;
}

// -----------------------------------------------------------------------------
// Primitive block
// -----------------------------------------------------------------------------
void PrimBlock::encode(uint8_t *bytes) const {
  std::fill(bytes, bytes + kBlockBytes, 0);
  bytes[0] = (uint8_t)tri_words.size();
  bytes[1] = (uint8_t)verts.size();
  for (size_t k = 0; k < tri_words.size(); k++) put_le(bytes, 4 + 4 * (int)k, 4, tri_words[k]);
  for (size_t k = 0; k < verts.size(); k++) {
    int base = 36 + 9 * (int)k;
    put_le(bytes, base + 0, 3, (uint32_t)verts[k].x & 0xffffff);
    put_le(bytes, base + 3, 3, (uint32_t)verts[k].y & 0xffffff);
    put_le(bytes, base + 6, 3, verts[k].z);
  }
}

// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------
static __int128 floor_div(__int128 numerator, __int128 denominator) {
  __int128 q = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) q--;
  return q;
}

static int64_t floor_div256(int64_t value) { return value >= 0 ? value / 256 : -((-value + 255) / 256); }

Setup triangle_setup(const InputBeat &tri, const StateEntry &state, int width, int height) {
  Setup s;
  const Vertex *v = tri.v;
  int64_t x0 = v[0].x, y0 = v[0].y, x1 = v[1].x, y1 = v[1].y, x2 = v[2].x, y2 = v[2].y;
  s.area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0);
  s.front = (s.area2 > 0 && state.front_cw) || (s.area2 < 0 && !state.front_cw);

  // Pixel and tile boxes
  Box box;
  box.x0 = (int32_t)std::max<int64_t>(floor_div256(std::min({x0, x1, x2})), 0);
  box.y0 = (int32_t)std::max<int64_t>(floor_div256(std::min({y0, y1, y2})), 0);
  box.x1 = (int32_t)std::min<int64_t>(floor_div256(std::max({x0, x1, x2})), width - 1);
  box.y1 = (int32_t)std::min<int64_t>(floor_div256(std::max({y0, y1, y2})), height - 1);
  if (state.scissor_en) {
    box.x0 = std::max<int32_t>(box.x0, state.sx0);
    box.y0 = std::max<int32_t>(box.y0, state.sy0);
    box.x1 = std::min<int32_t>(box.x1, (int32_t)state.sx1 - 1);
    box.y1 = std::min<int32_t>(box.y1, (int32_t)state.sy1 - 1);
  }
  s.pixel_box = box;
  if (!box.empty()) {
    s.tile_box.x0 = box.x0 >> 5;
    s.tile_box.y0 = box.y0 >> 5;
    s.tile_box.x1 = box.x1 >> 5;
    s.tile_box.y1 = box.y1 >> 5;
  }

  // Culling
  bool cull_facing = (state.cull == 1 && !s.front) || (state.cull == 2 && s.front) || state.cull == 3;
  s.culled = s.area2 == 0 || cull_facing || box.empty();

  // Edges on the clockwise winding
  s.v[0] = v[0];
  s.v[1] = s.area2 < 0 ? v[2] : v[1];
  s.v[2] = s.area2 < 0 ? v[1] : v[2];
  s.area_pos = s.area2 < 0 ? -s.area2 : s.area2;
  static const int from[3] = {1, 2, 0};
  static const int to[3]   = {2, 0, 1};
  for (int e = 0; e < 3; e++) {
    const Vertex &a = s.v[from[e]];
    const Vertex &b = s.v[to[e]];
    Edge &edge = s.edge[e];
    edge.a = (int64_t)a.y - b.y;
    edge.b = (int64_t)b.x - a.x;
    edge.c = (int64_t)a.x * b.y - (int64_t)b.x * a.y;
    edge.top_left = edge.a > 0 || (edge.a == 0 && edge.b > 0);
  }

  // Depth slopes
  if (s.area_pos) {
    __int128 dz1 = (__int128)s.v[1].z - s.v[0].z;
    __int128 dz2 = (__int128)s.v[2].z - s.v[0].z;
    __int128 nx = s.edge[1].a * dz1 + s.edge[2].a * dz2;
    __int128 ny = s.edge[1].b * dz1 + s.edge[2].b * dz2;
    s.gx = floor_div(nx * ((__int128)1 << 27), s.area_pos);
    s.gy = floor_div(ny * ((__int128)1 << 27), s.area_pos);
  }
  return s;
}

bool sample_covered(const Setup &s, int px, int py, int sample) {
  if (px < s.pixel_box.x0 || px > s.pixel_box.x1 || py < s.pixel_box.y0 || py > s.pixel_box.y1)
    return false;
  int64_t x = 256 * (int64_t)px + 16 * kSampleX[sample];
  int64_t y = 256 * (int64_t)py + 16 * kSampleY[sample];
  for (int e = 0; e < 3; e++)
    if (s.edge[e].biased(x, y) < 0) return false;
  return true;
}

bool tile_listed(const Setup &s, int tx, int ty) {
  if (s.culled) return false;
  if (tx < s.tile_box.x0 || tx > s.tile_box.x1 || ty < s.tile_box.y0 || ty > s.tile_box.y1)
    return false;
  int64_t xlo = 8192 * (int64_t)tx + 32, xhi = 8192 * (int64_t)tx + 8160;
  int64_t ylo = 8192 * (int64_t)ty + 32, yhi = 8192 * (int64_t)ty + 8160;
  for (int e = 0; e < 3; e++) {
    const Edge &edge = s.edge[e];
    int64_t x = edge.a > 0 ? xhi : xlo;
    int64_t y = edge.b > 0 ? yhi : ylo;
    if (edge.biased(x, y) < 0) return false;
  }
  return true;
}

// Depth plane at the tile origin, then evaluated at the sample modulo 2^48
uint32_t plane_depth(const Setup &s, int px, int py, int sample) {
  const __int128 mask48 = ((__int128)1 << 48) - 1;
  int tx = px >> 5, ty = py >> 5;
  __int128 gx = s.gx, gy = s.gy;
  __int128 pc = ((__int128)s.v[0].z << 27) + gx * (8192 * (__int128)tx - s.v[0].x) +
                gy * (8192 * (__int128)ty - s.v[0].y);
  __int128 za = (gx >> 3) & mask48;
  __int128 zb = (gy >> 3) & mask48;
  __int128 zc = (pc >> 7) & mask48;

  __int128 u = 16 * (px - 32 * tx) + kSampleX[sample];
  __int128 v = 16 * (py - 32 * ty) + kSampleY[sample];
  __int128 t = (zc + za * u + zb * v) & mask48;
  if (t >> 47) t -= (__int128)1 << 48;
  __int128 z = (t + ((__int128)1 << 19)) >> 20;
  if (z < 0) return 0;
  if (z > 0xffffff) return 0xffffff;
  return (uint32_t)z;
}

// -----------------------------------------------------------------------------
// Ownership
// -----------------------------------------------------------------------------
int cull_reason(const InputBeat &tri, const StateEntry &state, int width, int height) {
  Setup s = triangle_setup(tri, state, width, height);
  if (!s.culled) return kCullNone;
  if (s.area2 == 0) return kCullArea;
  bool facing = (state.cull == 1 && !s.front) || (state.cull == 2 && s.front) || state.cull == 3;
  if (facing) return kCullFacing;
  StateEntry open = state;
  open.scissor_en = false;
  return triangle_setup(tri, open, width, height).pixel_box.empty() ? kCullGuard : kCullScissor;
}

// Blocks of one list: 124 entry bytes per block, and an entry never straddles
static uint32_t varint_bytes(uint32_t value) {
  uint32_t bytes = 1;
  while (value >= 128) {
    value >>= 7;
    bytes++;
  }
  return bytes;
}

uint32_t list_blocks_of(const std::vector<ListEntry> &list) {
  if (list.empty()) return 0;
  uint32_t blocks = 1, used = 0, seq = 0xffffffffu, ref = 0;
  for (const ListEntry &e : list) {
    uint32_t size = varint_bytes(e.seq - seq) + varint_bytes(e.ref - ref);
    if (used + size > 124) {
      blocks++;
      used = 0;
    }
    used += size;
    seq = e.seq;
    ref = e.ref;
  }
  return blocks;
}

int tile_owner(int insts, int tx, int ty) {
  if (insts == 4) return (tx & 1) + 2 * (ty & 1);
  if (insts == 2) return (tx + ty) & 1;
  return 0;
}

uint32_t tile_order(int insts, int tx, int ty) {
  if (insts == 4) return 128 * (uint32_t)(ty >> 1) + (uint32_t)(tx >> 1);
  if (insts == 2) return 128 * (uint32_t)ty + (uint32_t)(tx >> 1);
  return 256 * (uint32_t)ty + (uint32_t)tx;
}

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
RefModel::RefModel(const Job &job) : job_(job) {}

int RefModel::epoch_of(uint32_t seq) const {
  int epoch = 0;
  while (epoch < (int)job_.cuts.size() && seq >= job_.cuts[epoch]) epoch++;
  return epoch;
}

void RefModel::run() {
  accepted_.clear();
  color_.clear();
  zs_.clear();
  bad_discard_quads_ = 0;
  cover_ = CoverCounts();
  for (int i = 0; i < kMaxInstances; i++) {
    binned_[i].assign(epochs(), BinnerEpoch());
    errors_[i] = ErrorCounts();
    events_[i] = EventCounts();
  }
  for (int i = 0; i < job_.desc.insts && i < kMaxInstances; i++) bin_stream(i);
  std::sort(accepted_.begin(), accepted_.end(),
            [](const Fragment &a, const Fragment &b) { return a.seq < b.seq; });
  render();
  count_tiles();
}

void RefModel::bin_stream(int instance) {
  const JobDesc &d = job_.desc;
  bool have_prev = false;
  uint32_t prev = 0;
  int open_epoch = -1;
  bool block_open = false;

  EventCounts &count = events_[instance];
  for (const InputBeat &beat : job_.stream[instance]) {
    bool last = beat.last;
    if (beat.marker) {
      count.markers++;
    } else {
      count.triangles++;
    }

    // Input errors drop the beat and leave the previous number alone
    if (have_prev && beat.seq <= prev) {
      errors_[instance].seq_drops++;
      errors_[instance].last_drop_cause = 1;
      count.dropped++;
    } else if (!beat.marker && (beat.state >= d.st_count || beat.state >= job_.states.size())) {
      errors_[instance].state_drops++;
      errors_[instance].last_drop_cause = 2;
      count.dropped++;
    } else {
      prev = beat.seq;
      have_prev = true;
      if (!beat.marker) {
        count.accepted++;
        accepted_.push_back({beat.seq, instance, beat});
        bin_triangle(instance, beat, open_epoch, block_open);
      }
    }
    if (last) break;
  }
}

void RefModel::bin_triangle(int instance, const InputBeat &beat, int &open_epoch, bool &block_open) {
  const JobDesc &d = job_.desc;
  Setup s = triangle_setup(beat, job_.states[beat.state], d.width, d.height);
  EventCounts &count = events_[instance];
  switch (cull_reason(beat, job_.states[beat.state], d.width, d.height)) {
    case kCullArea:   count.culled_area++; return;
    case kCullFacing: count.culled_facing++; return;
    case kCullGuard:  count.culled_guard++; return;
    case kCullScissor: count.culled_scissor++; return;
    default:          break;
  }
  count.binned++;
  int epoch = epoch_of(beat.seq);
  BinnerEpoch &be = binned_[instance][epoch];
  if (epoch != open_epoch) {
    open_epoch = epoch;
    block_open = false;
  }

  // Primitive block packing with vertex reuse
  int needed = 0;
  for (int k = 0; k < 3; k++) {
    bool found = false;
    if (block_open)
      for (const Vertex &vx : be.blocks.back().verts) found |= vx == beat.v[k];
    for (int j = 0; j < k; j++) found |= beat.v[j] == beat.v[k];
    if (!found) needed++;
  }
  bool slots_full = block_open && be.blocks.back().tri_words.size() == kBlockTris;
  bool verts_full = block_open && be.blocks.back().verts.size() + needed > kBlockVerts;
  cover_.closed_by_slot += slots_full && !verts_full;
  cover_.closed_by_vertex += verts_full && !slots_full;
  cover_.closed_by_both += slots_full && verts_full;
  if (!block_open || slots_full || verts_full) {
    be.blocks.emplace_back();
    block_open = true;
    count.prim_blocks++;
  }
  PrimBlock &blk = be.blocks.back();
  uint32_t index[3];
  for (int k = 0; k < 3; k++) {
    size_t at = 0;
    while (at < blk.verts.size() && !(blk.verts[at] == beat.v[k])) at++;
    if (at == blk.verts.size()) blk.verts.push_back(beat.v[k]);
    index[k] = (uint32_t)at;
  }
  uint32_t slot = (uint32_t)blk.tri_words.size();
  blk.tri_words.push_back(beat.state | ((uint32_t)s.front << 8) | (index[0] << 9) | (index[1] << 13) |
                          (index[2] << 17));
  uint32_t ref = ((uint32_t)(be.blocks.size() - 1) << 3) | slot;

  // Tile lists
  for (int ty = s.tile_box.y0; ty <= s.tile_box.y1; ty++)
    for (int tx = s.tile_box.x0; tx <= s.tile_box.x1; tx++)
      if (tile_listed(s, tx, ty)) {
        be.lists[256 * ty + tx].push_back({beat.seq, ref});
        count.tile_refs++;
      }
}

// -----------------------------------------------------------------------------
// Tile storage
// -----------------------------------------------------------------------------
TileColor &RefModel::color_tile(uint32_t tile) {
  auto it = color_.find(tile);
  if (it != color_.end()) return it->second;
  TileColor &t = color_[tile];
  if (job_.desc.flags & kFlagColorLoad) {
    auto src = job_.load_color.find(tile);
    if (src != job_.load_color.end())
      t = src->second;
    else
      t.sample.fill(0);
  } else {
    uint64_t clear = job_.desc.format == kFormatRgba8 ? job_.desc.clear & 0xffffffffull : job_.desc.clear;
    t.sample.fill(clear);
  }
  return t;
}

TileZs &RefModel::zs_tile(uint32_t tile) {
  auto it = zs_.find(tile);
  if (it != zs_.end()) return it->second;
  TileZs &t = zs_[tile];
  if (job_.desc.flags & kFlagZsLoad) {
    auto src = job_.load_zs.find(tile);
    if (src != job_.load_zs.end())
      t = src->second;
    else
      t.sample.fill(0);
  } else {
    t.sample.fill(((uint32_t)job_.desc.sclear << 24) | (job_.desc.zclear & 0xffffff));
  }
  return t;
}

const TileColor *RefModel::find_color(uint32_t tile) const {
  auto it = color_.find(tile);
  return it == color_.end() ? nullptr : &it->second;
}

const TileZs *RefModel::find_zs(uint32_t tile) const {
  auto it = zs_.find(tile);
  return it == zs_.end() ? nullptr : &it->second;
}

static int element(int x, int y, int sample) { return 4 * (32 * (y & 31) + (x & 31)) + sample; }

uint64_t RefModel::color_sample(int x, int y, int sample) const {
  uint32_t tile = 256 * (uint32_t)(y >> 5) + (uint32_t)(x >> 5);
  if (const TileColor *t = find_color(tile)) return t->sample[element(x, y, sample)];
  if (job_.desc.flags & kFlagColorLoad) {
    auto src = job_.load_color.find(tile);
    return src == job_.load_color.end() ? 0 : src->second.sample[element(x, y, sample)];
  }
  return job_.desc.format == kFormatRgba8 ? job_.desc.clear & 0xffffffffull : job_.desc.clear;
}

uint32_t RefModel::zs_sample(int x, int y, int sample) const {
  uint32_t tile = 256 * (uint32_t)(y >> 5) + (uint32_t)(x >> 5);
  if (const TileZs *t = find_zs(tile)) return t->sample[element(x, y, sample)];
  if (job_.desc.flags & kFlagZsLoad) {
    auto src = job_.load_zs.find(tile);
    return src == job_.load_zs.end() ? 0 : src->second.sample[element(x, y, sample)];
  }
  return ((uint32_t)job_.desc.sclear << 24) | (job_.desc.zclear & 0xffffff);
}

uint64_t RefModel::resolved(int x, int y) const {
  if (job_.desc.format == kFormatRgba8) {
    uint32_t s[4];
    for (int k = 0; k < 4; k++) s[k] = (uint32_t)color_sample(x, y, k);
    return resolve_rgba8(s);
  }
  uint64_t s[4];
  for (int k = 0; k < 4; k++) s[k] = color_sample(x, y, k);
  return resolve_rgba16f(s);
}

bool RefModel::tile_rendered(int tx, int ty) const {
  return find_color(256 * (uint32_t)ty + (uint32_t)tx) != nullptr;
}

// -----------------------------------------------------------------------------
// Tile commands and their counts
// -----------------------------------------------------------------------------
// A partial render scans only the tiles touched in its epoch. The final render
// scans the untouched tiles first and then the touched ones. A tile stored by a
// partial render is loaded by every later render that takes it.
std::vector<TileCommand> RefModel::tile_commands(int instance, int epoch) const {
  const JobDesc &d = job_.desc;
  bool partial = epoch < epochs() - 1;
  std::vector<std::pair<uint32_t, uint32_t>> owned;  // order index, tile
  for (int ty = 0; ty < tiles_y(); ty++)
    for (int tx = 0; tx < tiles_x(); tx++)
      if (tile_owner(d.insts, tx, ty) == instance)
        owned.push_back({tile_order(d.insts, tx, ty), 256 * (uint32_t)ty + (uint32_t)tx});
  std::sort(owned.begin(), owned.end());

  auto touched_in = [&](uint32_t tile, int e) {
    for (int b = 0; b < d.insts && b < kMaxInstances; b++)
      if (binned_[b][e].lists.count(tile)) return true;
    return false;
  };
  auto stored_before = [&](uint32_t tile) {
    for (int e = 0; e < epoch; e++)
      if (touched_in(tile, e)) return true;
    return false;
  };

  std::vector<TileCommand> out;
  for (int pass = partial ? 1 : 0; pass < 2; pass++)
    for (const auto &entry : owned) {
      bool touched = touched_in(entry.second, epoch);
      if (touched != (pass == 1)) continue;
      TileCommand c;
      c.tile = entry.second;
      c.touched = touched;
      c.partial = partial;
      bool stored = stored_before(entry.second);
      c.color_load = stored || (d.flags & kFlagColorLoad);
      c.zs_load = stored || (d.flags & kFlagZsLoad);
      out.push_back(c);
    }
  if (!out.empty()) out.back().last = true;
  return out;
}

void RefModel::count_tiles() {
  const JobDesc &d = job_.desc;
  bool final_stores = (d.flags & (kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs)) != 0;
  for (int i = 0; i < d.insts && i < kMaxInstances; i++) {
    EventCounts &count = events_[i];
    count.partial_renders = (uint32_t)job_.cuts.size();
    for (int e = 0; e < epochs(); e++)
      for (const TileCommand &c : tile_commands(i, e)) {
        count.tiles_rendered++;
        count.tiles_touched += c.touched;
        count.color_loaded += c.color_load;
        count.tiles_loaded += c.color_load || c.zs_load;
        count.tiles_cleared += !(c.color_load && c.zs_load);
        count.tiles_stored += c.partial || final_stores;
      }
    for (int e = 0; e < epochs(); e++)
      for (const auto &list : binned_[i][e].lists) count.list_blocks += list_blocks_of(list.second);
  }
}

// -----------------------------------------------------------------------------
// Rendering in sequence order
// -----------------------------------------------------------------------------
static void for_each_quad(const Setup &s, const std::function<void(int, int, uint16_t)> &visit) {
  int qx0 = s.pixel_box.x0 & ~1, qy0 = s.pixel_box.y0 & ~1;
  for (int qy = qy0; qy <= s.pixel_box.y1; qy += 2)
    for (int qx = qx0; qx <= s.pixel_box.x1; qx += 2) {
      uint16_t mask = 0;
      for (int p = 0; p < 4; p++)
        for (int k = 0; k < 4; k++)
          if (sample_covered(s, qx + (p & 1), qy + (p >> 1), k)) mask |= (uint16_t)(1u << (4 * p + k));
      if (mask) visit(qx, qy, mask);
    }
}

static RefModel::QuadWork make_quad(const Setup &s, const Fragment &frag, int x, int y, uint16_t mask) {
  RefModel::QuadWork q;
  q.seq = frag.seq;
  q.state = frag.tri.state;
  q.front = s.front;
  q.x = x;
  q.y = y;
  q.mask = mask;
  for (int b = 0; b < 16; b++)
    q.depth[b] = (mask >> b) & 1 ? plane_depth(s, x + ((b >> 2) & 1), y + (b >> 3), b & 3) : 0;
  return q;
}

std::vector<RefModel::QuadWork> RefModel::quads_of(const Fragment &frag) const {
  std::vector<QuadWork> out;
  Setup s = triangle_setup(frag.tri, job_.states[frag.tri.state], job_.desc.width, job_.desc.height);
  if (s.culled) return out;
  for_each_quad(s, [&](int x, int y, uint16_t mask) { out.push_back(make_quad(s, frag, x, y, mask)); });
  return out;
}

void RefModel::render() {
  for (const Fragment &frag : accepted_) {
    const StateEntry &state = job_.states[frag.tri.state];
    Setup s = triangle_setup(frag.tri, state, job_.desc.width, job_.desc.height);
    if (s.culled) continue;
    for_each_quad(s, [&](int x, int y, uint16_t mask) {
      events_[tile_owner(job_.desc.insts, x >> 5, y >> 5)].quads++;
      QuadWork q = make_quad(s, frag, x, y, mask);
      PixelShade shade[4];
      for (int p = 0; p < 4; p++)
        shade[p] = shade_pixel(job_.shader, q.seq, q.state, state.discard, x + (p & 1), y + (p >> 1));
      apply_quad(q, shade);
    });
  }
}

void RefModel::note_blend(const StateEntry &st) {
  if (st.wmask & 7) {
    cover_.color_ops |= (uint8_t)(1u << st.opc);
    if (st.opc != 3 && st.opc != 4) cover_.color_factors |= (uint16_t)((1u << st.srcc) | (1u << st.dstc));
  }
  if (st.wmask & 8) {
    cover_.alpha_ops |= (uint8_t)(1u << st.opa);
    if (st.opa != 3 && st.opa != 4) cover_.alpha_factors |= (uint16_t)((1u << st.srca) | (1u << st.dsta));
  }
}

void RefModel::apply_quad(const QuadWork &q, const PixelShade shade[4]) {
  const StateEntry &st = job_.states[q.state];
  const StencilFace &face = q.front ? st.sfront : st.sback;
  uint32_t tile = 256 * (uint32_t)(q.y >> 5) + (uint32_t)(q.x >> 5);
  TileColor &color = color_tile(tile);
  TileZs &zs = zs_tile(tile);

  // A discard from a state that may not discard drops the whole quad's color
  bool bad_discard = false, any_pass = false;
  if (!st.discard)
    for (int p = 0; p < 4; p++) bad_discard |= shade[p].discard;

  for (int p = 0; p < 4; p++) {
    if (st.discard && shade[p].discard) continue;
    int px = q.x + (p & 1), py = q.y + (p >> 1);
    for (int k = 0; k < 4; k++) {
      int bit = 4 * p + k;
      if (!((q.mask >> bit) & 1)) continue;
      int at = element(px, py, k);
      uint32_t stored_z = zs.sample[at] & 0xffffff;
      uint8_t  stored_s = (uint8_t)(zs.sample[at] >> 24);
      uint32_t z = st.zout ? (shade[p].depth & 0xffffff) : q.depth[bit];

      // Stencil and depth
      bool stencil_pass = !st.sten || depth_compare(face.func, face.ref & face.rmask, stored_s & face.rmask);
      bool depth_pass = stencil_pass && (!st.ztest || depth_compare(st.zfunc, z, stored_z));
      if (st.sten) {
        uint8_t op = !stencil_pass ? face.fail : !depth_pass ? face.zfail : face.zpass;
        uint8_t next = stencil_op(op, stored_s, face.ref);
        if (face.wmask) cover_.stencil_ops |= (uint8_t)(1u << op);
        stored_s = (uint8_t)((stored_s & ~face.wmask) | (next & face.wmask));
      }
      if (depth_pass && st.ztest && st.zwrite) stored_z = z;
      zs.sample[at] = ((uint32_t)stored_s << 24) | stored_z;
      any_pass |= depth_pass;
      if (!depth_pass || bad_discard) continue;

      // Blend and write mask
      const uint16_t *src = shade[p].rgba;
      uint64_t src64 = (uint64_t)src[0] | ((uint64_t)src[1] << 16) | ((uint64_t)src[2] << 32) |
                       ((uint64_t)src[3] << 48);
      uint64_t dst = color.sample[at];
      uint64_t out, keep = 0;
      if (st.blend_en) note_blend(st);
      if (job_.desc.format == kFormatRgba8) {
        out = st.blend_en ? blend_rgba8(st, src64, (uint32_t)dst) : rgba16f_to_rgba8(src64);
        for (int c = 0; c < 4; c++)
          if (!((st.wmask >> c) & 1)) keep |= 0xffull << (8 * c);
      } else {
        out = st.blend_en ? blend_rgba16f(st, src64, dst) : src64;
        for (int c = 0; c < 4; c++)
          if (!((st.wmask >> c) & 1)) keep |= 0xffffull << (16 * c);
      }
      color.sample[at] = (dst & keep) | (out & ~keep);
    }
  }

  if (bad_discard) {
    ErrorCounts &owner = errors_[tile_owner(job_.desc.insts, q.x >> 5, q.y >> 5)];
    owner.bad_discard_quads++;
    owner.bad_discard_passing += any_pass;
    bad_discard_quads_++;
  }
}

}  // namespace qm
