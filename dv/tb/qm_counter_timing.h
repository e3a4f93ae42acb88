// =============================================================================
// qm_counter_timing.h : counter visibility and job start, read during the job
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"
#include "qm_measure_regs.h"

namespace qm {

template <class Top>
class CounterTiming : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  explicit CounterTiming(Harness<Top> &harness) : Steps(harness, "counter_timing") {}

  bool run() { return Steps::run_watched(*this); }

 private:
  // Counters whose events the ports show, with the cycles of visibility
  // tried when a read disagrees
  enum Kind { kTriangles, kQuads, kWaitShader, kReadBeats, kWriteBeats, kKinds };
  static constexpr int kVisible = 3;
  static constexpr int kLags    = 8;
  static constexpr int kOpening = 4;  // counter reads right after DESC_LO

  static const char *kind_name(int k) {
    static const char *const names[kKinds] = {"CNT_TRIANGLES", "CNT_QUADS", "CNT_WAIT_SHADER", "CNT_READ_BEATS",
                                              "CNT_WRITE_BEATS"};
    return names[k];
  }

  static uint16_t kind_addr(int k) {
    static const int index[kKinds] = {kCntTriangles, kCntQuads, kCntWaitShader, kCntReadBeats, kCntWriteBeats};
    return (uint16_t)(kCounterBase + 4 * index[k]);
  }

  // One instance in one job, from the DESC_LO access phase (cycle start)
  struct Trace {
    bool     started = false;
    uint64_t start = 0;
    std::vector<uint32_t> total[kKinds];  // events from start to start + n, inclusive
    bool     reading = false;
    int      next = 0;
    int      opened = 0;
    uint64_t skip_until = 0;
    uint64_t active_from = 0;
    uint64_t fetch_last = 0, fetch_after = 0;  // last STATUS read with FETCH, first read without it after that
    uint64_t fetch_reads = 0;
    uint64_t checked[kKinds] = {}, sharp[kKinds] = {}, wrong[kKinds] = {};
    bool     fits[kKinds][kLags + 1];

    Trace() {
      for (auto &row : fits)
        for (bool &fit : row) fit = true;
    }
  };

  bool body() {
    const int n = h_.active();
    for (int job = 0; job < 2; job++) {
      h_.prepare(job == 0);
      for (int i = 0; i < n; i++) {
        trace_[i] = Trace();
        trace_[i].reading = true;
        trace_[i].skip_until = (h_.knobs_.seed + (uint64_t)i) % 2;
      }
      h_.start(job == 0);
      if (!h_.wait(0)) return h_.finish();

      // The counters keep their values after job done
      for (int i = 0; i < n; i++) {
        trace_[i].reading = false;
        for (int k = 0; k < kKinds; k++) read_regs(i, {kind_addr(k)});
      }
      for (int k = 0; k < 100; k++) h_.clock();
      for (int i = 0; i < n; i++)
        for (int k = 0; k < kKinds; k++) read_regs(i, {kind_addr(k)});
      report(job);
      h_.collect_status();
      h_.check_results();
    }
    return h_.finish();
  }

  void report(int job) {
    for (int i = 0; i < h_.active(); i++) {
      Trace &t = trace_[i];
      std::printf("counter_timing: job %d instance %d, STATUS read %llu times before active, FETCH last read at "
                  "+%lld and clear at +%lld, active from +%lld\n",
                  job, i, (unsigned long long)t.fetch_reads, t.fetch_last ? (long long)(t.fetch_last - t.start) : -1LL,
                  t.fetch_after ? (long long)(t.fetch_after - t.start) : -1LL,
                  t.active_from ? (long long)(t.active_from - t.start) : -1LL);
      if (!t.fetch_last || !t.fetch_after || !t.active_from) {
        note("job %d instance %d: STATUS.FETCH never read high and then low before active", job, i);
      } else if (t.active_from < t.fetch_last + 2 || t.active_from > t.fetch_after + 1 ||
                 t.fetch_after != t.fetch_last + 2) {
        note("job %d instance %d: active from +%llu, STATUS.FETCH read high at +%llu and low at +%llu, so it did not "
             "rise in the cycle after FETCH fell",
             job, i, (unsigned long long)(t.active_from - t.start), (unsigned long long)(t.fetch_last - t.start),
             (unsigned long long)(t.fetch_after - t.start));
      }
      for (int k = 0; k < kKinds; k++) {
        std::string lags;
        for (int d = 0; d <= kLags; d++)
          if (t.fits[k][d]) lags += " " + std::to_string(d);
        std::printf("  %-16s %llu reads, %llu with an event two or three cycles before, %llu wrong, every read "
                    "fits a visibility of:%s\n",
                    kind_name(k), (unsigned long long)t.checked[k], (unsigned long long)t.sharp[k],
                    (unsigned long long)t.wrong[k], lags.empty() ? " none" : lags.c_str());
        if (t.wrong[k])
          note("job %d instance %d: %s wrong in %llu of %llu reads", job, i, kind_name(k),
               (unsigned long long)t.wrong[k], (unsigned long long)t.checked[k]);
        if (!t.sharp[k]) {
          std::printf("COVER MISSED: job %d instance %d %s read with an event two or three cycles before\n", job, i,
                      kind_name(k));
          note("job %d instance %d: no %s read close enough to an event to time it", job, i, kind_name(k));
        }
      }
    }
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    if (i >= h_.active()) return;
    Trace &t = trace_[i];
    if (top.psel && top.penable && top.pwrite && top.pready && top.paddr == QM_REG_DESC_LO) {
      bool reading = t.reading;
      uint64_t skip = t.skip_until;
      t = Trace();
      t.started = true;
      t.start = cycle;
      t.reading = reading;
      t.skip_until = cycle + skip;
    }
    if (!t.started) return;

    // Events of this cycle
    uint32_t events[kKinds] = {
        (uint32_t)(top.s_tri_tvalid && top.s_tri_tready && !top.s_tri_tuser),
        (uint32_t)(top.m_quad_tvalid && top.m_quad_tready),
        (uint32_t)(top.m_quad_tvalid && !top.m_quad_tready),
        (uint32_t)(top.m_axi_rvalid && top.m_axi_rready),
        (uint32_t)(top.m_axi_wvalid && top.m_axi_wready),
    };
    for (int k = 0; k < kKinds; k++)
      t.total[k].push_back((t.total[k].empty() ? 0 : t.total[k].back()) + events[k]);

    // A read completed in this cycle
    const std::deque<ApbResult> &results = h_.apbs_[i]->results;
    if (!results.empty() && results.back().cycle == cycle && !results.back().write) {
      const ApbResult &r = results.back();
      for (int k = 0; k < kKinds; k++)
        if (r.addr == kind_addr(k)) judge(t, k, r.data, cycle);
      if (r.addr == QM_REG_STATUS && !t.active_from) {
        t.fetch_reads++;
        if (r.data & QM_STATUS_FETCH_MASK) t.fetch_last = cycle;
        else if (t.fetch_last && !t.fetch_after) t.fetch_after = cycle;
      }
    }
    if (!t.active_from && wide_get(top.sb_out, kSbActive, 1)) t.active_from = cycle;

    // Next read: a few counters first, then STATUS until active, then the
    // counters in turn until the interrupt
    if (!t.reading || top.irq || !h_.apbs_[i]->idle() || cycle < t.skip_until) return;
    if (t.opened < kOpening) {
      h_.apbs_[i]->read(kind_addr(kKinds - 1 - t.opened++));
    } else if (!t.active_from) {
      h_.apbs_[i]->read(QM_REG_STATUS);
    } else {
      h_.apbs_[i]->read(kind_addr(t.next));
      t.next = (t.next + 1) % kKinds;
    }
  }

  // Events from the start to kVisible cycles before the read
  void judge(Trace &t, int k, uint32_t value, uint64_t cycle) {
    auto upto = [&](int lag) -> uint32_t {
      if (cycle < t.start + (uint64_t)lag) return 0;
      uint64_t at = cycle - lag - t.start;
      return at < t.total[k].size() ? t.total[k][at] : t.total[k].back();
    };
    t.checked[k]++;
    t.sharp[k] += upto(kVisible - 1) != upto(kVisible + 1);
    for (int d = 0; d <= kLags; d++) t.fits[k][d] = t.fits[k][d] && value == upto(d);
    if (value != upto(kVisible) && t.wrong[k]++ < 4)
      note("%s read %u in cycle +%llu, %u events up to three cycles before (%u, %u and %u up to 2, 4 and 5)",
           kind_name(k), value, (unsigned long long)(cycle - t.start), upto(kVisible), upto(2), upto(4), upto(5));
  }

  Trace trace_[kMaxInstances];
};

}  // namespace qm
