// =============================================================================
// qm_read_depth.h : AXI reads outstanding and read bandwidth
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "qm_ref.h"

namespace qm {

// Counts the reads of one AXI master from the AR handshake to the R beat with
// RLAST, from the ports alone. The count is checked in every cycle.
class ReadDepthProbe {
 public:
  static constexpr uint32_t kLimit  = 64;
  static constexpr uint64_t kWindow = 1000;  // cycles of the peak bandwidth window
  static constexpr unsigned kFetchId = 1;    // render fetch
  // Render-fetch window: the 256 beats of the 8 KB touched-bitmap read at the
  // start of a render phase, which no other class shares
  static constexpr uint64_t kFetchWindow = 256;

  struct Figures {
    uint32_t outstanding   = 0;
    uint32_t peak          = 0;
    uint32_t peak_by_id[8] = {};   // classes at the first cycle of the peak
    uint64_t peak_cycle    = 0;
    uint64_t cycles_at_limit = 0;
    uint64_t over_limit    = 0;    // cycles above 64
    uint64_t beats         = 0;
    uint64_t first_ar      = 0;
    uint64_t last_r        = 0;
    uint64_t window_best   = 0;    // beats in the best window
    uint64_t window_start  = 0;
    uint32_t by_id[8]      = {};
    uint32_t id_peak[8]    = {};   // peak of each class alone
    uint64_t fetch_beats   = 0;
    uint64_t fetch_busy    = 0;    // cycles with a render-fetch read outstanding
    uint64_t fetch_best    = 0;    // render-fetch beats in the best fetch window
    uint64_t fetch_start   = 0;
    bool     seen_ar       = false;
    std::deque<uint64_t> recent;   // cycles of the R beats in the window
    std::deque<uint64_t> fetch_recent;
  };

  std::vector<std::string> errors;

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle) {
    if (instance >= kMaxInstances) return;
    Figures &f = figures_[instance];
    bool ar = top.m_axi_arvalid && top.m_axi_arready;
    bool r = top.m_axi_rvalid && top.m_axi_rready;

    // Count in this cycle, before its handshakes
    if (f.outstanding >= kLimit) f.cycles_at_limit++;
    if (f.by_id[kFetchId]) f.fetch_busy++;
    if (r) {
      f.beats++;
      f.last_r = cycle;
      f.recent.push_back(cycle);
      while (!f.recent.empty() && f.recent.front() + kWindow <= cycle) f.recent.pop_front();
      if (f.recent.size() > f.window_best) {
        f.window_best = f.recent.size();
        f.window_start = cycle + 1 - kWindow;
      }
      if ((top.m_axi_rid & 7) == kFetchId) {
        f.fetch_beats++;
        f.fetch_recent.push_back(cycle);
        while (f.fetch_recent.front() + kFetchWindow <= cycle) f.fetch_recent.pop_front();
        if (f.fetch_recent.size() > f.fetch_best) {
          f.fetch_best = f.fetch_recent.size();
          f.fetch_start = cycle + 1 - kFetchWindow;
        }
      }
      if (top.m_axi_rlast) {
        unsigned id = top.m_axi_rid & 7;
        if (!f.outstanding || !f.by_id[id]) {
          note("instance " + std::to_string(instance) + " R beat with RLAST and no read of ID " +
               std::to_string(id) + " outstanding, cycle " + std::to_string(cycle));
        } else {
          f.outstanding--;
          f.by_id[id]--;
        }
      }
    }
    if (ar) {
      unsigned id = top.m_axi_arid & 7;
      if (!f.seen_ar) f.first_ar = cycle;
      f.seen_ar = true;
      f.outstanding++;
      f.by_id[id]++;
      f.id_peak[id] = std::max(f.id_peak[id], f.by_id[id]);
    }

    // Count after this cycle's handshakes
    if (f.outstanding > kLimit) {
      if (!f.over_limit)
        note("instance " + std::to_string(instance) + " has " + std::to_string(f.outstanding) +
             " reads outstanding, cycle " + std::to_string(cycle));
      f.over_limit++;
    }
    if (f.outstanding > f.peak) {
      f.peak = f.outstanding;
      f.peak_cycle = cycle;
      std::copy(f.by_id, f.by_id + 8, f.peak_by_id);
    }
  }

  const Figures &figures(int instance) const { return figures_[instance]; }

  // Bytes per clock from the first AR to the last R beat
  static double average(const Figures &f) {
    return f.last_r > f.first_ar ? 32.0 * (double)f.beats / (double)(f.last_r - f.first_ar + 1) : 0;
  }
  static double best(const Figures &f) { return 32.0 * (double)f.window_best / (double)kWindow; }
  static double fetch_best(const Figures &f) { return 32.0 * (double)f.fetch_best / (double)kFetchWindow; }
  static double fetch_busy(const Figures &f) {
    return f.fetch_busy ? 32.0 * (double)f.fetch_beats / (double)f.fetch_busy : 0;
  }

  void print(int insts) const {
    for (int i = 0; i < insts && i < kMaxInstances; i++) {
      const Figures &f = figures_[i];
      std::printf("reads outstanding, instance %d: peak %u at cycle %llu (control %u, fetch %u, load %u, re-miss "
                  "%u), %llu cycles at 64, %llu above\n",
                  i, f.peak, (unsigned long long)f.peak_cycle, f.peak_by_id[0], f.peak_by_id[1], f.peak_by_id[2],
                  f.peak_by_id[3], (unsigned long long)f.cycles_at_limit, (unsigned long long)f.over_limit);
      std::printf("read bandwidth, instance %d: %.2f bytes per clock over %llu cycles from the first AR to the "
                  "last R beat, %.2f in the best %llu cycles (from cycle %llu), unit figure 32.0\n",
                  i, average(f), (unsigned long long)(f.last_r > f.first_ar ? f.last_r - f.first_ar + 1 : 0),
                  best(f), (unsigned long long)kWindow, (unsigned long long)f.window_start);
      std::printf("render fetch, instance %d: peak %u reads outstanding of its own, %.2f bytes per clock in its best "
                  "%llu cycles (from cycle %llu), %.2f over the %llu cycles with one of its reads outstanding\n",
                  i, f.id_peak[kFetchId], fetch_best(f), (unsigned long long)kFetchWindow,
                  (unsigned long long)f.fetch_start, fetch_busy(f), (unsigned long long)f.fetch_busy);
    }
  }

 private:
  void note(const std::string &what) {
    if (errors.size() < 20) errors.push_back(what);
  }

  Figures figures_[kMaxInstances];
};

}  // namespace qm
