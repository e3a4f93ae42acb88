// =============================================================================
// qm_scene_gen.h : random and structured triangle streams
// =============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <random>
#include <vector>

#include "qm_ref.h"

namespace qm {

inline Vertex gen_vertex(std::mt19937_64 &rng, int32_t x, int32_t y) {
  Vertex v;
  v.x = x;
  v.y = y;
  v.z = (uint32_t)(rng() & 0xffffff);
  return v;
}

inline int32_t clamp_coord(int64_t value) {
  return (int32_t)std::max<int64_t>(-8388608, std::min<int64_t>(8388607, value));
}

// Codes dealt from a shuffled deck, shuffled again when empty
class CodeDeck {
 public:
  explicit CodeDeck(std::vector<uint8_t> codes) : codes_(std::move(codes)) {}

  uint8_t draw(std::mt19937_64 &rng) {
    if (cards_.empty()) {
      cards_ = codes_;
      for (size_t i = cards_.size() - 1; i > 0; i--) std::swap(cards_[i], cards_[rng() % (i + 1)]);
    }
    uint8_t code = cards_.back();
    cards_.pop_back();
    return code;
  }

 private:
  std::vector<uint8_t> codes_;
  std::vector<uint8_t> cards_;
};

// A mix of states covering culling, scissor, depth, stencil, discard,
// shader depth and blending. Blend operations and factors are dealt from
// decks to the channels that a sample can reach, that is a written channel
// of a blending state whose depth test is neither NEVER nor EQUAL, so about
// 20 states use every operation and 32 every factor, for color and for
// alpha. Min and max ignore the factors and take one card in four.
//
// The decks shuffle with their own generator, seeded from the shader seed,
// and the codes they replace are still drawn. Every other field therefore
// takes the same draws as before the decks, and so does every triangle
// drawn after the table.
inline void gen_states(Job &job, std::mt19937_64 &rng, int count) {
  std::mt19937_64 deal(job.shader.seed ^ 0xdec5);
  std::vector<uint8_t> factors;
  for (uint8_t code = 0; code < 15; code++) factors.push_back(code);
  const std::vector<uint8_t> operations = {0, 0, 1, 1, 2, 2, 3, 4};
  CodeDeck color_ops(operations), alpha_ops(operations), color_factors(factors), alpha_factors(factors);
  job.states.clear();
  for (int i = 0; i < count; i++) {
    StateEntry st;
    st.cull = (uint8_t)(rng() % 4 == 0 ? 1 + rng() % 2 : 0);
    st.front_cw = rng() & 1;
    st.scissor_en = rng() % 5 == 0;
    st.sx0 = (uint16_t)(rng() % (job.desc.width / 2 + 1));
    st.sy0 = (uint16_t)(rng() % (job.desc.height / 2 + 1));
    st.sx1 = (uint16_t)(st.sx0 + 1 + rng() % job.desc.width);
    st.sy1 = (uint16_t)(st.sy0 + 1 + rng() % job.desc.height);
    st.ztest = rng() % 4 != 0;
    st.zfunc = (uint8_t)(rng() % 8);
    st.zwrite = rng() & 1;
    st.sten = rng() % 3 == 0;
    for (StencilFace *f : {&st.sfront, &st.sback}) {
      f->func = (uint8_t)(rng() % 8);
      f->ref = (uint8_t)rng();
      f->rmask = (uint8_t)rng();
      f->wmask = (uint8_t)rng();
      f->fail = (uint8_t)(rng() % 8);
      f->zfail = (uint8_t)(rng() % 8);
      f->zpass = (uint8_t)(rng() % 8);
    }
    st.discard = rng() % 4 == 0;
    st.zout = rng() % 5 == 0;
    st.blend_en = rng() % 4 != 0;
    st.srcc = (uint8_t)(rng() % 15);
    st.dstc = (uint8_t)(rng() % 15);
    st.opc = (uint8_t)(rng() % 5);
    st.srca = (uint8_t)(rng() % 15);
    st.dsta = (uint8_t)(rng() % 15);
    st.opa = (uint8_t)(rng() % 5);
    st.wmask = (uint8_t)(rng() % 4 == 0 ? rng() % 16 : 15);
    for (uint16_t &c : st.constant) c = (uint16_t)(0x3000 + rng() % 0x0c00);

    bool reached = st.blend_en && !(st.ztest && (st.zfunc == 0 || st.zfunc == 2));
    if (reached && (st.wmask & 7)) {
      st.opc = color_ops.draw(deal);
      if (st.opc < 3) {
        st.srcc = color_factors.draw(deal);
        st.dstc = color_factors.draw(deal);
      }
    }
    if (reached && (st.wmask & 8)) {
      st.opa = alpha_ops.draw(deal);
      if (st.opa < 3) {
        st.srca = alpha_factors.draw(deal);
        st.dsta = alpha_factors.draw(deal);
      }
    }
    job.states.push_back(st);
  }
  job.desc.st_count = (uint16_t)count;
}

// -----------------------------------------------------------------------------
// Triangles sharing vertices
// -----------------------------------------------------------------------------
// A strip, an open or closed fan, or a band of two quad rows taken column by
// column, in the order an indexed mesh sends them. Every triangle of a run
// keeps the winding of the first. The band needs nine vertices for eight
// triangles, so its blocks fill their slots before their vertices.
struct MeshRun {
  std::vector<Vertex>             verts;
  std::vector<std::array<int, 3>> tris;
};

enum RunShape { kRunStrip, kRunFan, kRunClosedFan, kRunBand };

inline MeshRun mesh_run(std::mt19937_64 &rng, RunShape shape, int length, int32_t cx, int32_t cy, int32_t cell) {
  MeshRun run;
  double angle = (double)(rng() % 3600) * (M_PI / 1800.0);
  double dx = std::cos(angle), dy = std::sin(angle);
  auto place = [&](double along, double across) {
    int32_t jitter = std::max<int32_t>(cell / 4, 1);
    int64_t x = cx + std::lround(along * dx - across * dy) + (int64_t)(rng() % (2 * (uint64_t)jitter + 1)) - jitter;
    int64_t y = cy + std::lround(along * dy + across * dx) + (int64_t)(rng() % (2 * (uint64_t)jitter + 1)) - jitter;
    run.verts.push_back(gen_vertex(rng, clamp_coord(x), clamp_coord(y)));
  };

  switch (shape) {
    case kRunStrip:
      for (int k = 0; k < length + 2; k++) place((double)(k / 2) * cell, (double)(k % 2) * cell);
      for (int j = 0; j < length; j++) run.tris.push_back(j % 2 ? std::array<int, 3>{j + 1, j, j + 2}
                                                                : std::array<int, 3>{j, j + 1, j + 2});
      break;
    case kRunFan:
    case kRunClosedFan: {
      bool closed = shape == kRunClosedFan;
      int rim = closed ? length : length + 1;
      double step = closed ? 2 * M_PI / rim : 1.5 * M_PI / length;
      place(0, 0);
      for (int k = 0; k < rim; k++) place(cell * std::cos(k * step), cell * std::sin(k * step));
      for (int j = 0; j < length; j++) run.tris.push_back({0, 1 + j, 1 + (j + 1) % rim});
      break;
    }
    default: {
      int columns = (length + 3) / 4;
      for (int c = 0; c <= columns; c++)
        for (int r = 0; r < 3; r++) place((double)c * cell, (double)r * cell);
      for (int c = 0; c < columns; c++)
        for (int r = 0; r < 2; r++) {
          int a = 3 * c + r, b = 3 * (c + 1) + r;
          run.tris.push_back({a, b, a + 1});
          run.tris.push_back({b, b + 1, a + 1});
        }
      run.tris.resize(length);
      break;
    }
  }
  return run;
}

// Random triangles spread over the instances with markers and skew. One in
// eight triangles spans the guard band, or one in 8 x guard_one_in, the rest
// of that kind staying within 64 pixels. One in 25 of the others starts a run
// of triangles that share vertices, on one instance with one state, half of
// them bands of 9 to 21 triangles. About a third of the triangles come in
// runs. More would leave too few independent triangles per binner, with four
// instances, to list more tiles than the tail cache holds.
//
// Runs draw from their own generator, and a triangle of a run still takes
// the draws of the triangle it replaces, so the other triangles, the guard
// band kind included, are those of the scene without runs.
inline Job random_scene(uint64_t seed, int insts, int triangles, int width, int height, uint8_t format,
                        int guard_one_in = 1, int state_count = 8) {
  std::mt19937_64 rng(seed);
  Job job;
  job.desc.width = (uint16_t)width;
  job.desc.height = (uint16_t)height;
  job.desc.format = format;
  job.desc.insts = (uint8_t)insts;
  job.desc.flags = kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;
  job.desc.clear = format == kFormatRgba8 ? 0x40302010ull : 0x3c00340030002c00ull;
  job.desc.zclear = 0xc00000;
  job.desc.sclear = 0x11;
  job.desc.window = 64;
  job.shader.seed = seed;
  job.shader.special_rate = format == kFormatRgba16f ? 0.01 : 0.0;
  job.shader.discard_rate = 0.2;
  gen_states(job, rng, state_count);

  std::mt19937_64 run_rng(seed ^ 0x5eed);
  MeshRun run;
  size_t run_next = 0;
  int run_owner = 0;
  uint8_t run_state = 0;
  uint32_t seq = 1;
  for (int n = 0; n < triangles; n++) {
    seq += 1 + (uint32_t)(rng() % 3);
    InputBeat t;
    t.seq = seq;
    t.state = (uint8_t)(rng() % job.states.size());
    int kind = (int)(rng() % 8);
    int32_t cx = (int32_t)(rng() % (uint64_t)(width * 256)), cy = (int32_t)(rng() % (uint64_t)(height * 256));
    bool guard = kind == 0 && n % guard_one_in == 0;
    int32_t reach = guard ? 8388607 : kind < 3 ? 64 * 256 : 6 * 256;
    for (Vertex &v : t.v) {
      int64_t x = cx + (int64_t)(rng() % (2 * (uint64_t)reach + 1)) - reach;
      int64_t y = cy + (int64_t)(rng() % (2 * (uint64_t)reach + 1)) - reach;
      v = gen_vertex(rng, clamp_coord(x), clamp_coord(y));
    }
    int owner = (int)(rng() % insts);

    // Next triangle of the open run, or the first of a new one
    if (!guard && run_next < run.tris.size()) {
      for (int k = 0; k < 3; k++) t.v[k] = run.verts[run.tris[run_next][k]];
      t.state = run_state;
      owner = run_owner;
      run_next++;
    } else if (!guard && run_rng() % 25 == 0) {
      RunShape shape = run_rng() % 2 ? kRunBand : (RunShape)(run_rng() % kRunBand);
      int length = shape == kRunBand ? 9 + (int)(run_rng() % 13) : 2 + (int)(run_rng() % 11);
      if (shape == kRunClosedFan) length = std::max(length, 3);
      int32_t cell = (int32_t)((uint64_t)reach * (30 + run_rng() % 81) / 100);
      run = mesh_run(run_rng, shape, length, cx, cy, cell);
      run_owner = owner;
      run_state = t.state;
      run_next = 1;
      for (int k = 0; k < 3; k++) t.v[k] = run.verts[run.tris[0][k]];
    }
    job.stream[owner].push_back(t);
    if (rng() % 16 == 0) {
      InputBeat marker;
      marker.marker = true;
      marker.seq = ++seq;
      job.stream[(owner + 1) % insts].push_back(marker);
    }
  }
  for (int i = 0; i < insts; i++) {
    InputBeat end;
    end.marker = true;
    end.last = true;
    end.seq = seq + 1 + (uint32_t)i;
    if (!job.stream[i].empty() && job.stream[i].back().seq > end.seq) end.seq = job.stream[i].back().seq + 1;
    job.stream[i].push_back(end);
  }
  return job;
}

// Triangles moved into tile (1, 1), so its lists chain blocks. They are
// moved while fewer than one triangle in `one_in`, counted in stream order,
// is listed in the tile, and only where the move lists them there. Runs keep
// their vertices, so only triangles that share none with their neighbours in
// the stream are moved. Triangles between 16 and 1,024 pixels across stay in
// place too, because they list most of the tiles of each binner, and the
// tail cache evicts only when a binner lists more tiles than it holds.
constexpr int64_t kHotSmall = 16 * 256;
constexpr int64_t kHotGuard = 1024 * 256;

inline void move_hot(Job &job, int one_in, uint64_t seed) {
  if (one_in <= 0) return;
  std::mt19937_64 rng(seed ^ 0x707);
  auto shares = [](const InputBeat &a, const InputBeat &b) {
    for (const Vertex &u : a.v)
      for (const Vertex &w : b.v)
        if (u == w) return true;
    return false;
  };
  uint64_t seen = 0, listed = 0;
  for (auto &stream : job.stream) {
    std::vector<InputBeat *> tris;
    for (InputBeat &beat : stream)
      if (!beat.marker) tris.push_back(&beat);
    for (size_t k = 0; k < tris.size(); k++) {
      InputBeat &beat = *tris[k];
      bool single = (k == 0 || !shares(*tris[k - 1], beat)) && (k + 1 == tris.size() || !shares(beat, *tris[k + 1]));
      int64_t span = 0;
      for (const Vertex &u : beat.v)
        for (const Vertex &w : beat.v)
          span = std::max<int64_t>(span, std::max(std::abs((int64_t)u.x - w.x), std::abs((int64_t)u.y - w.y)));
      bool spreads = span > kHotSmall && span <= kHotGuard;
      bool due = listed * (uint64_t)one_in <= seen++;
      if (!single || spreads || !due) continue;
      int32_t to_x = 8192 + (int32_t)(rng() % 8192), to_y = 8192 + (int32_t)(rng() % 8192);
      int64_t dx = (int64_t)to_x - beat.v[0].x, dy = (int64_t)to_y - beat.v[0].y;
      InputBeat moved = beat;
      for (Vertex &v : moved.v) {
        v.x = clamp_coord((int64_t)v.x + dx);
        v.y = clamp_coord((int64_t)v.y + dy);
      }
      if (moved.state < job.states.size() &&
          tile_listed(triangle_setup(moved, job.states[moved.state], job.desc.width, job.desc.height), 1, 1)) {
        beat = moved;
        listed++;
      }
    }
  }
}

// Runs of strip triangles inside one tile, tiles in row order
inline Job mesh_scene(uint64_t seed, int width, int height, int per_tile) {
  std::mt19937_64 rng(seed);
  Job job;
  job.desc.width = (uint16_t)width;
  job.desc.height = (uint16_t)height;
  job.desc.flags = kFlagStoreColor;
  job.desc.insts = 1;
  job.shader.seed = seed;
  StateEntry st;
  job.states.push_back(st);
  job.desc.st_count = 1;
  uint32_t seq = 1;
  for (int ty = 0; ty < (height + 31) / 32; ty++)
    for (int tx = 0; tx < (width + 31) / 32; tx++) {
      Vertex strip[2 + 64];
      for (int k = 0; k < per_tile + 2; k++)
        strip[k] = gen_vertex(rng, 8192 * tx + 256 + (int32_t)(k / 2) * (7680 / (per_tile / 2 + 1)),
                              8192 * ty + 256 + (k % 2) * 7424);
      for (int k = 0; k < per_tile; k++) {
        InputBeat t;
        t.seq = seq++;
        t.v[0] = strip[k];
        t.v[1] = strip[k + 1];
        t.v[2] = strip[k + 2];
        job.stream[0].push_back(t);
      }
    }
  job.stream[0].back().last = true;
  return job;
}

}  // namespace qm
