// =============================================================================
// qm_reset_mix.h : one instance reset under a mixed sideband capture
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"
#include "qm_scene_gen.h"

#ifndef QM_TB_MOCK
#include "verilated.h"
#endif

namespace qm {

// Where instance 0 is when instance 1 is reset
enum MixAt { kMixAtRender, kMixAtBin, kMixAtCut, kMixAtAfterCut, kMixAtCount };

inline const char *mix_at_name(int at) {
  static const char *const names[kMixAtCount] = {"render", "bin", "cut", "after_cut"};
  return at >= 0 && at < kMixAtCount ? names[at] : "none";
}

// Two instances on 64x64. Instance 0 takes 40 of the first 80 triangles
// and ends, instance 1 the other 40 and 100 more. Seven triangles in eight
// fill half of a tile owned by instance 1, so instance 1 renders longer in
// every epoch. No state culls or scissors.
inline Job reset_mix_scene(uint64_t seed, uint8_t format) {
  constexpr int kTriangles = 180, kShared = 80, kTilesX = 2, kTilesY = 2;
  constexpr int32_t kTile = 32 * 256, kInset = 128;
  Job job = random_scene(seed, 2, 0, 32 * kTilesX, 32 * kTilesY, format);
  for (StateEntry &st : job.states) {
    st.cull = 0;
    st.scissor_en = false;
  }
  for (int i = 0; i < 2; i++) job.stream[i].clear();

  std::mt19937_64 rng(seed ^ 0x3e5e7ull);
  uint32_t seq = 1;
  for (int n = 0; n < kTriangles; n++) {
    seq += 2;
    InputBeat t;
    t.seq = seq;
    t.state = (uint8_t)(rng() % job.states.size());
    bool heavy = rng() % 8 != 0;
    int tx = 0, ty = 0;
    do {
      tx = (int)(rng() % kTilesX);
      ty = (int)(rng() % kTilesY);
    } while (((tx + ty) % 2 == 1) != heavy);
    int32_t x0 = kTile * tx + kInset, y0 = kTile * ty + kInset, x1 = x0 + kTile - 2 * kInset,
            y1 = y0 + kTile - 2 * kInset;
    const int32_t corner[4][2] = {{x0, y0}, {x1, y0}, {x1, y1}, {x0, y1}};
    int left_out = (int)(rng() % 4);
    for (int k = 0, c = 0; c < 4; c++)
      if (c != left_out) {
        t.v[k] = gen_vertex(rng, corner[c][0], corner[c][1]);
        k++;
      }
    job.stream[n < kShared ? n % 2 : 1].push_back(t);
  }

  // Sequence numbers of triangles are odd, so the end markers take even ones
  for (int i = 0; i < 2; i++) {
    std::vector<InputBeat> &stream = job.stream[i];
    InputBeat end;
    end.marker = true;
    end.last = true;
    end.seq = stream.back().seq + 1;
    stream.push_back(end);
  }
  return job;
}

template <class Top>
class ResetMix : private DirectedSteps<Top> {
  using Steps = DirectedSteps<Top>;
  using Steps::clock_to;
  using Steps::h_;
  using Steps::kIrqAll;
  using Steps::note;
  using Steps::read_regs;

 public:
  ResetMix(Harness<Top> &harness, int at) : Steps(harness, "reset_mix"), at_(at) {
    static const int kDefault[kMixAtCount] = {kMixPhase, kMixPhase, kMixCutp, kMixCutp};
    mix_ = harness.knobs_.sb_mix != kMixNone ? harness.knobs_.sb_mix : kDefault[at];
    harness.knobs_.sb_mix = kMixNone;
    delay_ = 4 + h_.knobs_.seed % 29;
    hold_ = 2 + (int)(h_.knobs_.seed % 15);
  }

  bool run() {
#ifndef QM_TB_MOCK
    Verilated::addExitCb(&ResetMix::stopped, this);
#endif
    bool passed = Steps::watched([this](const Top &top, int instance, uint64_t cycle) { watch(top, instance, cycle); },
                                 [this] { return body(); });
#ifndef QM_TB_MOCK
    Verilated::removeExitCb(&ResetMix::stopped, this);
    if (Verilated::threadContextp()->errorCount()) {
      std::printf("ERROR: reset_mix: %llu bound checker failures\n",
                  (unsigned long long)Verilated::threadContextp()->errorCount());
      passed = false;
    }
#endif
    return passed;
  }

 private:
  static constexpr int      kWaiter = 0;       // waits at its barrier
  static constexpr int      kReset  = 1;       // reset alone
  static constexpr uint64_t kWatch  = 4000;    // cycles after the release before CTRL.ABORT

  // Instance 0 from the mixed edge to the CTRL.ABORT write
  struct After {
    uint64_t phase_changes = 0, phase_steps = 0, active_changes = 0;
    uint64_t beats = 0, cutp_changes = 0, stores = 0, bitmaps = 0, writes = 0, render_reads = 0;
    uint64_t irq_from = 0;
  };

  bool body() {
    h_.prepare(true);
    h_.start(true);
    if (!reach_point()) {
      print_figures();
      return h_.finish();
    }

    // Reset of instance 1 alone, mixed in its first edge
    const Top &waiter = *h_.tops_[kWaiter];
    phase_at_ = (uint32_t)wide_get(waiter.sb_out, kSbPhase, 2);
    active_at_ = wide_get(waiter.sb_out, kSbActive, 1) != 0;
    other_phase_ = (uint32_t)wide_get(h_.tops_[kReset]->sb_out, kSbPhase, 2);
    phase_seen_ = phase_at_;
    cutp_at_ = cutp_seen_ = (uint32_t)wide_get(waiter.sb_out, kSbCutp, 32);
    reset_at_ = h_.cycle_ - h_.job_start_;
    captures_ = h_.mixed_captures_;
    h_.knobs_.sb_mix = mix_;
    h_.tops_[kReset]->rst_n = 0;
    h_.quiet_cycles_[kReset] = (uint64_t)hold_ + 3;
    std::fill(h_.reads_out_[kReset], h_.reads_out_[kReset] + 8, 0u);
    std::fill(h_.writes_out_[kReset], h_.writes_out_[kReset] + 8, 0u);
    h_.ports_[kReset]->reset();
    h_.shaders_[kReset]->reset();
    h_.geoms_[kReset]->reset();
    h_.apbs_[kReset]->reset();
    h_.abort_seen_ = true;
    watching_ = true;
    for (int k = 0; k < hold_; k++) h_.clock();
    captures_ = h_.mixed_captures_ - captures_;
    if (captures_ != 1) note("%llu mixed captures at the reset, expected 1", (unsigned long long)captures_);

    // First access of the reset instance in cycle R
    h_.tops_[kReset]->rst_n = 1;
    release_ = h_.cycle_;
    ApbTb<Top> &apb = *h_.apbs_[kReset];
    apb.results.clear();
    apb.read(QM_REG_INFO);
    apb.read(0x0fc);
    apb.write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
    for (uint64_t k = 0; k < kWatch; k++) h_.clock();
    watching_ = false;
    check_after();

    // CTRL.ABORT to instance 0 and its abort done
    uint64_t abort_write = h_.cycle_;
    h_.apbs_[kWaiter]->results.clear();
    h_.apbs_[kWaiter]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!clock_to([&] { return h_.tops_[kWaiter]->irq && h_.apbs_[kWaiter]->idle(); }, "abort done of instance 0")) {
      print_figures();
      return h_.finish();
    }
    abort_done_ = h_.cycle_ - abort_write;
    std::vector<uint32_t> v = read_regs(kWaiter, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    uint32_t bad = QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK | QM_ERR_REMOTE_MASK | QM_ERR_TAG_MASK;
    if ((v[0] & kIrqAll) != QM_IRQ_STATUS_ABORT_MASK || v[1] != QM_STATUS_ABORT_DONE_MASK || (v[2] & bad))
      note("instance 0 after CTRL.ABORT: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, expected ABORT alone, ABORT_DONE "
           "and no abort cause in ERR",
           v[0], v[1], v[2]);

    // Next job on both, the reset instance last, against the model
    if (!restart()) {
      print_figures();
      return h_.finish();
    }
    bool ended = h_.wait(0);
    if (ended) {
      next_cycles_ = h_.measured.cycles;
      h_.check_start(kReset);
      h_.collect_status();
      h_.check_results();
      next_partials_ = h_.cuts_.size();
    }
    print_figures();
    return h_.finish();
  }

  // Fresh memory, then the job on instance 0 and, once its DESC_LO write is
  // done, on the reset instance
  bool restart() {
    if (!h_.geoms_[kWaiter]->ended()) note("instance 0 input not drained to TLAST at abort done");
    if (h_.shaders_[kWaiter]->in_flight()) note("instance 0 quads still at the shader at abort done");
    if (h_.ports_[kWaiter]->writes_pending()) note("instance 0 writes pending at abort done");
    h_.geoms_[kWaiter]->reset();
    h_.dram_.clear();
    h_.place_memory();
    h_.clear_tracking();
    ApbTb<Top> &zero = *h_.apbs_[kWaiter], &one = *h_.apbs_[kReset];
    zero.results.clear();
    zero.write(QM_REG_IRQ_CLEAR, kIrqAll);
    zero.write(QM_REG_ERR, 0xffffffffu);
    zero.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    zero.write(QM_REG_DESC_LO, h_.desc_lo());
    if (!clock_to([&] { return zero.idle() && one.idle(); }, "the start of instance 0")) return false;
    one.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    one.write(QM_REG_DESC_LO, h_.desc_lo());
    for (int i = 0; i < h_.active(); i++)
      for (const ApbResult &r : h_.apbs_[i]->results)
        if (r.slverr && !(i == kReset && r.addr == 0x0fc)) note("instance %d start refused", i);
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    h_.abort_seen_ = false;
    return true;
  }

  // ---------------------------------------------------------------------------
  // Point of the reset
  // ---------------------------------------------------------------------------
  // render: instance 0 has waited delay_ cycles at its end-of-render barrier
  // of the second partial render (phase 0), instance 1 still renders (phase
  // 3). bin: instance 0 has waited delay_ cycles at an end-of-binning
  // barrier, instance 1 still bins. cut: the coming edge takes a cut with
  // both instances binning.
  bool reach_point() {
    uint64_t waited = 0;
    for (uint64_t k = 0; k < h_.knobs_.max_cycles; k++) {
      const Top &a = *h_.tops_[kWaiter], &b = *h_.tops_[kReset];
      uint32_t pa = (uint32_t)wide_get(a.sb_out, kSbPhase, 2), pb = (uint32_t)wide_get(b.sb_out, kSbPhase, 2);
      bool both = wide_get(a.sb_out, kSbActive, 1) && wide_get(b.sb_out, kSbActive, 1);
      bool waiting = false;
      if (at_ == kMixAtRender) {
        if (h_.barriers_ > 3 || (h_.barriers_ == 3 && h_.cuts_.size() < 2)) {
          note("instance 0 never waited at the end-of-render barrier of the second partial render while instance 1 "
               "rendered (%d barriers passed, %zu cuts)",
               h_.barriers_, h_.cuts_.size());
          return false;
        }
        waiting = both && h_.barriers_ == 3 && pa == 0 && pb == 3;
      } else if (at_ == kMixAtBin) {
        waiting = both && (pa & 1) && pb == ((pa + 3) & 3);
      }
      waited = waiting ? waited + 1 : 0;
      if (waiting && waited >= delay_) {
        waited_ = waited;
        return true;
      }
      size_t cuts = h_.cuts_.size();
      bool all_ended = true;
      for (int i = 0; i < h_.active(); i++) all_ended &= h_.tops_[i]->irq && h_.apbs_[i]->idle();
      if (all_ended && h_.cycle_ > h_.job_start_ + 16) break;
      h_.clock();
      bool cut = at_ == kMixAtCut || at_ == kMixAtAfterCut;
      if (cut && h_.cuts_.size() > cuts && h_.barriers_ % 2 == 0) {
        uint32_t qa = (uint32_t)wide_get(a.sb_out, kSbPhase, 2), qb = (uint32_t)wide_get(b.sb_out, kSbPhase, 2);
        if (qa != qb) continue;
        cut_value_ = h_.cuts_.back();
        if (at_ == kMixAtAfterCut) h_.clock();
        return true;
      }
    }
    note("reset point %s not reached before the job ended", mix_at_name(at_));
    return false;
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    if (i == kReset && release_ && cycle >= release_ && top.psel && !first_psel_) first_psel_ = cycle;
    if (i == kReset && release_ && !first_done_ && !h_.apbs_[kReset]->results.empty())
      first_done_ = h_.apbs_[kReset]->results.front().cycle;
    if (i != kWaiter || !watching_) return;
    After &a = after_;
    const JobDesc &d = h_.job_.desc;
    uint32_t phase = (uint32_t)wide_get(top.sb_out, kSbPhase, 2);
    if (phase != phase_at_) a.phase_changes++;
    if (phase != phase_seen_) a.phase_steps++;
    phase_seen_ = phase;
    if ((wide_get(top.sb_out, kSbActive, 1) != 0) != active_at_) a.active_changes++;
    cutp_seen_ = (uint32_t)wide_get(top.sb_out, kSbCutp, 32);
    if (cutp_seen_ != cutp_at_) a.cutp_changes++;
    if (top.s_tri_tvalid && top.s_tri_tready) a.beats++;
    if (top.m_axi_awvalid && top.m_axi_awready) {
      a.writes++;
      if ((top.m_axi_awid & 7) == 5) a.stores++;
      uint64_t bmp = d.inst[kWaiter].bmp_base;
      if (top.m_axi_awaddr >= bmp && top.m_axi_awaddr < bmp + 8192) a.bitmaps++;
    }
    if (top.m_axi_arvalid && top.m_axi_arready && ((top.m_axi_arid & 7) == 1 || (top.m_axi_arid & 7) == 2))
      a.render_reads++;
    if (top.irq && !a.irq_from) a.irq_from = cycle;
  }

  // Interface Specification, section 11.2: the others wait at their next
  // barrier, so instance 0 neither passes its barrier nor takes the cut,
  // and its cutp stays. Taking a beat into the two-beat input buffer is not
  // accepting it (section 2.3). One cycle after the first frozen cycle the
  // cut may already rest on the bundles before the reset, so instance 0 may
  // then bin exactly its triangles below that cut and wait at its
  // end-of-binning barrier.
  void check_after() {
    const After &a = after_;
    if (a.active_changes) note("instance 0 changed active after instance 1 was reset");
    if (at_ == kMixAtAfterCut) {
      uint32_t expected = 0;
      for (const InputBeat &beat : h_.job_.stream[kWaiter])
        if (!beat.marker && beat.seq < cut_value_) expected = std::max(expected, beat.seq + 1);
      took_cut_ = a.phase_steps == 1 && phase_seen_ == ((phase_at_ + 1) & 3);
      if (a.phase_steps > 1 || (a.phase_steps == 1 && !took_cut_))
        note("instance 0 went from phase %u through %llu phase changes to %u after instance 1 was reset", phase_at_,
             (unsigned long long)a.phase_steps, phase_seen_);
      if (took_cut_ && cutp_seen_ != expected)
        note("instance 0 reached its end-of-binning barrier with cutp %u, one above its last triangle below the cut "
             "%u of the bundles before the reset is %u",
             cutp_seen_, cut_value_, expected);
      if (!took_cut_ && (a.cutp_changes || a.bitmaps))
        note("instance 0 moved cutp from %u to %u and wrote %llu bitmap bursts without reaching its barrier", cutp_at_,
             cutp_seen_, (unsigned long long)a.bitmaps);
      if (a.bitmaps > 64) note("instance 0 wrote %llu touched-bitmap bursts, more than one bitmap", (unsigned long long)a.bitmaps);
      check_quiet(a);
      return;
    }
    if (a.phase_changes)
      note("instance 0 left phase %u after instance 1 was reset, in %llu cycles", phase_at_,
           (unsigned long long)a.phase_changes);
    if (a.cutp_changes)
      note("instance 0 moved cutp from %u to %u after instance 1 was reset", cutp_at_, cutp_seen_);
    if (a.beats > 2)
      note("instance 0 took %llu beats at its port after instance 1 was reset, more than its input buffer holds",
           (unsigned long long)a.beats);
    if (a.bitmaps)
      note("instance 0 wrote %llu touched-bitmap bursts after instance 1 was reset", (unsigned long long)a.bitmaps);
    if (at_ != kMixAtCut && a.writes)
      note("instance 0 issued %llu write bursts while it waited at its barrier", (unsigned long long)a.writes);
    check_quiet(a);
  }

  // No render, no interrupt, and the first access of instance 1 in cycle R
  void check_quiet(const After &a) {
    if (a.stores) note("instance 0 issued %llu tile-store bursts after instance 1 was reset", (unsigned long long)a.stores);
    if (a.render_reads)
      note("instance 0 issued %llu render-fetch or tile-load reads after instance 1 was reset",
           (unsigned long long)a.render_reads);
    if (a.irq_from)
      note("instance 0 raised irq in cycle %llu, before CTRL.ABORT", (unsigned long long)a.irq_from);
    if (first_psel_ != release_)
      note("first APB access of instance 1 not started in cycle R (%llu), but in %llu", (unsigned long long)release_,
           (unsigned long long)first_psel_);
  }

  void print_figures() const {
    const After &a = after_;
    std::printf("reset_mix figures: at %s, mix %s, instance 1 reset in cycle %llu of the job for %d cycles with "
                "instance 0 at phase %u for %llu cycles and instance 1 at phase %u, %llu mixed captures; instance 0 "
                "after it: %llu cycles off its phase, %llu off active, cutp %u to %u, %llu beats taken, %llu tile stores, %llu bitmap "
                "writes, %llu write bursts, %llu render reads, irq from %llu; first access of instance 1 started in "
                "R + %lld and done in R + %lld; cut %u before the reset, instance 0 at phase %u at CTRL.ABORT; abort done %llu cycles after CTRL.ABORT; next job %llu "
                "cycles with %zu partial renders\n",
                mix_at_name(at_), sb_mix_name(mix_), (unsigned long long)reset_at_, hold_, phase_at_,
                (unsigned long long)waited_, other_phase_, (unsigned long long)captures_,
                (unsigned long long)a.phase_changes, (unsigned long long)a.active_changes, cutp_at_, cutp_seen_,
                (unsigned long long)a.beats, (unsigned long long)a.stores, (unsigned long long)a.bitmaps,
                (unsigned long long)a.writes, (unsigned long long)a.render_reads, (unsigned long long)a.irq_from,
                (long long)(first_psel_ - release_), (long long)(first_done_ - release_), cut_value_,
                phase_seen_, (unsigned long long)abort_done_, (unsigned long long)next_cycles_, next_partials_);
  }

  static void stopped(void *self) {
    const ResetMix &test = *static_cast<const ResetMix *>(self);
    std::printf("ERROR: reset_mix: a bound checker failed in cycle %llu of the job\n",
                (unsigned long long)(test.h_.cycle_ - test.h_.job_start_));
    test.print_figures();
  }

  int at_;
  int mix_ = kMixPhase;
  uint64_t delay_ = 0;
  int hold_ = 0;
  bool watching_ = false;
  After after_;
  uint32_t phase_at_ = 0, other_phase_ = 0, phase_seen_ = 0, cut_value_ = 0, cutp_at_ = 0, cutp_seen_ = 0;
  bool took_cut_ = false;
  bool active_at_ = false;
  uint64_t reset_at_ = 0, waited_ = 0, captures_ = 0;
  uint64_t release_ = 0, first_psel_ = 0, first_done_ = 0;
  uint64_t abort_done_ = 0, next_cycles_ = 0;
  size_t next_partials_ = 0;
};

}  // namespace qm
