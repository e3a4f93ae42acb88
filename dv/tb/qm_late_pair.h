// =============================================================================
// qm_late_pair.h : late-tested quad pairs ending their tiles
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "qm_directed.h"
#include "qm_measure.h"
#include "qm_ref.h"
#include "qm_scene_gen.h"
#include "qm_shader_tb.h"
#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Scene
// -----------------------------------------------------------------------------
// States of the scene: two background states and three late ones
enum LatePairState : uint8_t {
  kLpOpaque,
  kLpEarlyDepth,
  kLpShaderDepth,   // zout, depth test ALWAYS, blends
  kLpDiscard,       // may discard, no depth test, blends
  kLpShaderLess,    // zout, depth test LESS, blends
  kLpStates
};

struct LatePair {
  uint32_t a = 0, b = 0;       // sequence numbers, A first
  uint8_t  tx = 0, ty = 0, qx = 0, qy = 0;
  int      gap = 1;            // cycles between the two returns
  bool     reverse = false;    // B returned ahead of A
  bool     a_writes = false;   // A passes its late test on a sample
};

struct LatePairScene {
  Job job;
  std::vector<LatePair> pairs;
};

inline StateEntry late_pair_state(uint8_t kind) {
  StateEntry st;
  switch (kind) {
    case kLpEarlyDepth:
      st.ztest = st.zwrite = true;
      st.zfunc = 1;
      break;
    case kLpShaderDepth:
    case kLpShaderLess:
      st.ztest = st.zwrite = st.zout = true;
      st.zfunc = kind == kLpShaderDepth ? 7 : 1;
      break;
    case kLpDiscard:
      st.discard = true;
      break;
    default:
      break;
  }
  if (kind >= kLpShaderDepth) {
    st.blend_en = true;
    st.srcc = st.srca = 6;   // SRC_ALPHA
    st.dstc = st.dsta = 7;   // INV_SRC_ALPHA
  }
  return st;
}

// Every tile holds a few small triangles inside it and ends with the pair,
// two triangles on one quad of the tile. The triangles are dealt to the
// streams in turn.
inline LatePairScene late_pair_scene(uint64_t seed, int insts, uint8_t format) {
  constexpr int kWidth = 384, kHeight = 320;
  std::mt19937_64 rng(seed ^ 0x1a7e);
  LatePairScene scene;
  Job &job = scene.job;
  job.desc.width = kWidth;
  job.desc.height = kHeight;
  job.desc.format = format;
  job.desc.insts = (uint8_t)insts;
  job.desc.flags = kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;
  job.desc.clear = format == kFormatRgba8 ? 0x40302010ull : 0x3c00340030002c00ull;
  job.desc.zclear = 0xc00000;
  job.desc.sclear = 0x11;
  job.desc.window = 64;
  job.shader.seed = seed;
  job.shader.discard_rate = 0.3;
  for (uint8_t k = 0; k < kLpStates; k++) job.states.push_back(late_pair_state(k));
  job.desc.st_count = kLpStates;

  uint32_t seq = 1;
  int next_stream = 0;
  auto emit = [&](InputBeat t) {
    t.seq = seq++;
    job.stream[next_stream].push_back(t);
    next_stream = (next_stream + 1) % insts;
    return t.seq;
  };

  for (int ty = 0; ty < kHeight / 32; ty++)
    for (int tx = 0; tx < kWidth / 32; tx++) {
      int32_t ox = 8192 * tx, oy = 8192 * ty;

      // Background, kept inside the tile
      int count = 3 + (int)(rng() % 4);
      for (int n = 0; n < count; n++) {
        InputBeat t;
        t.state = (uint8_t)(rng() % 3 == 0 ? kLpEarlyDepth : rng() % 4 == 0 ? kLpDiscard : kLpOpaque);
        int32_t cx = ox + 1024 + (int32_t)(rng() % 6144), cy = oy + 1024 + (int32_t)(rng() % 6144);
        for (Vertex &v : t.v) v = gen_vertex(rng, cx + (int32_t)(rng() % 1793) - 896, cy + (int32_t)(rng() % 1793) - 896);
        emit(t);
      }

      // The pair covers pixel 0 of its quad in full and no pixel outside it
      LatePair pair;
      pair.tx = (uint8_t)tx;
      pair.ty = (uint8_t)ty;
      pair.qx = (uint8_t)(rng() % 16);
      pair.qy = (uint8_t)(rng() % 16);
      pair.gap = 1 + (int)(rng() % 3);
      pair.reverse = rng() % 3 == 0;
      int32_t qx = ox + 512 * pair.qx, qy = oy + 512 * pair.qy;
      InputBeat a, b;
      a.state = rng() & 1 ? kLpShaderDepth : kLpDiscard;
      b.state = (uint8_t)(kLpShaderDepth + rng() % 3);
      a.v[0] = gen_vertex(rng, qx, qy);
      a.v[1] = gen_vertex(rng, qx + 512, qy);
      a.v[2] = gen_vertex(rng, qx, qy + 512);
      b.v[0] = gen_vertex(rng, qx, qy);
      b.v[1] = gen_vertex(rng, qx + 480, qy);
      b.v[2] = gen_vertex(rng, qx, qy + 480);
      if (rng() & 1) std::swap(b.v[1], b.v[2]);
      pair.a = emit(a);
      pair.b = emit(b);

      // A writes when a covered pixel survives the shader
      Setup setup = triangle_setup(a, job.states[a.state], kWidth, kHeight);
      for (int p = 0; p < 4 && !setup.culled; p++) {
        int x = 32 * tx + 2 * pair.qx + (p & 1), y = 32 * ty + 2 * pair.qy + (p >> 1);
        bool covered = false;
        for (int s = 0; s < 4; s++) covered |= sample_covered(setup, x, y, s);
        bool discards = job.states[a.state].discard;
        if (covered && !shade_pixel(job.shader, pair.a, a.state, discards, (uint32_t)x, (uint32_t)y).discard)
          pair.a_writes = true;
      }
      scene.pairs.push_back(pair);
    }
  end_streams(job, seq);
  return scene;
}

// -----------------------------------------------------------------------------
// Return timing and pair count
// -----------------------------------------------------------------------------
class LatePairProbe {
 public:
  // A pair returns this many cycles after A's dispatch, well after the other
  // quads of its tile at 20 to 40 cycles
  static constexpr uint64_t kPairLatency = 100;
  static constexpr size_t   kWanted      = 50;

  struct Counts {
    size_t planned   = 0;
    size_t in_order  = 0;   // B 1 to 3 cycles after A, both last of the tile, A writing
    size_t reversed  = 0;   // the same with A after B
    size_t by_gap[4] = {};
    size_t missed    = 0;   // tiles whose last two returns are not such a pair
    uint64_t least_lead = ~0ull;   // cycles from the third-last return to the pair
  };

  LatePairProbe(const std::vector<LatePair> &pairs, uint32_t latency_min) : latency_min_(latency_min) {
    for (size_t k = 0; k < pairs.size(); k++) {
      by_seq_[pairs[k].a] = k;
      by_seq_[pairs[k].b] = k;
    }
    pairs_ = pairs;
    due_.resize(pairs.size());
  }

  // Pair quads get fixed return cycles. Any other quad drawn into the cycles
  // of a pair is moved after them, so the two returns stay back to back.
  uint64_t retime(int instance, const QuadDispatch &q, uint64_t due) {
    std::vector<Window> &open = windows_[instance];
    open.erase(std::remove_if(open.begin(), open.end(), [&](const Window &w) { return w.last < q.cycle; }),
               open.end());
    auto it = by_seq_.find(q.seq);
    if (it == by_seq_.end()) {
      for (bool moved = true; moved;) {
        moved = false;
        for (const Window &w : open)
          if (due >= w.first && due <= w.last) {
            due = w.last + 1;
            moved = true;
          }
      }
      return due;
    }

    const LatePair &pair = pairs_[it->second];
    Due &d = due_[it->second];
    if (q.seq == pair.a) {
      uint64_t first = q.cycle + kPairLatency;
      for (const Window &w : open) first = std::max(first, w.last + 2);
      d.a = pair.reverse ? first + pair.gap : first;
      d.b = pair.reverse ? first : first + pair.gap;
      open.push_back({first, first + pair.gap});
      return d.a;
    }
    return d.b ? std::max(d.b, q.cycle + latency_min_) : due;
  }

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle) {
    if (instance >= kMaxInstances) return;
    if (top.s_ret_tvalid && top.s_ret_tready && top.rst_n) {
      const Quad &q = in_flight_[instance][wide_get(top.s_ret_tdata, kRetTagLsb, 8)];
      returns_[instance][256 * q.ty + q.tx].push_back({cycle, q.seq, q.qx, q.qy});
    }
    if (top.m_quad_tvalid && top.m_quad_tready) {
      Quad &q = in_flight_[instance][wide_get(top.m_quad_tdata, kDispTagLsb, 8)];
      q.seq = (uint32_t)wide_get(top.m_quad_tdata, kDispSeqLsb, 32);
      q.tx = (uint8_t)wide_get(top.m_quad_tdata, kDispTxLsb, 8);
      q.ty = (uint8_t)wide_get(top.m_quad_tdata, kDispTyLsb, 8);
      q.qx = (uint8_t)wide_get(top.m_quad_tdata, kDispQxLsb, 4);
      q.qy = (uint8_t)wide_get(top.m_quad_tdata, kDispQyLsb, 4);
    }
  }

  Counts count() const {
    Counts c;
    c.planned = pairs_.size();
    for (int i = 0; i < kMaxInstances; i++)
      for (const auto &tile : returns_[i]) {
        const std::vector<Return> &r = tile.second;
        if (r.size() < 2) {
          c.missed++;
          continue;
        }
        const Return &last = r[r.size() - 1], &before = r[r.size() - 2];
        auto it = by_seq_.find(last.seq);
        bool paired = it != by_seq_.end() && by_seq_.count(before.seq) && by_seq_.at(before.seq) == it->second &&
                      last.seq != before.seq && last.qx == before.qx && last.qy == before.qy;
        const LatePair *pair = paired ? &pairs_[it->second] : nullptr;
        uint64_t gap = last.cycle - before.cycle;
        if (!pair || !pair->a_writes || gap < 1 || gap > 3) {
          c.missed++;
          continue;
        }
        (last.seq == pair->b ? c.in_order : c.reversed)++;
        if (last.seq == pair->b) c.by_gap[gap]++;
        if (r.size() >= 3) c.least_lead = std::min(c.least_lead, before.cycle - r[r.size() - 3].cycle);
      }
    return c;
  }

 private:
  struct Window {
    uint64_t first, last;
  };
  struct Due {
    uint64_t a = 0, b = 0;
  };
  struct Quad {
    uint32_t seq = 0;
    uint8_t tx = 0, ty = 0, qx = 0, qy = 0;
  };
  struct Return {
    uint64_t cycle;
    uint32_t seq;
    uint8_t qx, qy;
  };

  uint32_t latency_min_;
  std::vector<LatePair> pairs_;
  std::map<uint32_t, size_t> by_seq_;
  std::vector<Due> due_;
  std::vector<Window> windows_[kMaxInstances];
  Quad in_flight_[kMaxInstances][256];
  std::map<uint32_t, std::vector<Return>> returns_[kMaxInstances];
};

}  // namespace qm
