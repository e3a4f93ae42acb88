// =============================================================================
// qm_error_capture.h : exact AXI error capture in every traffic class
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"

namespace qm {

template <class Top>
class ErrorCapture : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  explicit ErrorCapture(Harness<Top> &harness) : Steps(harness, "error_capture") {}

  bool run() { return Steps::run_watched(*this); }

 private:
  static constexpr int      kStatusPolls = 4000;
  static constexpr uint64_t kSetWithin   = 64;  // cycles after the error response that ERR is read for
  static constexpr uint64_t kIrqWithin   = 8;
  static constexpr uint64_t kReadSet     = 2;  // a bit set in cycle h + 1 reads set from h + 2
  static constexpr uint64_t kIrqRise     = 3;  // one cycle after IRQ_STATUS.ERROR reads set

  // One failing range of instance 0, read ranges failing on their own beats
  struct Step {
    const char *name;
    int         id;
    bool        read;
    uint64_t    lo, hi;
  };

  // First error response of instance 0 and the bursts it belongs to
  struct Trace {
    std::deque<uint64_t> reads[16], writes[16];
    uint32_t beat[16] = {};
    uint64_t error_cycle = 0;
    int      error_id = -1;
    uint8_t  error_resp = 0;
    uint64_t error_addr = 0;
    uint32_t error_beat = 0;
    bool     error_read = false;
    uint64_t irq_rise = 0;
    bool     irq_before = false;
    uint64_t err_reads = 0, wrong_reads = 0;
    bool     err_seen = false;
    uint64_t last_clear = 0, first_set = 0;  // ERR reads around the error response
  };

  std::vector<Step> steps() const {
    const JobDesc &d = h_.job_.desc;
    const InstanceDesc &own = d.inst[0];
    uint64_t pool = h_.placed_.pool_base[0];
    // The last row of tile row 0, which instance 0 stores on every count
    uint64_t last_row = d.color_addr + (uint64_t)d.pitch * std::min<uint64_t>(31, d.height - 1);
    return {
        {"fetch", 1, true, own.prim_base + 32, own.prim_base + 64},
        {"ring", 0, true, own.ring_addr + 64, own.ring_addr + 96},
        {"load", 2, true, d.samp_addr + 32, d.samp_addr + 64},
        {"bin", 4, false, pool + 128, pool + 128ull * own.ring_size},
        {"store", 5, false, last_row, last_row + d.pitch},
    };
  }

  bool body() {
    const int n = h_.active();
    bool first = true;
    bool later_beat = false;
    std::vector<Step> plan;
    for (size_t k = 0;; k++) {
      h_.prepare(first);
      if (first) plan = steps();
      if (k == plan.size()) break;
      const Step &step = plan[k];
      uint8_t resp = ((h_.knobs_.seed + k) & 1) ? 2 : 3;
      Dram::ErrorRange range{step.lo, step.hi, resp, step.read, !step.read, 0, step.id};
      range.per_beat = step.read;
      h_.dram_.errors.push_back(range);

      trace_ = Trace();
      polling_ = true;
      h_.start(first);
      for (int i = 0; i < n; i++) h_.apbs_[i]->write(QM_REG_IRQ_ENABLE, kIrqAll);
      if (!clock_to(
              [&] {
                return trace_.err_seen || (h_.tops_[0]->irq && !trace_.error_cycle) ||
                       (trace_.error_cycle && h_.cycle_ > trace_.error_cycle + kSetWithin);
              },
              "an error response"))
        return h_.finish();
      if (first)
        for (int i = 0; i < n; i++) h_.check_start(i);
      first = false;
      polling_ = false;
      if (!clock_to([&] { return all_idle(); }, "the ERR reads")) return h_.finish();
      if (trace_.error_cycle &&
          !clock_to([&] { return h_.cycle_ > trace_.error_cycle + kIrqWithin; }, "the interrupt"))
        return h_.finish();
      if (!trace_.error_cycle) {
        note("%s: no error response on class %d, the job completed", step.name, step.id);
      } else {
        auto after = [&](uint64_t at) { return at ? (long long)at - (long long)trace_.error_cycle : 0LL; };
        std::printf("error_capture: %s, %s on ID %d at cycle %llu, beat %u of the burst at 0x%010llx, ERR.AXI "
                    "read clear at %+lld and set at %+lld, irq at %+lld, %llu ERR reads\n",
                    step.name, trace_.error_resp == 3 ? "DECERR" : "SLVERR", trace_.error_id,
                    (unsigned long long)trace_.error_cycle, trace_.error_beat,
                    (unsigned long long)trace_.error_addr, after(trace_.last_clear), after(trace_.first_set),
                    after(trace_.irq_rise), (unsigned long long)trace_.err_reads);
        later_beat |= trace_.error_read && trace_.error_beat > 0;
        if (trace_.error_id != step.id || trace_.error_resp != resp)
          note("%s: first error response on ID %d with %u, injected on ID %d with %u", step.name, trace_.error_id,
               trace_.error_resp, step.id, resp);

        if (trace_.wrong_reads || !trace_.err_seen)
          note("%s: %llu ERR reads wrong, ERR.AXI read clear at %+lld and set at %+lld, set due from +%llu",
               step.name, (unsigned long long)trace_.wrong_reads, after(trace_.last_clear), after(trace_.first_set),
               (unsigned long long)kReadSet);
        if (trace_.irq_before || trace_.irq_rise != trace_.error_cycle + kIrqRise)
          note("%s: irq %s at %+lld, due at +%llu", step.name, trace_.irq_before ? "high before the response" : "rose",
               after(trace_.irq_rise), (unsigned long long)kIrqRise);
      }
      if (!abort_done(step.name)) return h_.finish();
      check_capture(step);
      if (!Steps::clear_status()) return h_.finish();
      h_.dram_.errors.clear();
    }
    if (!later_beat) {
      std::printf("COVER MISSED: read error on a beat after the first of its burst\n");
      note("no read error on a beat after the first of its burst");
    }

    // The same job without an error must complete
    h_.start(false);
    if (!h_.wait(0)) return h_.finish();
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  // STATUS of every instance until BUSY falls with ABORT_DONE set
  bool abort_done(const char *name) {
    for (int i = 0; i < h_.active(); i++) {
      bool done = false;
      for (int k = 0; k < kStatusPolls && !done; k++) {
        uint32_t status = read_regs(i, {QM_REG_STATUS})[0];
        done = !(status & QM_STATUS_BUSY_MASK);
        if (done && !(status & QM_STATUS_ABORT_DONE_MASK))
          note("%s: instance %d STATUS 0x%x, job ended without ABORT_DONE", name, i, status);
      }
      if (!done) {
        note("%s: instance %d still busy after %d STATUS reads", name, i, kStatusPolls);
        return false;
      }
    }
    return true;
  }

  // Capture of instance 0 before and after the ERR.AXI clear, and no
  // capture on the others
  void check_capture(const Step &step) {
    std::vector<uint32_t> before =
        read_regs(0, {QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_ERR_ADDR_LO, QM_REG_ERR_ADDR_HI});
    h_.apbs_[0]->write(QM_REG_ERR, QM_ERR_AXI_MASK);
    clock_to([&] { return all_idle(); }, "the ERR.AXI clear");
    std::vector<uint32_t> after = read_regs(0, {QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_ERR_ADDR_LO, QM_REG_ERR_ADDR_HI});
    auto address = [](const std::vector<uint32_t> &v) { return (uint64_t)v[2] | (uint64_t)(v[3] & 0xff) << 32; };
    auto resp_of = [](uint32_t info) { return (info & QM_ERR_INFO_RESP_MASK) >> QM_ERR_INFO_RESP_SHIFT; };
    uint32_t info = before[1];
    std::printf("error_capture: %s, ERR 0x%x, ERR_INFO 0x%08x, ERR_ADDR 0x%010llx, after the clear ERR 0x%x, "
                "ERR_INFO 0x%08x, ERR_ADDR 0x%010llx\n",
                step.name, before[0], info, (unsigned long long)address(before), after[0], after[1],
                (unsigned long long)address(after));
    if (trace_.error_cycle) {
      if (!(before[0] & QM_ERR_AXI_MASK) || !(info & QM_ERR_INFO_VALID_MASK))
        note("%s: ERR.AXI or ERR_INFO.VALID not set (ERR 0x%x, ERR_INFO 0x%x)", step.name, before[0], info);
      if ((int)(info & QM_ERR_INFO_CLASS_MASK) != trace_.error_id || resp_of(info) != trace_.error_resp)
        note("%s: ERR_INFO class %u response %u, first error response on ID %d with %u", step.name,
             info & QM_ERR_INFO_CLASS_MASK, resp_of(info), trace_.error_id, trace_.error_resp);
      if (address(before) != trace_.error_addr)
        note("%s: ERR_ADDR 0x%010llx, the failing burst starts at 0x%010llx (beat %u failed)", step.name,
             (unsigned long long)address(before), (unsigned long long)trace_.error_addr, trace_.error_beat);
    }
    if (after[0] & QM_ERR_AXI_MASK) note("%s: ERR.AXI still set after its W1C clear", step.name);
    if (after[1] & QM_ERR_INFO_VALID_MASK) note("%s: ERR_INFO.VALID still set after the ERR.AXI clear", step.name);
    if ((after[1] & ~QM_ERR_INFO_VALID_MASK) != (info & ~QM_ERR_INFO_VALID_MASK) || address(after) != address(before))
      note("%s: capture not kept over the ERR.AXI clear (ERR_INFO 0x%x to 0x%x, ERR_ADDR 0x%010llx to 0x%010llx)",
           step.name, info, after[1], (unsigned long long)address(before), (unsigned long long)address(after));
    for (int i = 1; i < h_.active(); i++) {
      std::vector<uint32_t> other = read_regs(i, {QM_REG_ERR, QM_REG_ERR_INFO});
      if (!(other[0] & QM_ERR_REMOTE_MASK) || (other[0] & QM_ERR_AXI_MASK) || (other[1] & QM_ERR_INFO_VALID_MASK))
        note("%s: instance %d ERR 0x%x ERR_INFO 0x%x, expected ERR.REMOTE and no capture", step.name, i, other[0],
             other[1]);
    }
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    if (i != 0) {
      if ((top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rresp) ||
          (top.m_axi_bvalid && top.m_axi_bready && top.m_axi_bresp))
        note("instance %d took an error response in cycle %llu", i, (unsigned long long)cycle);
      return;
    }
    Trace &t = trace_;
    bool fresh = !t.error_cycle;

    // Bursts by ID, reads before writes, so a read wins a tie
    if (top.m_axi_arvalid && top.m_axi_arready) t.reads[top.m_axi_arid & 15].push_back(top.m_axi_araddr);
    if (top.m_axi_rvalid && top.m_axi_rready) {
      int id = top.m_axi_rid & 15;
      uint64_t addr = t.reads[id].empty() ? ~0ull : t.reads[id].front();
      if (top.m_axi_rresp && !t.error_cycle) record(cycle, id, (uint8_t)top.m_axi_rresp, addr, t.beat[id], true);
      t.beat[id]++;
      if (top.m_axi_rlast) {
        if (!t.reads[id].empty()) t.reads[id].pop_front();
        t.beat[id] = 0;
      }
    }
    if (top.m_axi_awvalid && top.m_axi_awready) t.writes[top.m_axi_awid & 15].push_back(top.m_axi_awaddr);
    if (top.m_axi_bvalid && top.m_axi_bready) {
      int id = top.m_axi_bid & 15;
      uint64_t addr = t.writes[id].empty() ? ~0ull : t.writes[id].front();
      if (!t.writes[id].empty()) t.writes[id].pop_front();
      if (top.m_axi_bresp && !t.error_cycle) record(cycle, id, (uint8_t)top.m_axi_bresp, addr, 0, false);
    }

    // irq with every interrupt enabled, which only the error can raise
    if (top.irq && !t.irq_rise) {
      if (fresh) t.irq_before = true;
      t.irq_rise = cycle;
    }

    // ERR read back to back. ERR.AXI is set in the cycle after the error
    // response, so it reads set from the cycle after that.
    const std::deque<ApbResult> &results = h_.apbs_[0]->results;
    if (!results.empty() && results.back().cycle == cycle && !results.back().write &&
        results.back().addr == QM_REG_ERR && polling_) {
      bool set = (results.back().data & QM_ERR_AXI_MASK) != 0;
      bool due = t.error_cycle && cycle >= t.error_cycle + kReadSet;
      t.err_reads++;
      t.wrong_reads += set != due;
      if (set && !t.err_seen) t.first_set = cycle;
      if (!set) t.last_clear = cycle;
      t.err_seen |= set;
    }
    if (polling_ && !t.err_seen && h_.apbs_[0]->idle()) h_.apbs_[0]->read(QM_REG_ERR);
  }

  void record(uint64_t cycle, int id, uint8_t resp, uint64_t addr, uint32_t beat, bool read) {
    trace_.error_cycle = cycle;
    trace_.error_id = id;
    trace_.error_resp = resp;
    trace_.error_addr = addr;
    trace_.error_beat = beat;
    trace_.error_read = read;
  }

  Trace trace_;
  bool polling_ = false;
};

}  // namespace qm
