// =============================================================================
// qm_start_probe.h : job starts beside job ends, aborts and resets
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

enum ProbeCase { kProbeDoneAbort, kProbeDoneLate, kProbeSelfAbort, kProbeResetStart, kProbeFourAbort, kProbeCount };

inline const char *probe_case_name(int probe_case) {
  static const char *const names[kProbeCount] = {"done_abort", "done_late", "self_abort", "reset_start",
                                                 "four_abort"};
  return probe_case >= 0 && probe_case < kProbeCount ? names[probe_case] : "none";
}

inline int probe_case_code(const std::string &name) {
  for (int probe_case = 0; probe_case < kProbeCount; probe_case++)
    if (name == probe_case_name(probe_case)) return probe_case;
  return -1;
}

// Binning writes of one instance answered late, so that its abort ends last
struct ProbeSlow {
  int            instance = -1;
  uint32_t       delay    = 800;
  bool           on       = false;
  const JobDesc *desc     = nullptr;

  bool covers(uint64_t addr) const {
    if (instance < 0 || !desc) return false;
    const InstanceDesc &own = desc->inst[instance];
    return (addr >= own.prim_base && addr < own.prim_base + 128ull * own.prim_blocks) ||
           (addr >= own.rec_base && addr < own.rec_base + (2ull << 20)) ||
           (addr >= own.bmp_base && addr < own.bmp_base + 8192);
  }

  uint32_t floor(uint64_t addr) const { return on && covers(addr) ? delay : 0; }
};

// Every latency is fixed and no port stalls, so a job run again from reset
// repeats to the cycle
inline int start_probe_setup(int probe_case, uint64_t seed, uint8_t format, Job &job, HarnessKnobs &knobs,
                             ProbeSlow &slow) {
  const int insts = probe_case == kProbeFourAbort ? 4 : 2;
  job = random_scene(seed, insts, 40 * insts, 64, 64, format);
  job.desc.flags = kFlagStoreColor;
  knobs.dram.read_latency_min = knobs.dram.read_latency_max = 40;
  knobs.dram.b_delay_min = knobs.dram.b_delay_max = 16;
  knobs.dram.ar_stall = knobs.dram.aw_stall = knobs.dram.w_stall = knobs.dram.r_gap = 0;
  knobs.shader.latency_min = knobs.shader.latency_max = 30;
  knobs.geom.gap_rate = 0;
  knobs.max_cycles = 400000;
  knobs.idle_limit = 40000;
  slow.instance = probe_case == kProbeSelfAbort ? 1 : probe_case == kProbeFourAbort ? 2 : -1;
  return insts;
}

template <class Top>
class StartProbe : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  StartProbe(Harness<Top> &harness, int probe_case, int at, bool same_tag, ProbeSlow &slow)
      : Steps(harness, "start_probe"), case_(probe_case), at_(at), same_tag_(same_tag), slow_(slow) {}

  // Outcomes against the specification are printed as they are found and
  // kept out of the harness errors, so that a known failure closes with
  // none of those
  bool run() {
    bool passed = Steps::run_watched(*this);
    if (findings_) std::printf("start_probe: %d outcomes differ from the specification\n", findings_);
    return passed && !findings_;
  }

 private:
  static constexpr uint32_t kOldTag      = 3;
  static constexpr uint32_t kNewTag      = 5;
  static constexpr uint32_t kLastTag     = 9;
  static constexpr uint32_t kOweTag      = 6;    // bit 1 set, so the tag mix reads 4
  static constexpr uint32_t kMixedTag    = 4;
  static constexpr uint64_t kBudget      = 1500000;
  static constexpr uint64_t kPollFrom    = 40;
  static constexpr uint64_t kRunAfter    = 100;
  static constexpr uint64_t kRefusedSpan = 2000;
  static constexpr uint64_t kAbortWait   = 20000;
  static constexpr uint64_t kHistory     = 400000;
  static constexpr int      kResetHold   = 4;
  static constexpr int      kShown       = 3;    // bundle cycles printed either side of F
  static constexpr uint32_t kCauses      = QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK |
                                           QM_ERR_REMOTE_MASK | QM_ERR_TAG_MASK;

  struct Bundle {
    uint8_t active = 0, abort = 0, owe = 0, tag = 0;
  };

  // One run of the first job from reset, cycles counted from the start
  // accesses
  struct Pass {
    uint64_t base = 0;
    uint64_t irq[kMaxInstances] = {};
    uint64_t last_busy[kMaxInstances] = {}, first_idle[kMaxInstances] = {};
    uint64_t abort_write = 0;
    std::vector<Bundle> history[kMaxInstances];
  };

  // Refused start under watch
  struct Refusal {
    int      instance = -1;
    uint64_t lo = 0, hi = 0;
    uint64_t changed = 0, valids = 0, beats = 0;
  };

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  bool body() {
    run_from_ = h_.cycle_;
    new_tag_ = same_tag_ ? kOldTag : kNewTag;
    std::printf("start_probe: case %s, start at F%+d, new job under tag %u after tag %u, %d instances\n",
                probe_case_name(case_), at_, case_ == kProbeResetStart ? kMixedTag : new_tag_,
                case_ == kProbeResetStart ? kOweTag : kOldTag, h_.active());
    if (case_ == kProbeResetStart) return reset_start();

    // Calibration pass, then the same job again with the timed start
    Pass first, second;
    if (!lead_in(first, 0) || !check_lead_in(first)) return h_.finish();
    const uint64_t f = first.irq[ref()] - 1;
    if (!lead_in(second, f + at_) || !compare(first, second, f)) return h_.finish();
    show_bundles(second, f);

    // Second job on instance 0 alone, its ERR and STATUS read before the
    // interrupt clear. ERR holds no cause from the first job.
    slow_.on = false;
    const unsigned fresh = case_ == kProbeDoneAbort || case_ == kProbeDoneLate ? ~0u : 1u;
    h_.prepare(false, fresh);
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    ApbTb<Top> &zero = *h_.apbs_[0];
    zero.results.clear();
    zero.read(QM_REG_ERR);
    zero.read(QM_REG_STATUS);
    zero.write(QM_REG_IRQ_CLEAR, kIrqAll);
    if (!step_to([&] { return zero.idle(); }, "the interrupt clear of instance 0", 100) || !settle(2))
      return h_.finish();
    uint32_t err = h_.register_value(0, 0), status = h_.register_value(0, 1);
    std::printf("start_probe: instance 0 after its DESC_LO: ERR 0x%x, STATUS 0x%x\n", err, status);
    if (err & (QM_ERR_TAG_MASK | QM_ERR_REFUSED_MASK))
      finding("start of instance 0 in F%+d refused, ERR 0x%x, STATUS 0x%x", at_, err, status);
    if (case_ == kProbeDoneLate) return done_late();
    if (case_ == kProbeSelfAbort) return self_abort();
    return owed_abort();
  }

  // done_abort, four_abort: the job runs until CTRL.ABORT and must leave the
  // owe bits of every other instance, so that each of their starts under its
  // tag is refused, and so is instance 0 again (section 9.5, cases 1 and 2)
  bool owed_abort() {
    const int n = h_.active();
    const unsigned others = ((1u << n) - 1) & ~1u;
    if (!running_zero()) return finish_last();
    if (!abort_zero(0)) return h_.finish();
    check_owe(0, others, new_tag_);
    for (int i = 1; i < n; i++) expect_refused(i);
    expect_refused(0);
    return finish_last();
  }

  // done_late: instance 1 is started 100 cycles after instance 0 shows
  // active, and the job must complete on both
  bool done_late() {
    if (!running_zero()) return finish_last();
    ApbTb<Top> &late = *h_.apbs_[1];
    late.results.clear();
    late.write(QM_REG_IRQ_CLEAR, kIrqAll);
    late.write(QM_REG_ERR, 0xffffffffu);
    late.write(QM_REG_DESC_LO, h_.desc_lo());
    late.read(QM_REG_ERR);
    if (!h_.wait(0)) return h_.finish();
    uint32_t err = h_.register_value(1, 3);
    if (err & (QM_ERR_TAG_MASK | QM_ERR_REFUSED_MASK)) finding("late start of instance 1 refused, ERR 0x%x", err);
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  // self_abort: instance 1 still shows the abort of the first job, so the
  // start of instance 0 is taken and then aborted by it with ERR.REMOTE,
  // and instance 1 counts as having taken part
  bool self_abort() {
    const Top &zero = *h_.tops_[0];
    uint64_t shown = 0;
    bool ended = step_to(
        [&] {
          if (wide_get(zero.sb_out, kSbActive, 1)) shown = h_.cycle_;
          return zero.irq && h_.apbs_[0]->idle();
        },
        "abort done of instance 0 in its new job", kAbortWait);
    if (!ended || shown) {
      finding("instance 0 %s its new job while instance 1 showed abort", shown ? "showed active in" : "did not end");
      if (!abort_zero(kCauses)) return h_.finish();
      return finish_last();
    }
    std::vector<uint32_t> r = read_regs(0, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    std::printf("start_probe: instance 0 after its new job: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x\n", r[0], r[1],
                r[2]);
    if ((r[0] & kIrqAll) != QM_IRQ_STATUS_ABORT_MASK || r[1] != QM_STATUS_ABORT_DONE_MASK ||
        (r[2] & kCauses) != QM_ERR_REMOTE_MASK)
      finding("instance 0 started while instance 1 showed abort: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, "
              "expected ABORT, ABORT_DONE and ERR.REMOTE alone",
              r[0], r[1], r[2]);
    check_owe(0, 0, new_tag_);
    return finish_last();
  }

  // reset_start: instance 1 aborts a job of its own under tag 6 and owes
  // instance 0. Instance 0 is started under tag 4, which the tag mix of
  // the reset edge F reads, in cycle F + at, and instance 1 from the first
  // cycle after its reset. The job must complete on both.
  bool reset_start() {
    const int lone = 1;
    h_.prepare(true);
    h_.tag_ = kOweTag;
    h_.start(true, 1u);
    if (!step_to([&] { return wide_get(h_.tops_[lone]->sb_out, kSbActive, 1) != 0; }, "instance 1 showing active",
                 kAbortWait))
      return h_.finish();
    if (!settle(200)) return h_.finish();
    h_.apbs_[lone]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!step_to([&] { return h_.tops_[lone]->irq && h_.apbs_[lone]->idle(); }, "abort done of instance 1",
                 kAbortWait) ||
        !settle(50))
      return h_.finish();
    Bundle owed = bundle_of(*h_.tops_[lone]);
    if (owed.owe != 1 || owed.tag != kOweTag) {
      finding("instance 1 shows owe 0x%x under tag %u after its abort, expected 0x1 under tag %u", owed.owe,
              owed.tag, kOweTag);
      return h_.finish();
    }

    // DESC_LO of instance 0 in cycle F + at, DESC_HI of instance 1 from R
    h_.prepare(false, 1u << lone);
    ApbTb<Top> &zero = *h_.apbs_[0], &one = *h_.apbs_[lone];
    zero.results.clear();
    zero.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    if (!step_to([&] { return zero.idle(); }, "the DESC_HI write of instance 0", 100)) return h_.finish();
    h_.tag_ = kMixedTag;
    const uint64_t mixed = h_.cycle_ + 4, queue_at = mixed + at_ - 1, captures = h_.mixed_captures_;
    uint64_t release = 0;
    while (h_.cycle_ <= mixed + kResetHold || !zero.idle() || !one.idle()) {
      if (h_.cycle_ == queue_at) {
        zero.write(QM_REG_DESC_LO, h_.desc_lo());
        zero.read(QM_REG_ERR);
      }
      if (h_.cycle_ == mixed) reset_alone(lone);
      if (h_.cycle_ == mixed + kResetHold) {
        h_.tops_[lone]->rst_n = 1;
        h_.knobs_.sb_mix = kMixNone;
        release = h_.cycle_;
        one.results.clear();
        one.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
        one.write(QM_REG_DESC_LO, h_.desc_lo());
        one.write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
        one.read(QM_REG_ERR);
      }
      if (!tick()) return h_.finish();
    }
    if (h_.mixed_captures_ != captures + 1)
      note("%llu mixed captures at the reset, expected 1", (unsigned long long)(h_.mixed_captures_ - captures));
    uint64_t written = access_cycle(0, QM_REG_DESC_LO), first = access_cycle(lone, QM_REG_DESC_HI);
    std::printf("start_probe: DESC_LO of instance 0 in F%+lld, rst_n of instance 1 low from F to R = F + %d, its "
                "DESC_HI done in R + %lld and DESC_LO in R + %lld\n",
                (long long)written - (long long)mixed, kResetHold, (long long)first - (long long)release,
                (long long)access_cycle(lone, QM_REG_DESC_LO) - (long long)release);
    if (written != mixed + at_)
      note("DESC_LO of instance 0 written in F%+lld, placed for F%+d", (long long)written - (long long)mixed, at_);
    if (first != release + 3)
      finding("first access of instance 1 done in R + %lld, expected R + 3", (long long)first - (long long)release);
    for (int i : {0, lone}) {
      uint32_t err = h_.apbs_[i]->results.empty() ? 0xdeadbeefu : h_.apbs_[i]->results.back().data;
      if (err & kCauses) finding("instance %d ERR 0x%x after its start, expected no abort cause", i, err);
    }
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    if (!h_.wait(0)) return h_.finish();
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  // ---------------------------------------------------------------------------
  // First job and the cycle F
  // ---------------------------------------------------------------------------
  // F is the first cycle in which STATUS.BUSY of the reference instance
  // reads low: instance 1 after job done, instance 0 after its own abort,
  // instance 2 after the last abort of four
  int ref() const {
    return case_ == kProbeSelfAbort ? 0 : case_ == kProbeFourAbort ? 2 : 1;
  }

  // The first job from reset to its end. The abort cases write CTRL.ABORT to
  // instance 0 20 cycles after the slow instance has issued a late write.
  // STATUS is polled every other cycle, on the second pass one cycle later,
  // and start (from the base) places the DESC_LO of instance 0.
  bool lead_in(Pass &pass, uint64_t start) {
    const int n = h_.active();
    const bool aborts = case_ == kProbeSelfAbort || case_ == kProbeFourAbort;
    h_.prepare(true);
    h_.tag_ = kOldTag;
    slow_.on = slow_.instance >= 0;
    h_.start(true);
    pass = Pass();
    pass.base = h_.cycle_;
    pass_ = &pass;
    slow_write_ = 0;
    const uint64_t start_at = pass.base + start, shift = start ? 1 : 0;
    uint64_t poll_at = aborts ? 0 : pass.base + kPollFrom + shift;
    bool polling[kMaxInstances] = {};
    size_t seen[kMaxInstances] = {};
    for (int i = 0; i < n; i++) polling[i] = true;
    for (;;) {
      // Polls start once CTRL.ABORT is done, so that they never delay it
      if (aborts && !pass.abort_write && slow_write_ && h_.cycle_ >= slow_write_ + 20) {
        h_.apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
        pass.abort_write = h_.cycle_ - pass.base;
      } else if (aborts && pass.abort_write && !poll_at && h_.apbs_[0]->idle()) {
        poll_at = h_.cycle_ + 1 + shift;
      }
      if (start && h_.cycle_ + 1 == start_at) {
        if (!h_.apbs_[0]->idle()) note("APB of instance 0 busy in the cycle before the timed DESC_LO");
        h_.tag_ = new_tag_;
        h_.apbs_[0]->write(QM_REG_DESC_LO, h_.desc_lo());
      }
      for (int i = 0; i < n; i++) {
        bool room = !start || i != 0 || h_.cycle_ + 4 < start_at;
        if (poll_at && h_.cycle_ >= poll_at && polling[i] && room && h_.apbs_[i]->idle())
          h_.apbs_[i]->read(QM_REG_STATUS);
      }
      if (!tick()) return false;

      // BUSY high in its last read and low in the first read after it
      bool polled = true;
      for (int i = 0; i < n; i++) {
        const std::deque<ApbResult> &results = h_.apbs_[i]->results;
        for (; seen[i] < results.size(); seen[i]++) {
          const ApbResult &r = results[seen[i]];
          if (r.write || r.addr != QM_REG_STATUS) continue;
          if (r.data & QM_STATUS_BUSY_MASK) pass.last_busy[i] = r.cycle - pass.base;
          else if (pass.last_busy[i] && !pass.first_idle[i]) pass.first_idle[i] = r.cycle - pass.base;
        }
        if (pass.first_idle[i]) polling[i] = false;
        polled &= !polling[i];
      }
      bool irqs = true;
      for (int i = 0; i < n; i++) irqs &= pass.irq[i] != 0;
      bool ended = start ? h_.cycle_ > start_at + kShown && pass.irq[ref()] && (!polling[ref()] || ref() == 0)
                         : polled && irqs && all_idle();
      if (ended) break;
      if (h_.cycle_ - pass.base > h_.knobs_.max_cycles) {
        note("first job not ended on every instance within %llu cycles", (unsigned long long)h_.knobs_.max_cycles);
        return false;
      }
    }
    pass_ = nullptr;
    return true;
  }

  // The first job ended as planned: job done with the model's images, or
  // abort done everywhere with the slow instance last
  bool check_lead_in(const Pass &pass) {
    const int n = h_.active();
    for (int i = 0; i < n; i++)
      std::printf("start_probe: first job, instance %d: STATUS.BUSY read high in %llu and low in %llu, irq from "
                  "%llu\n",
                  i, (unsigned long long)pass.last_busy[i], (unsigned long long)pass.first_idle[i],
                  (unsigned long long)pass.irq[i]);
    const uint64_t f = pass.irq[ref()] - 1;
    if (!pass.irq[ref()] || f <= pass.last_busy[ref()] || f > pass.first_idle[ref()]) {
      note("instance %d: irq from cycle %llu disagrees with STATUS.BUSY high in %llu and low in %llu", ref(),
           (unsigned long long)pass.irq[ref()], (unsigned long long)pass.last_busy[ref()],
           (unsigned long long)pass.first_idle[ref()]);
      return false;
    }
    if (case_ == kProbeDoneAbort || case_ == kProbeDoneLate) {
      if (pass.irq[0] != pass.irq[1]) finding("job done of instances 0 and 1 in different cycles");
      h_.collect_status();
      h_.check_results();
      return h_.errors.empty();
    }
    std::printf("start_probe: CTRL.ABORT to instance 0 queued in cycle %llu\n",
                (unsigned long long)pass.abort_write);
    if (!pass.abort_write) {
      note("no late write of instance %d, so the first job was not aborted", slow_.instance);
      return false;
    }
    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> r = read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
      uint32_t cause = i == 0 ? 0 : QM_ERR_REMOTE_MASK;
      if (!(r[0] & QM_IRQ_STATUS_ABORT_MASK) || r[1] != QM_STATUS_ABORT_DONE_MASK || (r[2] & kCauses) != cause)
        finding("instance %d after the first job: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, expected an abort done %s",
                i, r[0], r[1], r[2], i ? "with ERR.REMOTE" : "without a cause");
    }
    bool last = true;
    for (int i = 0; i < n; i++)
      if (i != slow_.instance) last &= pass.irq[slow_.instance] > pass.irq[i] + (uint64_t)std::max(at_, 0) + 8;
    if (!last) note("abort of instance %d did not end last, well after the others", slow_.instance);
    return h_.errors.empty();
  }

  // The second pass repeats the first to the cycle, and the two polls pin F
  bool compare(const Pass &first, const Pass &second, uint64_t f) {
    const int r = ref();
    if (second.irq[r] != first.irq[r] || second.abort_write != first.abort_write) {
      note("second pass differs: irq of instance %d from %llu, CTRL.ABORT in %llu, first pass %llu and %llu", r,
           (unsigned long long)second.irq[r], (unsigned long long)second.abort_write,
           (unsigned long long)first.irq[r], (unsigned long long)first.abort_write);
      return false;
    }
    uint64_t busy = std::max(first.last_busy[r], second.last_busy[r]);
    uint64_t idle = second.first_idle[r] ? std::min(first.first_idle[r], second.first_idle[r]) : first.first_idle[r];
    if (f <= busy || f > idle) {
      note("instance %d: STATUS.BUSY read high in %llu and low in %llu over both passes, F planned at %llu", r,
           (unsigned long long)busy, (unsigned long long)idle, (unsigned long long)f);
      return false;
    }
    uint64_t written = access_cycle(0, QM_REG_DESC_LO);
    std::printf("start_probe: F = %llu (STATUS.BUSY of instance %d high in %llu, low in %llu), DESC_LO of "
                "instance 0 in %llu\n",
                (unsigned long long)f, r, (unsigned long long)busy, (unsigned long long)idle,
                (unsigned long long)(written - second.base));
    if (written != second.base + f + at_) {
      note("DESC_LO of instance 0 in cycle %llu, placed for F%+d = %llu", (unsigned long long)(written - second.base),
           at_, (unsigned long long)(f + at_));
      return false;
    }
    return true;
  }

  void show_bundles(const Pass &pass, uint64_t f) const {
    for (int i = 0; i < h_.active(); i++) {
      std::printf("start_probe: bundle of instance %d from F-%d (active abort owe tag):", i, kShown);
      for (uint64_t c = f - kShown; c <= f + kShown; c++) {
        if (c >= pass.history[i].size()) break;
        const Bundle &b = pass.history[i][c];
        std::printf(" %u%u/%x/%u", b.active, b.abort, b.owe, b.tag);
      }
      std::printf("\n");
    }
  }

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  // Instance 0 fetches and shows active, then runs with no abort cause
  bool running_zero() {
    const Top &zero = *h_.tops_[0];
    if (!step_to([&] { return wide_get(zero.sb_out, kSbActive, 1) || zero.irq; }, "instance 0 showing active",
                 kAbortWait) ||
        !settle(kRunAfter))
      return false;
    std::vector<uint32_t> r = read_regs(0, {QM_REG_STATUS, QM_REG_ERR});
    std::printf("start_probe: instance 0 in its new job: STATUS 0x%x, ERR 0x%x\n", r[0], r[1]);
    if (!(r[0] & QM_STATUS_BUSY_MASK) || (r[0] & QM_STATUS_ABORT_DONE_MASK) || (r[1] & kCauses)) {
      finding("instance 0 started in F%+d: STATUS 0x%x, ERR 0x%x, expected BUSY with no abort and no refusal",
              at_, r[0], r[1]);
      return false;
    }
    return true;
  }

  // CTRL.ABORT to instance 0 and its abort done with no cause beyond allowed
  bool abort_zero(uint32_t allowed) {
    h_.apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!step_to([&] { return h_.tops_[0]->irq && h_.apbs_[0]->idle(); }, "abort done of instance 0", kAbortWait) ||
        !settle(20))
      return false;
    std::vector<uint32_t> r = read_regs(0, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    if ((r[0] & kIrqAll) != QM_IRQ_STATUS_ABORT_MASK || r[1] != QM_STATUS_ABORT_DONE_MASK ||
        (r[2] & ~allowed & kCauses))
      finding("instance 0 after CTRL.ABORT: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, expected ABORT alone, "
              "ABORT_DONE and no abort cause in ERR",
              r[0], r[1], r[2]);
    return true;
  }

  void check_owe(int i, unsigned expected, uint32_t tag) {
    Bundle b = bundle_of(*h_.tops_[i]);
    std::printf("start_probe: instance %d shows owe 0x%x under tag %u\n", i, b.owe, b.tag);
    if (b.owe != expected || b.tag != tag)
      finding("instance %d shows owe 0x%x under tag %u, expected 0x%x under tag %u", i, b.owe, b.tag, expected, tag);
  }

  // A start under the tag of the aborted job: ERR.TAG and IRQ_STATUS.ERROR
  // alone, STATUS and the bundle unchanged, no AXI valid and no triangle
  // beat. One that is taken instead is aborted, so that the last job runs.
  void expect_refused(int i) {
    ApbTb<Top> &apb = *h_.apbs_[i];
    apb.write(QM_REG_IRQ_CLEAR, kIrqAll);
    apb.write(QM_REG_ERR, 0xffffffffu);
    uint32_t before = read_regs(i, {QM_REG_STATUS})[0];
    const Top &top = *h_.tops_[i];
    refusal_ = Refusal();
    refusal_.lo = wide_get(top.sb_out, 0, 64);
    refusal_.hi = wide_get(top.sb_out, 64, kSbWidth - 64);
    refusal_.instance = i;
    if (h_.geoms_[i]->ended()) h_.geoms_[i]->reset();
    h_.tag_ = new_tag_;
    apb.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    apb.write(QM_REG_DESC_LO, h_.desc_lo());
    settle(kRefusedSpan);
    std::vector<uint32_t> r = read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    const Refusal seen = refusal_;
    refusal_.instance = -1;
    std::printf("start_probe: instance %d started under tag %u: IRQ_STATUS 0x%x, STATUS 0x%x (0x%x before), ERR "
                "0x%x; bundle changed in %llu cycles, AXI valid in %llu, triangle beats %llu\n",
                i, new_tag_, r[0], r[1], before, r[2], (unsigned long long)seen.changed,
                (unsigned long long)seen.valids, (unsigned long long)seen.beats);
    if ((r[2] & kCauses) != QM_ERR_TAG_MASK || (r[0] & kIrqAll) != QM_IRQ_STATUS_ERROR_MASK || r[1] != before ||
        seen.changed || seen.valids || seen.beats)
      finding("start of instance %d under tag %u not refused as section 9.5 requires: IRQ_STATUS 0x%x, STATUS "
              "0x%x (0x%x before), ERR 0x%x, bundle changed in %llu cycles, AXI valid in %llu",
              i, new_tag_, r[0], r[1], before, r[2], (unsigned long long)seen.changed,
              (unsigned long long)seen.valids);
    if (!(r[1] & QM_STATUS_BUSY_MASK)) return;
    apb.write(QM_REG_IRQ_CLEAR, kIrqAll);
    apb.write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    step_to([&] { return top.irq && apb.idle(); }, "abort done of a start taken", kAbortWait);
  }

  // Every instance idle, then the job under a third tag on all of them,
  // which must complete and match the model
  bool finish_last() {
    const int n = h_.active();
    bool idle = false;
    for (uint64_t polls = 0; polls < kAbortWait / 100 && !idle; polls++) {
      if (!settle(100)) return h_.finish();
      idle = true;
      for (int i = 0; i < n; i++) idle &= !(read_regs(i, {QM_REG_STATUS})[0] & QM_STATUS_BUSY_MASK);
    }
    if (!idle) {
      note("an instance still busy %llu cycles before the last job", (unsigned long long)kAbortWait);
      return h_.finish();
    }
    h_.prepare(false, 0);
    for (int i = 0; i < n; i++) {
      if (!h_.geoms_[i]->accepted) continue;
      if (!h_.geoms_[i]->ended()) note("instance %d input not drained to TLAST before the last job", i);
      h_.geoms_[i]->reset();
    }
    h_.tag_ = kLastTag;
    for (int i = n - 1; i >= 0; i--) {
      ApbTb<Top> &apb = *h_.apbs_[i];
      apb.results.clear();
      apb.write(QM_REG_IRQ_CLEAR, kIrqAll);
      apb.write(QM_REG_ERR, 0xffffffffu);
      apb.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
      apb.write(QM_REG_DESC_LO, h_.desc_lo());
      apb.read(QM_REG_ERR);
    }
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    if (!h_.wait(0)) return h_.finish();
    for (int i = 0; i < n; i++) {
      uint32_t err = h_.register_value(i, 4);
      if (err & kCauses) finding("instance %d: start of the last job under tag %u, ERR 0x%x", i, kLastTag, err);
    }
    h_.collect_status();
    h_.check_results();
    std::printf("start_probe: last job under tag %u done on every instance\n", kLastTag);
    return h_.finish();
  }

  // rst_n of one instance low with its models reset, so the next edge
  // captures its bundle with the tag mix
  void reset_alone(int i) {
    h_.knobs_.sb_mix = kMixTag;
    h_.tops_[i]->rst_n = 0;
    h_.quiet_cycles_[i] = (uint64_t)kResetHold + 3;
    std::fill(h_.reads_out_[i], h_.reads_out_[i] + 8, 0u);
    std::fill(h_.writes_out_[i], h_.writes_out_[i] + 8, 0u);
    h_.ports_[i]->reset();
    h_.shaders_[i]->reset();
    h_.geoms_[i]->reset();
    h_.apbs_[i]->reset();
  }

  // ---------------------------------------------------------------------------
  // Clock, watch and helpers
  // ---------------------------------------------------------------------------
  template <class... Args>
  void finding(const char *format, Args... args) {
    char text[400];
    std::snprintf(text, sizeof text, format, args...);
    std::printf("ERROR: start_probe: %s\n", text);
    findings_++;
  }

  bool tick() {
    h_.clock();
    if (h_.cycle_ - run_from_ <= kBudget) return true;
    if (!over_) note("run longer than %llu cycles", (unsigned long long)kBudget);
    over_ = true;
    return false;
  }

  bool settle(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; k++)
      if (!tick()) return false;
    return true;
  }

  template <class Done>
  bool step_to(Done done, const char *what, uint64_t limit) {
    for (uint64_t k = 0; k < limit; k++) {
      if (done()) return true;
      if (!tick()) return false;
    }
    note("%s not reached within %llu cycles", what, (unsigned long long)limit);
    return false;
  }

  void watch(const Top &top, int i, uint64_t cycle) {
    if (i == slow_.instance && pass_ && !slow_write_ && top.m_axi_awvalid && top.m_axi_awready &&
        slow_.covers(top.m_axi_awaddr))
      slow_write_ = cycle;
    if (pass_ && cycle >= pass_->base && cycle - pass_->base < kHistory) {
      std::vector<Bundle> &history = pass_->history[i];
      history.resize(cycle - pass_->base + 1);
      history.back() = bundle_of(top);
      if (top.irq && !pass_->irq[i]) pass_->irq[i] = cycle - pass_->base;
    }
    if (i != refusal_.instance) return;
    bool changed = wide_get(top.sb_out, 0, 64) != refusal_.lo || wide_get(top.sb_out, 64, kSbWidth - 64) != refusal_.hi;
    refusal_.changed += changed;
    refusal_.valids += top.m_axi_arvalid || top.m_axi_awvalid || top.m_axi_wvalid;
    refusal_.beats += top.s_tri_tvalid && top.s_tri_tready;
  }

  static Bundle bundle_of(const Top &top) {
    Bundle b;
    b.active = (uint8_t)wide_get(top.sb_out, kSbActive, 1);
    b.abort = (uint8_t)wide_get(top.sb_out, kSbAbort, 1);
    b.owe = (uint8_t)wide_get(top.sb_out, kSbOwe, 4);
    b.tag = (uint8_t)wide_get(top.sb_out, kSbTag, 4);
    return b;
  }

  uint64_t access_cycle(int i, uint16_t addr) const {
    uint64_t cycle = 0;
    for (const ApbResult &r : h_.apbs_[i]->results)
      if (r.write && r.addr == addr) cycle = r.cycle;
    return cycle;
  }

  int case_;
  int at_;
  bool same_tag_;
  ProbeSlow &slow_;
  uint32_t new_tag_ = kNewTag;
  uint64_t run_from_ = 0;
  bool over_ = false;
  Pass *pass_ = nullptr;
  uint64_t slow_write_ = 0;
  Refusal refusal_;
  int findings_ = 0;
};

}  // namespace qm
