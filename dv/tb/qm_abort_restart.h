// =============================================================================
// qm_abort_restart.h : job start right after a remote abort ends
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <initializer_list>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"
#include "qm_scene_gen.h"

namespace qm {

// B delay of every binning write of instance 1, so that its abort ends last
constexpr uint32_t kRestartSlowB = 300;

// Two instances on 128x96 with fixed latencies and no stalls. The first job
// runs three times from reset, and the passes must match cycle for cycle.
inline Job abort_restart_setup(uint64_t seed, HarnessKnobs &knobs, const JobDesc *const &placed) {
  Job job = random_scene(seed, 2, 400, 128, 96, kFormatRgba8);
  DramKnobs &dram = knobs.dram;
  dram.read_latency_min = dram.read_latency_max = 40;
  dram.b_delay_min = dram.b_delay_max = 8;
  dram.ar_stall = dram.aw_stall = dram.w_stall = dram.r_gap = 0;
  knobs.geom.gap_rate = 0;
  knobs.shader.latency_min = knobs.shader.latency_max = 60;

  // Ring, list pool, primitive blocks, records and bitmap of instance 1
  dram.b_floor = [&placed](uint64_t addr) -> uint32_t {
    if (!placed) return 0;
    const InstanceDesc &slow = placed->inst[1];
    return addr >= slow.ring_addr && addr < slow.bmp_base + 8192 ? kRestartSlowB : 0;
  };
  return job;
}

template <class Top>
class AbortRestart : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  AbortRestart(Harness<Top> &harness, int offset) : Steps(harness, "abort_restart"), offset_(offset) {}

  bool run() {
    return Steps::run_watched(*this);
  }

 private:
  static constexpr int      kLead        = 0;      // CTRL.ABORT, then the early start
  static constexpr int      kLate        = 1;      // remote abort, then the late start
  static constexpr uint32_t kFirstTag    = 1;
  static constexpr uint32_t kStaleTag    = 6;
  static constexpr uint32_t kNextTag     = 9;
  static constexpr uint64_t kRefusedSpan = 4000;
  static constexpr uint64_t kTrace       = 8;      // bundle cycles printed from F - 2
  static constexpr uint32_t kCauses      = QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK |
                                           QM_ERR_REMOTE_MASK | QM_ERR_RESERVE_MASK | QM_ERR_TAG_MASK;
  static constexpr uint32_t kAnyCause    = ~0u;

  enum Outcome { kBusy, kJobDone, kAbortDone, kRefused, kUnclear };

  // Cycles of one pass of the first job, counted from its start
  struct Pass {
    uint64_t abort_write = 0;
    uint64_t shown[2]    = {};
    uint64_t irq[2]      = {};
    uint64_t last_b      = 0;
    uint64_t low_read    = 0;
    uint32_t writes_at_shown = 0;
  };

  // Instance 1 after the refused start
  struct Refusal {
    uint64_t bundle_lo = 0, bundle_hi = 0;
    uint64_t changed = 0, valids = 0, beats = 0;
  };

  bool body() {
    std::printf("abort_restart: DESC_LO of instance 0 placed in cycle F%+d\n", offset_);

    // An APB read takes two cycles, so F comes from two passes that read
    // STATUS of instance 1 in even and in odd cycles
    Pass even, odd, placed;
    if (!first_job(0, false, even) || !first_job(1, false, odd)) return h_.finish();
    f_ = std::min(even.low_read, odd.low_read);
    if (std::max(even.low_read, odd.low_read) - f_ != 1) {
      note("BUSY of instance 1 first read low in cycle %llu (even reads) and %llu (odd reads), so the passes differ",
           (unsigned long long)even.low_read, (unsigned long long)odd.low_read);
      return h_.finish();
    }

    // Third pass with the start of instance 0 in cycle F + offset
    if (!first_job((int)(f_ % 2), true, placed)) return finish_report();
    check_passes(even, odd, placed);
    check_first_job();
    if (start_lead() && start_late()) next_job();
    return finish_report();
  }

  // ---------------------------------------------------------------------------
  // First job, aborted by software on instance 0
  // ---------------------------------------------------------------------------
  // STATUS of instance 1 is read back to back from the CTRL.ABORT write, with
  // the access phases in cycles of one parity, until it shows BUSY low. With
  // place set, DESC_LO is also written to instance 0 in cycle F + offset.
  bool first_job(int parity, bool place, Pass &pass) {
    h_.prepare(true);
    h_.tag_ = kFirstTag;
    h_.start(true);
    pass = Pass();
    pass_ = &pass;
    tracing_ = place;
    const uint64_t delay = 100 + 40 * (h_.knobs_.seed % 4);
    if (!clock_to([&] { return shows(kLead, kSbActive) && shows(kLate, kSbActive); }, "both instances showing active"))
      return false;
    for (uint64_t k = 0; k < delay; k++) h_.clock();
    if (!clock_to([&] { return writes_out(kLate) > 0; }, "a write of instance 1 outstanding")) return false;

    ApbTb<Top> &lead = *h_.apbs_[kLead], &late = *h_.apbs_[kLate];
    lead.results.clear();
    late.results.clear();
    lead.write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    bool tidied = false, queued = false;
    size_t seen = 0;
    for (uint64_t k = 0;; k++) {
      if (k == h_.knobs_.idle_limit) {
        note("BUSY of instance 1 not read low within %llu cycles of CTRL.ABORT", (unsigned long long)k);
        return false;
      }
      const uint64_t now = h_.cycle_ - h_.job_start_;

      // Status of instance 0 once it interrupts, then its IRQ and ERR cleared
      // and its frame presented again
      if (!tidied && pass.irq[kLead] && lead.idle()) {
        if (place && !h_.geoms_[kLead]->ended()) note("instance 0 input not drained to TLAST at abort done");
        h_.geoms_[kLead]->reset();
        lead.results.clear();
        for (uint16_t addr : {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR}) lead.read(addr);
        lead.write(QM_REG_IRQ_CLEAR, kIrqAll);
        lead.write(QM_REG_ERR, 0xffffffffu);
        lead.write(QM_REG_IRQ_ENABLE, kIrqAll);
        lead.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
        tidied = true;
      }

      // Setup phase one cycle ahead of the access phase
      if (place && now + 1 == f_ + (uint64_t)offset_) {
        if (!tidied || !lead.idle()) {
          note("instance 0 not ready for DESC_LO in cycle F%+d (abort done %s, APB %s)", offset_,
               tidied ? "seen" : "not seen", lead.idle() ? "idle" : "busy");
          return false;
        }
        h_.tag_ = kStaleTag;
        h_.ports_[kLead]->new_phase();
        lead.write(QM_REG_DESC_LO, h_.desc_lo());
        queued = true;
      }
      if (!pass.low_read && late.idle() && (now + 1) % 2 == (uint64_t)parity) late.read(QM_REG_STATUS);
      if (pass.low_read && pass.irq[kLate] && (!place || (queued && lead.idle()))) break;

      h_.clock();
      for (; seen < late.results.size(); seen++) {
        const ApbResult &r = late.results[seen];
        if (!r.write && !(r.data & QM_STATUS_BUSY_MASK) && !pass.low_read) pass.low_read = r.cycle - h_.job_start_;
      }
    }
    pass_ = nullptr;
    if (!place) return true;

    const std::deque<ApbResult> &r = lead.results;
    if (r.size() < 3) {
      note("status reads of instance 0 after its abort did not complete");
      return false;
    }
    settled(kLead, "tag 1", kAbortDone, 0, r[0].data, r[1].data, r[2].data);
    for (const ApbResult &w : r)
      if (w.write && w.addr == QM_REG_DESC_LO) desc_write_ = w.cycle - h_.job_start_;
    if (desc_write_ != f_ + (uint64_t)offset_)
      note("DESC_LO of instance 0 written in cycle F%+lld, placed for F%+d", (long long)desc_write_ - (long long)f_,
           offset_);
    return true;
  }

  // The third pass must repeat the first two, and instance 1 must end its
  // abort after instance 0 with a write answered during it
  void check_passes(const Pass &even, const Pass &odd, const Pass &placed) {
    for (const Pass *p : {&even, &odd})
      if (p->abort_write != placed.abort_write || p->shown[0] != placed.shown[0] || p->shown[1] != placed.shown[1] ||
          p->irq[0] != placed.irq[0] || p->irq[1] != placed.irq[1] || p->last_b != placed.last_b)
        note("%s pass differs from the third: CTRL.ABORT %llu/%llu, abort shown %llu/%llu and %llu/%llu, irq "
             "%llu/%llu and %llu/%llu, last B of instance 1 %llu/%llu",
             p == &even ? "even" : "odd", (unsigned long long)p->abort_write,
             (unsigned long long)placed.abort_write, (unsigned long long)p->shown[0],
             (unsigned long long)placed.shown[0], (unsigned long long)p->shown[1],
             (unsigned long long)placed.shown[1], (unsigned long long)p->irq[0], (unsigned long long)placed.irq[0],
             (unsigned long long)p->irq[1], (unsigned long long)placed.irq[1], (unsigned long long)p->last_b,
             (unsigned long long)placed.last_b);
    if (placed.low_read != f_)
      note("BUSY of instance 1 first read low in cycle %llu of the third pass, %llu before",
           (unsigned long long)placed.low_read, (unsigned long long)f_);
    if (!placed.writes_at_shown) note("instance 1 had no write outstanding when it showed abort");
    if (placed.last_b <= placed.shown[kLate] || placed.last_b >= f_)
      note("last B response of instance 1 in cycle %llu, expected after its abort showed in %llu and before F (%llu)",
           (unsigned long long)placed.last_b, (unsigned long long)placed.shown[kLate], (unsigned long long)f_);
    if (!placed.irq[kLead] || placed.irq[kLead] >= f_)
      note("instance 0 interrupted in cycle %llu, not before F (%llu)", (unsigned long long)placed.irq[kLead],
           (unsigned long long)f_);
    pass_figures_ = placed;
  }

  // Instance 1 ends the first job in a remote abort. Its interrupts are then
  // cleared and all three enabled.
  void check_first_job() {
    std::vector<uint32_t> v = read_regs(kLate, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    settled(kLate, "tag 1", kAbortDone, QM_ERR_REMOTE_MASK, v[0], v[1], v[2]);
    ApbTb<Top> &late = *h_.apbs_[kLate];
    late.write(QM_REG_IRQ_CLEAR, kIrqAll);
    late.write(QM_REG_ERR, 0xffffffffu);
    late.write(QM_REG_IRQ_ENABLE, kIrqAll);
  }

  // ---------------------------------------------------------------------------
  // Second job, started on instance 0 alone
  // ---------------------------------------------------------------------------
  // Instance 0 must show active and is then aborted by software. Instance 1
  // never took part, so instance 0 must show its owe bit under tag 6.
  bool start_lead() {
    const Top &lead = *h_.tops_[kLead];
    if (!clock_to([&] { return shows(kLead, kSbActive) || shows(kLead, kSbAbort) || lead.irq; },
                  "instance 0 showing active in the second job"))
      return false;
    active_after_ = h_.cycle_ - h_.job_start_ - desc_write_;
    if (!shows(kLead, kSbActive)) {
      std::vector<uint32_t> v = read_regs(kLead, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
      note("second job of instance 0 ended without showing active: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x", v[0],
           v[1], v[2]);
      return false;
    }

    h_.apbs_[kLead]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!clock_to([&] { return lead.irq && all_idle(); }, "abort done of the second job on instance 0")) return false;
    for (int k = 0; k < 20; k++) h_.clock();
    owe_seen_ = (uint32_t)wide_get(lead.sb_out, kSbOwe, 4);
    tag_seen_ = (uint32_t)wide_get(lead.sb_out, kSbTag, 4);
    if (owe_seen_ != 1u << kLate || tag_seen_ != kStaleTag)
      note("instance 0 shows owe 0x%x under tag %u after aborting the second job, expected 0x%x under tag %u",
           owe_seen_, tag_seen_, 1u << kLate, kStaleTag);
    settle(kLead, "tag 6", kAbortDone, 0);
    if (!h_.geoms_[kLead]->ended()) note("instance 0 input not drained to TLAST at abort done");
    return true;
  }

  // ---------------------------------------------------------------------------
  // Late start of instance 1 under tag 6
  // ---------------------------------------------------------------------------
  // Refused at once by case 1: no bundle change, no AXI valid, no beat taken.
  // A start that is taken instead is aborted by software after the span.
  bool start_late() {
    ApbTb<Top> &late = *h_.apbs_[kLate];
    const Top &top = *h_.tops_[kLate];
    late_status_ = read_regs(kLate, {QM_REG_STATUS})[0];
    if (!h_.geoms_[kLate]->ended()) note("instance 1 input not drained to TLAST at abort done");
    h_.geoms_[kLate]->reset();

    refusal_ = Refusal();
    refusal_.bundle_lo = wide_get(top.sb_out, 0, 64);
    refusal_.bundle_hi = wide_get(top.sb_out, 64, kSbWidth - 64);
    h_.ports_[kLate]->new_phase();
    late.results.clear();
    late.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    late.write(QM_REG_DESC_LO, h_.desc_lo());
    refusing_ = true;
    if (!clock_to([&] { return late.idle(); }, "the DESC_LO write of instance 1")) return false;
    for (uint64_t k = 0; k < kRefusedSpan; k++) h_.clock();
    refusing_ = false;

    std::vector<uint32_t> v = read_regs(kLate, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR, QM_REG_DESC_LO});
    late_seen_ = v;
    settled(kLate, "tag 6", kRefused, QM_ERR_TAG_MASK, v[0], v[1], v[2]);
    if (v[1] != late_status_)
      note("STATUS of instance 1 0x%x after its start under tag %u, 0x%x before", v[1], kStaleTag, late_status_);
    if (!top.irq) note("instance 1 irq low with IRQ_STATUS.ERROR enabled");
    if (refusal_.changed || refusal_.valids || refusal_.beats)
      note("instance 1 after its start under tag %u: bundle changed in %llu cycles, AXI valid in %llu, %llu "
           "triangle beats taken",
           kStaleTag, (unsigned long long)refusal_.changed, (unsigned long long)refusal_.valids,
           (unsigned long long)refusal_.beats);
    if (!(v[1] & QM_STATUS_BUSY_MASK)) return true;

    // Taken instead, so the instance bins alone and never completes
    note("instance 1 started under tag %u and shows phase %u with STATUS.PHASE %u %llu cycles later", kStaleTag,
         (unsigned)wide_get(top.sb_out, kSbPhase, 2), (v[1] & QM_STATUS_PHASE_MASK) >> QM_STATUS_PHASE_SHIFT,
         (unsigned long long)kRefusedSpan);
    late.write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    for (int polls = 0; polls < 2000; polls++) {
      for (int k = 0; k < 100; k++) h_.clock();
      if (read_regs(kLate, {QM_REG_STATUS})[0] & QM_STATUS_BUSY_MASK) continue;
      settle(kLate, "tag 6 and CTRL.ABORT", kAbortDone, kAnyCause);
      return true;
    }
    note("instance 1 still busy 200,000 cycles after CTRL.ABORT");
    return false;
  }

  // ---------------------------------------------------------------------------
  // Third job under a new tag, on fresh memory, against the model
  // ---------------------------------------------------------------------------
  bool next_job() {
    tracing_ = false;
    for (int i = 0; i < h_.active(); i++) {
      if (h_.ports_[i]->writes_pending()) note("instance %d writes pending before the next job", i);
      if (!h_.geoms_[i]->accepted) continue;
      if (!h_.geoms_[i]->ended()) note("instance %d input not drained to TLAST before the next job", i);
      h_.geoms_[i]->reset();
    }
    h_.dram_.clear();
    h_.place_memory();
    h_.clear_tracking();
    for (int i = 0; i < h_.active(); i++) {
      h_.apbs_[i]->results.clear();
      h_.apbs_[i]->write(QM_REG_IRQ_CLEAR, kIrqAll);
      h_.apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
      h_.apbs_[i]->write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
    }
    if (!clock_to([&] { return all_idle(); }, "the status clear")) return false;
    h_.tag_ = kNextTag;
    for (int i = 0; i < h_.active(); i++) {
      h_.apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
      h_.apbs_[i]->write(QM_REG_DESC_LO, h_.desc_lo());
      if (!clock_to([&] { return all_idle(); }, "the start of the next job")) return false;
    }
    for (int i = 0; i < h_.active(); i++)
      for (const ApbResult &r : h_.apbs_[i]->results)
        if (r.slverr) note("instance %d PSLVERR on a start of the next job", i);
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    if (!h_.wait(0)) return false;
    h_.collect_status();
    for (int i = 0; i < h_.active(); i++)
      settled(i, "tag 9", kJobDone, 0, h_.register_value(i, 0), h_.register_value(i, 1), h_.register_value(i, 2));
    h_.check_results();

    // No job left active and no owe bit left
    for (int i = 0; i < h_.active(); i++) {
      const Top &top = *h_.tops_[i];
      if (wide_get(top.sb_out, kSbActive, 1) || wide_get(top.sb_out, kSbAbort, 1) || wide_get(top.sb_out, kSbOwe, 4))
        note("instance %d shows active %u, abort %u, owe 0x%x after the last job", i,
             (unsigned)wide_get(top.sb_out, kSbActive, 1), (unsigned)wide_get(top.sb_out, kSbAbort, 1),
             (unsigned)wide_get(top.sb_out, kSbOwe, 4));
    }
    return true;
  }

  // ---------------------------------------------------------------------------
  // Outcome of a start
  // ---------------------------------------------------------------------------
  static Outcome outcome(uint32_t irq, uint32_t status, uint32_t err) {
    if (status & QM_STATUS_BUSY_MASK) return kBusy;
    if ((irq & (QM_IRQ_STATUS_DONE_MASK | QM_IRQ_STATUS_ABORT_MASK)) == QM_IRQ_STATUS_DONE_MASK) return kJobDone;
    if ((irq & (QM_IRQ_STATUS_DONE_MASK | QM_IRQ_STATUS_ABORT_MASK)) == QM_IRQ_STATUS_ABORT_MASK &&
        status == QM_STATUS_ABORT_DONE_MASK)
      return kAbortDone;
    if ((irq & kIrqAll) == QM_IRQ_STATUS_ERROR_MASK && (err & QM_ERR_TAG_MASK)) return kRefused;
    return kUnclear;
  }

  static const char *outcome_name(Outcome outcome) {
    static const char *const names[] = {"busy", "job done", "abort done", "refused", "unclear"};
    return names[outcome];
  }

  void settle(int i, const char *start, Outcome want, uint32_t causes) {
    std::vector<uint32_t> v = read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    settled(i, start, want, causes, v[0], v[1], v[2]);
  }

  void settled(int i, const char *start, Outcome want, uint32_t causes, uint32_t irq, uint32_t status, uint32_t err) {
    Outcome got = outcome(irq, status, err);
    ledger_ += std::string(ledger_.empty() ? "" : ", ") + "instance " + std::to_string(i) + " " + start + " " +
               outcome_name(got);
    if (got != want || (causes != kAnyCause && (err & kCauses) != causes))
      note("instance %d after its start under %s: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, expected %s with ERR "
           "causes 0x%x",
           i, start, irq, status, err, outcome_name(want), causes);
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    if (i > kLate) return;
    const uint64_t now = cycle - h_.job_start_;
    if (pass_) {
      Pass &p = *pass_;
      if (i == kLead && top.psel && top.penable && top.pready && top.pwrite && top.paddr == QM_REG_CTRL)
        p.abort_write = now;
      if (!p.shown[i] && wide_get(top.sb_out, kSbAbort, 1)) {
        p.shown[i] = now;
        if (i == kLate) p.writes_at_shown = writes_out(kLate);
      }
      if (p.abort_write && !p.irq[i] && top.irq) p.irq[i] = now;
      if (i == kLate && top.m_axi_bvalid && top.m_axi_bready) p.last_b = now;
    }
    if (tracing_ && i == kLate && now + 2 >= f_ && now < f_ + kTrace - 2) {
      trace_abort_ += wide_get(top.sb_out, kSbAbort, 1) ? '1' : '0';
      trace_active_ += wide_get(top.sb_out, kSbActive, 1) ? '1' : '0';
    }
    if (refusing_ && i == kLate) {
      bool changed = wide_get(top.sb_out, 0, 64) != refusal_.bundle_lo ||
                     wide_get(top.sb_out, 64, kSbWidth - 64) != refusal_.bundle_hi;
      refusal_.changed += changed;
      refusal_.valids += top.m_axi_arvalid || top.m_axi_awvalid || top.m_axi_wvalid;
      refusal_.beats += top.s_tri_tvalid && top.s_tri_tready;
    }
  }

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  bool shows(int i, int field) const { return wide_get(h_.tops_[i]->sb_out, field, 1) != 0; }

  uint32_t writes_out(int i) const {
    uint32_t total = 0;
    for (uint32_t count : h_.writes_out_[i]) total += count;
    return total;
  }

  bool finish_report() {
    const Pass &p = pass_figures_;
    std::printf("abort_restart: first job CTRL.ABORT in cycle %llu, abort shown by instance 0 in %llu and by "
                "instance 1 in %llu with %u writes outstanding, irq of instance 0 in %llu, last B of instance 1 in "
                "%llu, F = %llu, irq of instance 1 in %llu\n",
                (unsigned long long)p.abort_write, (unsigned long long)p.shown[kLead],
                (unsigned long long)p.shown[kLate], p.writes_at_shown, (unsigned long long)p.irq[kLead],
                (unsigned long long)p.last_b, (unsigned long long)f_, (unsigned long long)p.irq[kLate]);
    std::printf("abort_restart: instance 1 from F-2 shows abort %s and active %s\n", trace_abort_.c_str(),
                trace_active_.c_str());
    std::printf("abort_restart: DESC_LO of instance 0 in F%+lld, active %llu cycles after it, owe 0x%x under tag %u "
                "after its abort\n",
                (long long)desc_write_ - (long long)f_, (unsigned long long)active_after_, owe_seen_, tag_seen_);
    if (late_seen_.size() == 4)
      std::printf("abort_restart: instance 1 after its start under tag %u: IRQ_STATUS 0x%x, STATUS 0x%x (0x%x "
                  "before), ERR 0x%x, DESC_LO 0x%x\n",
                  kStaleTag, late_seen_[0], late_seen_[1], late_status_, late_seen_[2], late_seen_[3]);
    std::printf("abort_restart: starts: %s\n", ledger_.c_str());
    return h_.finish();
  }

  int offset_;
  uint64_t f_ = 0;
  uint64_t desc_write_ = 0, active_after_ = 0;
  Pass *pass_ = nullptr;
  Pass pass_figures_;
  bool tracing_ = false, refusing_ = false;
  std::string trace_abort_, trace_active_;
  Refusal refusal_;
  uint32_t owe_seen_ = 0, tag_seen_ = 0, late_status_ = 0;
  std::vector<uint32_t> late_seen_;
  std::string ledger_;
};

}  // namespace qm
