// =============================================================================
// qm_sparse.h : sparse frame and tile gaps at the dispatch port
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "qm_measure.h"
#include "qm_ref.h"
#include "qm_scene_gen.h"
#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Scene
// -----------------------------------------------------------------------------
// One small triangle inside nine tiles in ten, and a second one in a quarter
// of those. Every triangle stays 2 pixels clear of its tile's edges, so it
// is listed in its own tile only.
inline Job sparse_scene(uint64_t seed, int insts, int width, int height) {
  Job job = random_scene(seed, insts, 0, width, height, kFormatRgba8);
  job.desc.flags = kFlagStoreColor;
  for (StateEntry &st : job.states) {
    st.cull = 0;
    st.scissor_en = st.ztest = st.sten = st.discard = st.zout = false;
  }
  for (int i = 0; i < kMaxInstances; i++) job.stream[i].clear();

  std::mt19937_64 rng(seed ^ 0x5ba5e);
  uint32_t seq = 1;
  int columns = (width + 31) / 32, rows = (height + 31) / 32;
  for (int ty = 0; ty < rows; ty++)
    for (int tx = 0; tx < columns; tx++) {
      if (rng() % 10 == 0) continue;
      int count = rng() % 4 == 0 ? 2 : 1;
      int span_x = std::min(32, width - 32 * tx), span_y = std::min(32, height - 32 * ty);
      for (int n = 0; n < count && span_x >= 12 && span_y >= 12; n++) {
        int32_t size = (int32_t)(3 + rng() % 4);
        int32_t x = 32 * tx + 2 + (int32_t)(rng() % (uint64_t)(span_x - 4 - size));
        int32_t y = 32 * ty + 2 + (int32_t)(rng() % (uint64_t)(span_y - 4 - size));
        InputBeat t;
        t.seq = seq;
        t.state = (uint8_t)(rng() % job.states.size());
        t.v[0] = gen_vertex(rng, 256 * x, 256 * y);
        t.v[1] = gen_vertex(rng, 256 * (x + size), 256 * y);
        t.v[2] = gen_vertex(rng, 256 * x, 256 * (y + size));
        int owner = (int)(rng() % (uint64_t)insts);
        job.stream[owner].push_back(t);
        seq += 1 + (uint32_t)(rng() % 3);

        // Markers keep the other instances inside the window
        if (rng() % 16 == 0) {
          InputBeat marker;
          marker.marker = true;
          marker.seq = seq++;
          job.stream[(owner + 1) % insts].push_back(marker);
        }
      }
    }
  for (int i = 0; i < insts; i++) {
    InputBeat end;
    end.marker = true;
    end.last = true;
    end.seq = seq + (uint32_t)i;
    job.stream[i].push_back(end);
  }
  return job;
}

// -----------------------------------------------------------------------------
// Gaps between tiles at the dispatch port
// -----------------------------------------------------------------------------
class TileGapProbe {
 public:
  static constexpr uint64_t kWarmTiles = 4;
  static constexpr uint64_t kTarget    = 16;

  struct Gap {
    uint64_t cycles;
    uint64_t at;
    uint32_t from, to;
    int      instance;
    uint64_t index;   // boundary of its instance, from 0
  };

  std::vector<Gap> gaps;

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle) {
    if (instance >= kMaxInstances || !(top.m_quad_tvalid && top.m_quad_tready)) return;
    Lane &lane = lanes_[instance];
    uint32_t tile = 256 * (uint32_t)wide_get(top.m_quad_tdata, kDispTyLsb, 8) +
                    (uint32_t)wide_get(top.m_quad_tdata, kDispTxLsb, 8);
    if (lane.seen && tile != lane.tile)
      gaps.push_back({cycle - lane.cycle, cycle, lane.tile, tile, instance, lane.boundaries++});
    lane.seen = true;
    lane.tile = tile;
    lane.cycle = cycle;
  }

  // Median, 99th percentile and worst of the boundaries of every instance,
  // and of those after the first four tiles of each instance
  struct Summary {
    size_t   count  = 0;
    uint64_t median = 0;
    uint64_t p99    = 0;
    uint64_t worst  = 0;
    size_t   over   = 0;
  };

  Summary summary(bool warm_only) const {
    std::vector<uint64_t> cycles;
    for (const Gap &g : gaps)
      if (!warm_only || g.index >= kWarmTiles) cycles.push_back(g.cycles);
    Summary s;
    s.count = cycles.size();
    if (cycles.empty()) return s;
    std::sort(cycles.begin(), cycles.end());
    s.median = cycles[(cycles.size() - 1) / 2];
    s.p99 = cycles[std::min(cycles.size() - 1, (size_t)((cycles.size() * 99 + 99) / 100) - 1)];
    s.worst = cycles.back();
    s.over = (size_t)(cycles.end() - std::upper_bound(cycles.begin(), cycles.end(), kTarget));
    return s;
  }

  void print(int insts) const {
    for (bool warm : {false, true}) {
      Summary s = summary(warm);
      std::printf("tile gap, %d instances, %s: %zu boundaries, median %llu, 99th percentile %llu, worst %llu, "
                  "%zu above %llu\n",
                  insts, warm ? "after the first four tiles of each instance" : "every boundary", s.count,
                  (unsigned long long)s.median, (unsigned long long)s.p99, (unsigned long long)s.worst, s.over,
                  (unsigned long long)kTarget);
    }

    // The longest gaps, with where they fall
    std::vector<Gap> sorted = gaps;
    std::sort(sorted.begin(), sorted.end(), [](const Gap &a, const Gap &b) { return a.cycles > b.cycles; });
    for (size_t k = 0; k < sorted.size() && k < 8; k++) {
      const Gap &g = sorted[k];
      std::printf("  gap %llu cycles, instance %d, boundary %llu, tile (%u, %u) to (%u, %u), first quad at cycle "
                  "%llu\n",
                  (unsigned long long)g.cycles, g.instance, (unsigned long long)g.index, g.from & 255, g.from >> 8,
                  g.to & 255, g.to >> 8, (unsigned long long)g.at);
    }

    // Histogram in powers of two
    uint64_t buckets[24] = {};
    for (const Gap &g : gaps) {
      int b = 0;
      while (b < 23 && (2ull << b) <= g.cycles) b++;
      buckets[b]++;
    }
    std::printf("  histogram (cycles from):");
    for (int b = 0; b < 24; b++)
      if (buckets[b]) std::printf(" %llu:%llu", b ? 1ull << b : 0ull, (unsigned long long)buckets[b]);
    std::printf("\n");
  }

 private:
  struct Lane {
    bool     seen       = false;
    uint32_t tile       = 0;
    uint64_t cycle      = 0;
    uint64_t boundaries = 0;
  };

  Lane lanes_[kMaxInstances];
};

}  // namespace qm
