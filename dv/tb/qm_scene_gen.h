// =============================================================================
// qm_scene_gen.h : random and structured triangle streams
// =============================================================================
#pragma once

#include <cstdint>
#include <random>

#include "qm_ref.h"

namespace qm {

inline Vertex gen_vertex(std::mt19937_64 &rng, int32_t x, int32_t y) {
  Vertex v;
  v.x = x;
  v.y = y;
  v.z = (uint32_t)(rng() & 0xffffff);
  return v;
}

// A mix of states covering culling, scissor, depth, stencil, discard,
// shader depth and blending
inline void gen_states(Job &job, std::mt19937_64 &rng, int count) {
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
    st.blend_en = rng() & 1;
    st.srcc = (uint8_t)(rng() % 15);
    st.dstc = (uint8_t)(rng() % 15);
    st.opc = (uint8_t)(rng() % 5);
    st.srca = (uint8_t)(rng() % 15);
    st.dsta = (uint8_t)(rng() % 15);
    st.opa = (uint8_t)(rng() % 5);
    st.wmask = (uint8_t)(rng() % 4 == 0 ? rng() % 16 : 15);
    for (uint16_t &c : st.constant) c = (uint16_t)(0x3000 + rng() % 0x0c00);
    job.states.push_back(st);
  }
  job.desc.st_count = (uint16_t)count;
}

// Random triangles spread over the instances with markers and skew. One in
// eight triangles spans the guard band, or one in 8 x guard_one_in, the rest
// of that kind staying within 64 pixels.
inline Job random_scene(uint64_t seed, int insts, int triangles, int width, int height, uint8_t format,
                        int guard_one_in = 1) {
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
  gen_states(job, rng, 8);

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
      v = gen_vertex(rng, (int32_t)std::max<int64_t>(-8388608, std::min<int64_t>(8388607, x)),
                     (int32_t)std::max<int64_t>(-8388608, std::min<int64_t>(8388607, y)));
    }
    int owner = (int)(rng() % insts);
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
