// =============================================================================
// qm_status_phase.h : STATUS.PHASE against the sideband and phase counters
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"
#include "qm_measure_regs.h"

namespace qm {

template <class Top>
class StatusPhase : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  explicit StatusPhase(Harness<Top> &harness) : Steps(harness, "status_phase") {}

  bool run() { return Steps::run_watched(*this); }

 private:
  static constexpr uint64_t kSkew  = 2;  // cycles between a STATUS read and the bundle that matches it
  static constexpr uint64_t kSlack = 4;
  static constexpr int      kShown = 6;

  // Bundle of one cycle: phase counter in bits 1:0, active in bit 2, frozen
  // in bit 3
  static constexpr uint8_t kActive = 4, kFrozen = 8;

  struct Read {
    uint64_t cycle;
    uint32_t phase;
  };

  struct Trace {
    bool     started = false, reading = false;
    uint64_t start = 0, done = 0;
    std::vector<uint8_t> bundle;
    std::vector<Read> reads;
  };

  bool body() {
    const int n = h_.active();
    h_.prepare(true);
    for (int i = 0; i < n; i++) {
      trace_[i] = Trace();
      trace_[i].reading = true;
    }
    h_.start(true);
    if (!h_.wait(0)) return h_.finish();
    for (int i = 0; i < n; i++) {
      trace_[i].reading = false;
      std::vector<uint32_t> counts = read_regs(i, {(uint16_t)(kCounterBase + 4 * kCntBinCycles),
                                                   (uint16_t)(kCounterBase + 4 * kCntRenderCycles),
                                                   (uint16_t)(kCounterBase + 4 * kCntPartials)});
      judge(i, counts[0], counts[1], counts[2]);
    }
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  static bool matches(uint32_t code, uint8_t bundle) {
    bool active = bundle & kActive, frozen = bundle & kFrozen, odd = bundle & 1;
    switch (code) {
      case 0:  return !active;
      case 1:  return active && !odd;
      case 2:  return active && odd && frozen;
      case 3:  return active && odd;
      case 4:  return active && !odd;
      case 5:  return active && !odd;
      default: return false;
    }
  }

  // 1 binning, 2 rendering, 0 neither
  static int group(uint32_t code) { return code == 1 || code == 2 ? 1 : code == 3 || code == 4 ? 2 : 0; }

  void judge(int i, uint32_t bin_cycles, uint32_t render_cycles, uint32_t partials) {
    const Trace &t = trace_[i];
    if (t.reads.empty() || !t.done) {
      note("instance %d: no STATUS read during the job", i);
      return;
    }

    // Each read against the bundles around it
    uint64_t wrong = 0;
    for (const Read &r : t.reads) {
      bool found = false;
      uint64_t from = r.cycle > t.start + kSkew ? r.cycle - kSkew : t.start;
      for (uint64_t u = from; u <= r.cycle + kSkew && u < t.start + t.bundle.size() && !found; u++)
        found = matches(r.phase, t.bundle[u - t.start]);
      if (!found && wrong++ < kShown)
        note("instance %d: STATUS.PHASE %u in cycle +%llu, bundle phase %u active %u frozen %u", i, r.phase,
             (unsigned long long)(r.cycle - t.start), t.bundle[r.cycle - t.start] & 3,
             (t.bundle[r.cycle - t.start] & kActive) != 0, (t.bundle[r.cycle - t.start] & kFrozen) != 0);
    }

    // Order of the codes, and the cycles of each group from the reads
    static const std::set<std::pair<uint32_t, uint32_t>> kNext = {{0, 1}, {1, 2}, {2, 3}, {3, 4}, {4, 5},
                                                                  {5, 1}, {4, 1}, {4, 0}};
    std::string order;
    std::set<uint32_t> seen;
    uint64_t estimate[3] = {}, changes = 0;
    uint32_t last = t.reads.front().phase;
    order += std::to_string(last);
    seen.insert(last);
    for (size_t k = 0; k < t.reads.size(); k++) {
      const Read &r = t.reads[k];
      uint64_t next = k + 1 < t.reads.size() ? t.reads[k + 1].cycle : t.done;
      estimate[group(r.phase)] += next > r.cycle ? next - r.cycle : 0;
      if (k == 0) {
        estimate[group(r.phase)] += r.cycle - t.start;
        continue;
      }
      if (group(r.phase) != group(t.reads[k - 1].phase)) changes++;
      if (r.phase == last) continue;
      if (!kNext.count({last, r.phase}))
        note("instance %d: STATUS.PHASE went from %u to %u in cycle +%llu", i, last, r.phase,
             (unsigned long long)(r.cycle - t.start));
      last = r.phase;
      seen.insert(last);
      if (order.size() < 200) order += std::to_string(last);
    }
    uint64_t slack = changes + kSlack;
    std::printf("status_phase: instance %d, %zu STATUS reads, %llu against the bundles, codes in order %s, "
                "CNT_PARTIALS %u\n",
                i, t.reads.size(), (unsigned long long)wrong, order.c_str(), partials);
    std::printf("status_phase: instance %d, CNT_BIN_CYCLES %u and CNT_RENDER_CYCLES %u, %llu and %llu from the "
                "reads within %llu\n",
                i, bin_cycles, render_cycles, (unsigned long long)estimate[1], (unsigned long long)estimate[2],
                (unsigned long long)slack);
    if (wrong) note("instance %d: %llu STATUS reads disagree with the bundles", i, (unsigned long long)wrong);
    for (uint32_t code : {1u, 2u, 3u, 4u})
      if (!seen.count(code)) note("instance %d: STATUS.PHASE %u never read", i, code);
    if (partials && !seen.count(5)) std::printf("status_phase: instance %d, STATUS.PHASE 5 never read\n", i);
    if (!partials) {
      std::printf("COVER MISSED: instance %d took no partial render\n", i);
      note("instance %d: no partial render, so the release was not read", i);
    }
    auto near = [&](uint64_t counted, uint64_t read) { return counted + slack >= read && counted <= read + slack; };
    if (!near(bin_cycles, estimate[1]) || !near(render_cycles, estimate[2]))
      note("instance %d: CNT_BIN_CYCLES %u and CNT_RENDER_CYCLES %u, the reads give %llu and %llu within %llu", i,
           bin_cycles, render_cycles, (unsigned long long)estimate[1], (unsigned long long)estimate[2],
           (unsigned long long)slack);
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    if (i >= h_.active()) return;
    Trace &t = trace_[i];
    if (top.psel && top.penable && top.pwrite && top.pready && top.paddr == QM_REG_DESC_LO) {
      t.started = true;
      t.start = cycle;
      t.done = 0;
      t.bundle.clear();
      t.reads.clear();
    }
    if (!t.started || t.done) return;
    uint8_t bundle = (uint8_t)(wide_get(top.sb_out, kSbPhase, 2) |
                               (wide_get(top.sb_out, kSbActive, 1) ? kActive : 0) |
                               (wide_get(top.sb_out, kSbFrozen, 1) ? kFrozen : 0));
    t.bundle.push_back(bundle);

    const std::deque<ApbResult> &results = h_.apbs_[i]->results;
    if (!results.empty() && results.back().cycle == cycle && !results.back().write &&
        results.back().addr == QM_REG_STATUS && t.reading)
      t.reads.push_back({cycle, (results.back().data & QM_STATUS_PHASE_MASK) >> QM_STATUS_PHASE_SHIFT});
    if (top.irq) {
      t.done = cycle;
      return;
    }
    if (t.reading && h_.apbs_[i]->idle()) h_.apbs_[i]->read(QM_REG_STATUS);
  }

  Trace trace_[kMaxInstances];
};

}  // namespace qm
