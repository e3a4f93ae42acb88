// =============================================================================
// qm_error_codes.h : reserve, instance count and out-of-memory aborts
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <initializer_list>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"

namespace qm {

template <class Top>
class ErrorCodes : private DirectedSteps<Top> {
  using Steps = DirectedSteps<Top>;
  using Steps::all_idle;
  using Steps::clock_to;
  using Steps::h_;
  using Steps::note;
  using Steps::read_regs;

 public:
  explicit ErrorCodes(Harness<Top> &harness) : Steps(harness, "error_codes") {}

  bool run() {
    auto outer = h_.on_sample;
    h_.on_sample = [this, outer](const Top &top, int instance, uint64_t cycle) {
      if (outer) outer(top, instance, cycle);
      if (instance < kMaxInstances) watch(top, instance);
    };
    bool passed = body();
    h_.on_sample = outer;
    return passed;
  }

 private:
  static constexpr uint32_t kIrqAll   = QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK;
  static constexpr uint32_t kOomRing  = 64;
  static constexpr int      kDetails  = 4;

  struct Watch {
    uint64_t aw = 0, ar = 0, beats = 0;
    uint64_t valids_after_done = 0;
    bool     done = false;
    int      details = 0;
    std::deque<std::pair<uint64_t, uint32_t>> control;  // ID 0 bursts: address, beats left
    uint64_t desc_first = 0, desc_last = 0;              // R beats of the descriptor
    uint32_t desc_beats = 0;
    uint64_t abort_shown = 0;                            // own bundle shows abort
  };

  bool body() {
    const int n = h_.active();

    // Out-of-memory needs more list blocks than the small ring holds
    RefModel plain(h_.job_);
    plain.run();
    uint32_t most = 0;
    for (int i = 0; i < n; i++) most = std::max(most, plain.events(i).list_blocks);
    std::printf("error_codes: %d instances, most list blocks of a binner in the model %u, ring of %u for the "
                "out-of-memory step\n",
                n, most, kOomRing);
    if (most <= kOomRing) note("scene needs at most %u list blocks per binner, so no ring runs out", most);

    // Reserve: one instance, drawn by seed, has a ring below its list
    // watermark, then another one a primitive region below its watermark
    const int ring_low = (int)((h_.knobs_.seed + 2) % (uint64_t)n), prim_low = (int)(h_.knobs_.seed % (uint64_t)n);
    std::printf("error_codes: ring below watermark on instance %d, primitive region on instance %d\n", ring_low,
                prim_low);
    h_.prepare(true);
    patch([&](JobDesc &d) { d.inst[ring_low].list_wm = d.inst[ring_low].ring_size + 1; });
    begin_step("reserve");
    h_.start(true);
    if (!h_.wait(0)) return h_.finish();
    check_step("reserve", QM_ERR_RESERVE_MASK, true, true);
    if (!clear_and_drain()) return h_.finish();

    h_.prepare(false);
    patch([&](JobDesc &d) { d.inst[prim_low].prim_wm = d.inst[prim_low].prim_blocks + 1; });
    begin_step("reserve_prim");
    h_.start(false);
    if (!h_.wait(0)) return h_.finish();
    check_step("reserve_prim", QM_ERR_RESERVE_MASK, true, true);
    if (!clear_and_drain()) return h_.finish();

    // Instance count of the descriptor differs from DESC_LO.INSTS
    h_.prepare(false);
    uint8_t other = n == 2 ? 4 : 2;
    patch([&](JobDesc &d) { d.insts = other; });
    std::printf("error_codes: DESC_LO.INSTS %d, descriptor insts %u\n", n, other);
    begin_step("insts");
    h_.start(false);
    if (!h_.wait(0)) return h_.finish();
    check_step("insts", QM_ERR_REFUSED_MASK, true, true);
    if (!clear_and_drain()) return h_.finish();

    // Small rings without a list watermark, so binning runs out of blocks
    h_.prepare(false);
    patch([&](JobDesc &d) {
      for (int i = 0; i < n; i++) {
        d.inst[i].ring_size = kOomRing;
        d.inst[i].list_wm = 0;
      }
    });
    begin_step("oom");
    h_.start(false);
    if (!h_.wait(0)) return h_.finish();
    check_step("oom", QM_ERR_OOM_MASK, false, false);
    if (!clear_and_drain()) return h_.finish();

    // The same job with its own descriptor and tag must complete
    h_.prepare(false);
    begin_step("clean");
    h_.start(false);
    for (int i = 0; i < n; i++) h_.apbs_[i]->read(QM_REG_ERR);
    if (!h_.wait(0)) return h_.finish();
    for (int i = 0; i < n; i++) {
      uint32_t err = h_.register_value(i, 2);
      if (err & (QM_ERR_TAG_MASK | QM_ERR_REFUSED_MASK))
        note("instance %d: start after three aborts under the same tag refused (ERR 0x%x)", i, err);
    }
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  void patch(const std::function<void(JobDesc &)> &change) {
    uint8_t bytes[kDescBytes];
    h_.dram_.read(h_.placed_.desc_addr, bytes, kDescBytes);
    JobDesc d = JobDesc::decode(bytes);
    change(d);
    d.encode(bytes);
    h_.dram_.write(h_.placed_.desc_addr, bytes, kDescBytes);
  }

  void begin_step(const char *name) {
    step_ = name;
    for (Watch &w : watch_) w = Watch();
    step_from_ = h_.cycle_;
  }

  // Expected: abort done with the error bit (on every instance, or on one
  // and ERR.REMOTE on the others), IRQ_STATUS at ABORT and ERROR, no write
  // burst when nothing may be binned
  void check_step(const char *step, uint32_t bit, bool every, bool no_writes) {
    std::printf("error_codes: step %s\n", step);
    const int n = h_.active();
    int owners = 0;
    for (int i = 0; i < n; i++) {
      const Watch &w = watch_[i];
      uint64_t other_abort = 0;
      for (int k = 0; k < n; k++)
        if (k != i && watch_[k].abort_shown && (!other_abort || watch_[k].abort_shown < other_abort))
          other_abort = watch_[k].abort_shown;
      std::printf("error_codes: %s, instance %d: job start in cycle %llu, descriptor beats %u from cycle %llu to "
                  "%llu, own abort shown from %llu, first abort of another instance shown in %llu\n",
                  step, i, (unsigned long long)step_from_, w.desc_beats, (unsigned long long)w.desc_first,
                  (unsigned long long)w.desc_last, (unsigned long long)w.abort_shown,
                  (unsigned long long)other_abort);
    }
    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> v = read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR, QM_REG_ERR_INFO});
      const Watch &w = watch_[i];
      std::printf("error_codes: %s, instance %d: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, ERR_INFO 0x%x, %llu AR, "
                  "%llu AW, %llu triangle beats taken over %llu cycles\n",
                  step, i, v[0], v[1], v[2], v[3], (unsigned long long)w.ar, (unsigned long long)w.aw,
                  (unsigned long long)w.beats, (unsigned long long)(h_.cycle_ - step_from_));
      uint32_t irq = v[0] & kIrqAll, status = v[1], err = v[2];
      bool own = (err & bit) != 0;
      owners += own;
      // An instance that had the beats it checks before another showed the
      // abort must report the error itself. A later one may abort remotely.
      uint64_t other_abort = 0;
      for (int k = 0; k < n; k++)
        if (k != i && watch_[k].abort_shown && (!other_abort || watch_[k].abort_shown < other_abort))
          other_abort = watch_[k].abort_shown;
      uint64_t checked = bit == QM_ERR_REFUSED_MASK ? w.desc_first : w.desc_last;
      bool before = w.desc_beats && (!other_abort || checked < other_abort);
      if (every && !own && before)
        note("%s: instance %d ERR 0x%x without the expected bit 0x%x, descriptor beat in cycle %llu, another "
             "instance showed abort from cycle %llu",
             step, i, err, bit, (unsigned long long)checked, (unsigned long long)other_abort);
      if (every && !own && !before && !(err & QM_ERR_REMOTE_MASK))
        note("%s: instance %d ERR 0x%x with neither the error bit nor ERR.REMOTE", step, i, err);
      if (!every && !own && !(err & QM_ERR_REMOTE_MASK))
        note("%s: instance %d ERR 0x%x with neither the error bit nor ERR.REMOTE", step, i, err);
      if (irq != (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_ERROR_MASK))
        note("%s: instance %d IRQ_STATUS 0x%x, expected ABORT and ERROR", step, i, v[0]);
      if (status != QM_STATUS_ABORT_DONE_MASK) note("%s: instance %d STATUS 0x%x, expected ABORT_DONE alone", step, i, status);
      if (err & (QM_ERR_AXI_MASK | QM_ERR_TAG_MASK)) note("%s: instance %d ERR 0x%x with AXI or TAG", step, i, err);
      if (v[3] & QM_ERR_INFO_VALID_MASK) note("%s: instance %d ERR_INFO 0x%x holds a capture", step, i, v[3]);
      if (no_writes && w.aw) note("%s: instance %d issued %llu write bursts", step, i, (unsigned long long)w.aw);
      if (w.valids_after_done)
        note("%s: instance %d AXI valid in %llu cycles after abort done", step, i,
             (unsigned long long)w.valids_after_done);
    }
    if (!owners) note("%s: no instance reports the error bit 0x%x", step, bit);
  }

  // Status cleared and every input drained to TLAST before the next start
  bool clear_and_drain() {
    for (int i = 0; i < h_.active(); i++) {
      h_.apbs_[i]->results.clear();
      h_.apbs_[i]->write(QM_REG_IRQ_CLEAR, kIrqAll);
      h_.apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    if (!clock_to([&] { return all_idle(); }, "the status clear")) return false;
    for (int k = 0; k < 20; k++) h_.clock();
    for (int i = 0; i < h_.active(); i++)
      if (h_.tops_[i]->irq) note("%s: instance %d irq high after IRQ_CLEAR", step_, i);
    return true;
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i) {
    Watch &w = watch_[i];
    if (top.psel && top.penable && top.pwrite && top.pready && top.paddr == QM_REG_DESC_LO) w.done = false;
    if (top.irq) w.done = true;
    w.aw += top.m_axi_awvalid && top.m_axi_awready;
    w.ar += top.m_axi_arvalid && top.m_axi_arready;
    if (top.m_axi_arvalid && top.m_axi_arready && (top.m_axi_arid & 7) == 0)
      w.control.push_back({top.m_axi_araddr, (uint32_t)(top.m_axi_arlen & 3) + 1});
    if (top.m_axi_rvalid && top.m_axi_rready && (top.m_axi_rid & 7) == 0 && !w.control.empty()) {
      uint64_t desc = h_.placed_.desc_addr;
      if (w.control.front().first >= desc && w.control.front().first < desc + kDescBytes) {
        if (!w.desc_beats++) w.desc_first = h_.cycle_;
        w.desc_last = h_.cycle_;
      }
      if (!--w.control.front().second) w.control.pop_front();
    }
    if (!w.abort_shown && wide_get(top.sb_out, kSbAbort, 1)) w.abort_shown = h_.cycle_;
    w.beats += top.s_tri_tvalid && top.s_tri_tready;
    bool valid = top.m_axi_arvalid || top.m_axi_awvalid || top.m_axi_wvalid;
    if (w.done && valid) {
      w.valids_after_done++;
      if (w.details++ < kDetails)
        note("%s: instance %d AXI valid after abort done in cycle %llu (ARVALID %u, AWVALID %u, WVALID %u)", step_, i,
             (unsigned long long)h_.cycle_, (unsigned)top.m_axi_arvalid, (unsigned)top.m_axi_awvalid,
             (unsigned)top.m_axi_wvalid);
    }
  }

  Watch watch_[kMaxInstances];
  const char *step_ = "";
  uint64_t step_from_ = 0;
};

}  // namespace qm
