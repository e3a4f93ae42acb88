// =============================================================================
// qm_irq_clear.h : IRQ_CLEAR in the cycle of an IRQ_STATUS set
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <cstdio>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"

namespace qm {

template <class Top>
class IrqClear : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  explicit IrqClear(Harness<Top> &harness) : Steps(harness, "irq_clear") {}

  bool run() {
    h_.before_apb = [this](const Top &top, int i, uint64_t cycle) { place(top, i, cycle); };
    bool passed = Steps::run_watched(*this);
    h_.before_apb = nullptr;
    return passed;
  }

 private:
  static constexpr int      kStatusPolls = 4000;
  static constexpr uint64_t kSettle      = 16;

  // IRQ_STATUS read, or IRQ_CLEAR written, with its access phase a number of
  // cycles after the error response. Each read is followed by a second one
  // two cycles later.
  struct Plan {
    bool clear;
    int  offset;
  };

  struct Trial {
    bool     armed = false, queued = false;
    uint64_t offered = 0;   // cycle the error beat was driven
    uint64_t response = 0;  // its handshake
    uint64_t irq_rise = 0;
    std::vector<std::pair<uint64_t, uint32_t>> accesses;  // access phase and read data
  };

  bool body() {
    const int n = h_.active();
    const std::vector<Plan> plans = {{false, 1}, {false, 2}, {true, 1}, {true, 2}, {true, 3}};
    int64_t set_at = 0;                 // first offset that reads IRQ_STATUS.ERROR set
    int64_t read_clear = 0;             // last offset that reads it clear
    bool same_cycle = false;
    for (size_t k = 0; k <= plans.size(); k++) {
      h_.prepare(k == 0);
      if (k == plans.size()) break;
      const Plan &plan = plans[k];
      const InstanceDesc &own = h_.job_.desc.inst[0];
      Dram::ErrorRange range{own.prim_base + 32, own.prim_base + 64, 2, true, false, 0, 1};
      range.per_beat = true;
      h_.dram_.errors.push_back(range);
      h_.start(k == 0);
      for (int i = 0; i < n; i++) h_.apbs_[i]->write(QM_REG_IRQ_ENABLE, kIrqAll);
      if (!clock_to([&] { return all_idle(); }, "the start writes")) return h_.finish();
      trial_ = Trial();
      plan_ = plan;
      trial_.armed = true;
      size_t wanted = plan.clear ? 1 : 2;
      if (!clock_to(
              [&] {
                return trial_.accesses.size() >= wanted && trial_.irq_rise &&
                       h_.cycle_ > trial_.accesses.back().first + kSettle;
              },
              "the error response and the IRQ accesses"))
        return h_.finish();
      trial_.armed = false;
      if (!abort_done()) return h_.finish();
      uint32_t status = read_regs(0, {QM_REG_IRQ_STATUS})[0];
      if (trial_.response != trial_.offered)
        note("error beat driven in cycle %llu and taken in %llu", (unsigned long long)trial_.offered,
             (unsigned long long)trial_.response);
      auto after = [&](uint64_t at) { return (int64_t)at - (int64_t)trial_.response; };
      int64_t irq = after(trial_.irq_rise);
      if (!Steps::clear_status()) return h_.finish();
      h_.dram_.errors.clear();

      // Reads pin the cycle of the set, and irq follows it by one cycle
      if (!plan.clear) {
        for (const auto &access : trial_.accesses) {
          bool set = (access.second & QM_IRQ_STATUS_ERROR_MASK) != 0;
          int64_t at = after(access.first);
          if (set && (!set_at || at < set_at)) set_at = at;
          if (!set) read_clear = std::max(read_clear, at);
          std::printf("irq_clear: IRQ_STATUS read at %+lld after the error response: 0x%x, irq at %+lld\n",
                      (long long)at, access.second, (long long)irq);
        }
        continue;
      }

      // The bit is set in the cycle before it first reads set. A clear in
      // that cycle or before it leaves the bit set.
      int64_t set = set_at ? set_at - 1 : irq - 2;
      int64_t clear = after(trial_.accesses.front().first);
      bool kept = (status & QM_IRQ_STATUS_ERROR_MASK) != 0, due = clear <= set;
      same_cycle |= clear == set;
      std::printf("irq_clear: IRQ_STATUS.ERROR set in cycle %+lld, IRQ_CLEAR at %+lld, irq at %+lld, IRQ_STATUS "
                  "0x%x after abort done\n",
                  (long long)set, (long long)clear, (long long)irq, status);
      if (kept != due)
        note("IRQ_CLEAR at %+lld with IRQ_STATUS.ERROR set in cycle %+lld left it %s", (long long)clear,
             (long long)set, kept ? "set" : "clear");
    }
    std::printf("irq_clear: IRQ_STATUS.ERROR read clear at %+lld and set at %+lld after the error response\n",
                (long long)read_clear, (long long)set_at);
    if (!set_at || set_at != read_clear + 1)
      note("IRQ_STATUS.ERROR read clear at %+lld and set at %+lld, so its set is not pinned", (long long)read_clear,
           (long long)set_at);
    if (!same_cycle) {
      std::printf("COVER MISSED: IRQ_CLEAR in the cycle of the IRQ_STATUS.ERROR set\n");
      note("no IRQ_CLEAR in the cycle of the set");
    }

    // The same job without an error must complete
    h_.start(false);
    if (!h_.wait(0)) return h_.finish();
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  bool abort_done() {
    for (int i = 0; i < h_.active(); i++) {
      bool done = false;
      for (int k = 0; k < kStatusPolls && !done; k++) done = !(read_regs(i, {QM_REG_STATUS})[0] & QM_STATUS_BUSY_MASK);
      if (!done) {
        note("instance %d still busy after %d STATUS reads", i, kStatusPolls);
        return false;
      }
    }
    return true;
  }

  // The error beat of instance 0 is on the R channel, and RREADY is high
  // with RVALID, so its handshake is in this cycle. An access queued now has
  // its setup phase in this cycle and its access phase in the next.
  void place(const Top &top, int i, uint64_t cycle) {
    if (i != 0 || !trial_.armed) return;
    if (!trial_.offered && top.m_axi_rvalid && top.m_axi_rresp) trial_.offered = cycle;
    if (trial_.offered && !trial_.queued && cycle + 1 == trial_.offered + (uint64_t)plan_.offset) {
      if (plan_.clear) {
        h_.apbs_[0]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_ERROR_MASK);
      } else {
        h_.apbs_[0]->read(QM_REG_IRQ_STATUS);
        h_.apbs_[0]->read(QM_REG_IRQ_STATUS);
      }
      trial_.queued = true;
    }
  }

  void watch(const Top &top, int i, uint64_t cycle) {
    if (i != 0 || !trial_.armed) return;
    if (!trial_.response && top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rresp) trial_.response = cycle;
    if (top.irq && !trial_.irq_rise) trial_.irq_rise = cycle;
    const std::deque<ApbResult> &results = h_.apbs_[0]->results;
    if (trial_.queued && !results.empty() && results.back().cycle == cycle &&
        (results.back().addr == QM_REG_IRQ_CLEAR || results.back().addr == QM_REG_IRQ_STATUS))
      trial_.accesses.push_back({cycle, results.back().data});
  }

  Trial trial_;
  Plan plan_ = {false, 1};
};

}  // namespace qm
