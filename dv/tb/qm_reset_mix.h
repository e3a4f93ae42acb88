// =============================================================================
// qm_reset_mix.h : one instance reset under a mixed sideband capture
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <initializer_list>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"
#include "qm_scene_gen.h"

#ifndef QM_TB_MOCK
#include "verilated.h"
#endif

namespace qm {

// Where instance 0 is when instance 1 is reset
enum MixAt {
  kMixAtRender,
  kMixAtBin,
  kMixAtCut,
  kMixAtAfterCut,
  kMixAtLimit,
  kMixAtStart,
  kMixAtLater,
  kMixAtCount
};

inline const char *mix_at_name(int at) {
  static const char *const names[kMixAtCount] = {"render", "bin", "cut", "after_cut", "limit", "start", "later"};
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

// Two instances on 64x64 with a window of 6. Instance 0 takes the sequence
// numbers 4k + 1 and instance 1 those of 4k + 2, so each keeps running into
// the limit that the other sets. A cutp of instance 1 has bits 1:0 set, so
// the limit mix lowers it by three and still leaves it above the cutp before.
inline Job window_mix_scene(uint64_t seed, uint8_t format) {
  constexpr int kPerInstance = 160, kSide = 64 * 256, kSpan = 6 * 256;
  Job job = random_scene(seed, 2, 0, 64, 64, format);
  job.desc.window = 6;
  for (StateEntry &st : job.states) {
    st.cull = 0;
    st.scissor_en = false;
  }

  std::mt19937_64 rng(seed ^ 0x71d0ull);
  for (int i = 0; i < 2; i++) {
    std::vector<InputBeat> &stream = job.stream[i];
    stream.clear();
    for (int n = 0; n < kPerInstance; n++) {
      InputBeat t;
      t.seq = 4 * (uint32_t)n + 1 + (uint32_t)i;
      t.state = (uint8_t)(rng() % job.states.size());
      int32_t x = (int32_t)(rng() % (kSide - kSpan)), y = (int32_t)(rng() % (kSide - kSpan));
      t.v[0] = gen_vertex(rng, x, y);
      t.v[1] = gen_vertex(rng, x + kSpan, y + (int32_t)(rng() % 256));
      t.v[2] = gen_vertex(rng, x + (int32_t)(rng() % 256), y + kSpan);
      stream.push_back(t);
    }
    InputBeat end;
    end.marker = true;
    end.last = true;
    end.seq = 4 * kPerInstance + 1 + (uint32_t)i;
    stream.push_back(end);
  }
  return job;
}

// Scene, knobs and instance count of one reset point
inline int reset_mix_setup(int at, uint64_t seed, uint8_t format, Job &job, HarnessKnobs &knobs) {
  knobs.shader.latency_max = 200;
  // Instance 1 holds its 31st and 61st triangles to cycles 3,000 and 5,000,
  // so instance 0 waits at the limit until winp of instance 1 rises
  if (at == kMixAtLimit) {
    job = window_mix_scene(seed, format);
    knobs.geom.stall_instance = 1;
    knobs.geom.stall_beat = 30;
    knobs.geom.stall_until = 3000;
    knobs.geom.late_beat = 60;
    knobs.geom.late_until = 5000;
    return 2;
  }
  if (at == kMixAtStart || at == kMixAtLater) {
    job = random_scene(seed, 4, 120, 64, 64, format);
    return 4;
  }
  job = reset_mix_scene(seed, format);
  knobs.layout.prim_blocks = 256;
  knobs.layout.prim_wm = 248;
  return 2;
}

template <class Top>
class ResetMix : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  ResetMix(Harness<Top> &harness, int at) : Steps(harness, "reset_mix"), at_(at) {
    static const int kDefault[kMixAtCount] = {kMixPhase, kMixPhase, kMixCutp, kMixCutp, kMixLimit, kMixTag, kMixTag};
    mix_ = harness.knobs_.sb_mix != kMixNone ? harness.knobs_.sb_mix : kDefault[at];
    harness.knobs_.sb_mix = kMixNone;
    delay_ = 4 + h_.knobs_.seed % 29;
    hold_ = 2 + (int)(h_.knobs_.seed % 15);
    offset_ = (int)(h_.knobs_.seed % 6) - 2;
  }

  bool run() {
#ifndef QM_TB_MOCK
    Verilated::addExitCb(&ResetMix::stopped, this);
#endif
    bool passed = Steps::run_watched(*this);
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
  static constexpr int      kWaiter     = 0;      // observed
  static constexpr int      kReset      = 1;      // reset alone
  static constexpr uint64_t kWatch      = 4000;   // cycles after the release before CTRL.ABORT
  static constexpr uint64_t kTagWatch   = 2000;   // the same at start and later
  static constexpr uint32_t kStaleTag   = 6;      // bit 1 set, so the tag mix reads 4
  static constexpr uint32_t kNextTag    = 9;
  static constexpr uint32_t kCauses     = QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK |
                                          QM_ERR_REMOTE_MASK | QM_ERR_TAG_MASK;

  // Fields of the bundles that instance 0 sampled in one cycle
  struct Sample {
    uint64_t cycle  = 0;
    unsigned active = 0, abort = 0;
    uint8_t  owe[kMaxInstances] = {}, tag[kMaxInstances] = {};
  };

  // Interface Specification, section 9.5, on those samples
  struct Verdict {
    bool     complete = true;
    bool     refused  = false;
    bool     aborted  = false;
    unsigned noted    = 0;
  };

  // Instance 0 from the mixed edge to the CTRL.ABORT write
  struct After {
    uint64_t phase_changes = 0, phase_steps = 0, active_changes = 0;
    uint64_t beats = 0, cutp_changes = 0, stores = 0, bitmaps = 0, writes = 0, render_reads = 0;
    uint64_t irq_from = 0;
  };

  bool body() {
    if (at_ == kMixAtStart) return body_start();
    if (at_ == kMixAtLater) return body_later();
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
    assert_reset();
    watching_ = true;
    for (int k = 0; k < hold_; k++) h_.clock();
    release_reset();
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
    if ((v[0] & kIrqAll) != QM_IRQ_STATUS_ABORT_MASK || v[1] != QM_STATUS_ABORT_DONE_MASK || (v[2] & kCauses))
      note("instance 0 after CTRL.ABORT: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, expected ABORT alone, ABORT_DONE "
           "and no abort cause in ERR",
           v[0], v[1], v[2]);

    // Next job on both, the reset instance last, against the model
    return finish_tagged(restart());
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
    return true;
  }

  // rst_n of instance 1 low with its models reset, so the next edge is the
  // mixed one (cycle F)
  void assert_reset() {
    reset_at_ = h_.cycle_ - h_.job_start_;
    reset_cycle_ = h_.cycle_;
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
  }

  // Release, and the first access of the reset instance in cycle R
  void release_reset() {
    captures_ = h_.mixed_captures_ - captures_;
    if (captures_ != 1) note("%llu mixed captures at the reset, expected 1", (unsigned long long)captures_);
    h_.tops_[kReset]->rst_n = 1;
    release_ = h_.cycle_;
    ApbTb<Top> &apb = *h_.apbs_[kReset];
    apb.results.clear();
    apb.read(QM_REG_INFO);
    apb.read(0x0fc);
    apb.write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
  }

  // ---------------------------------------------------------------------------
  // Tag decisions at a job start and in a running job
  // ---------------------------------------------------------------------------
  // start: instance 1 aborts a job of its own under tag 6 and shows the owe
  // bits of the other three. Instance 0 is then started, its DESC_LO write
  // placed from two cycles before to three after the mixed edge. The tag mix
  // starts it under tag 4, which the mixed tag reads, and the owe mix under
  // tag 6.
  bool body_start() {
    const uint32_t own = mix_ == kMixTag ? kStaleTag & ~3u : kStaleTag;
    const unsigned all = (1u << h_.active()) - 1;
    recording_ = true;
    h_.prepare(true);
    h_.tag_ = kStaleTag;
    h_.start(true, all & ~(1u << kReset));
    if (!clock_to([&] { return wide_get(h_.tops_[kReset]->sb_out, kSbActive, 1) != 0; }, "instance 1 showing active"))
      return finish_tagged();
    for (int k = 0; k < 200; k++) h_.clock();
    h_.apbs_[kReset]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!clock_to([&] { return h_.tops_[kReset]->irq && h_.apbs_[kReset]->idle(); }, "abort done of instance 1"))
      return finish_tagged();
    for (int k = 0; k < 50; k++) h_.clock();
    uint32_t owe = (uint32_t)wide_get(h_.tops_[kReset]->sb_out, kSbOwe, 4);
    uint32_t tag = (uint32_t)wide_get(h_.tops_[kReset]->sb_out, kSbTag, 4);
    if (owe != (all & ~(1u << kReset)) || tag != kStaleTag) {
      note("instance 1 shows owe 0x%x under tag %u after its abort, expected 0x%x under tag %u", owe, tag,
           all & ~(1u << kReset), kStaleTag);
      return finish_tagged();
    }

    // DESC_LO of instance 0 in cycle F + offset
    ApbTb<Top> &zero = *h_.apbs_[kWaiter];
    zero.results.clear();
    h_.tag_ = own;
    zero.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    if (!clock_to([&] { return zero.idle(); }, "the DESC_HI write of instance 0")) return finish_tagged();
    const uint64_t mixed = h_.cycle_ + 4, queue_at = mixed + offset_ - 1;
    for (uint64_t cycle = h_.cycle_; cycle <= mixed + hold_ || !zero.idle(); cycle++) {
      if (cycle == queue_at) zero.write(QM_REG_DESC_LO, h_.desc_lo());
      if (cycle == mixed) assert_reset();
      if (cycle == mixed + hold_) release_reset();
      h_.clock();
    }
    write_cycle_ = desc_lo_cycle(kWaiter);
    if (write_cycle_ != mixed + offset_)
      note("DESC_LO of instance 0 written in cycle F%+lld, placed for F%+d", (long long)(write_cycle_ - mixed),
           offset_);
    for (uint64_t k = 0; k < kTagWatch; k++) h_.clock();

    verdict_ = judge(write_cycle_, own, h_.cycle_ - 1);
    if (!check_started(own)) return finish_tagged();
    return finish_tagged(restart_all(kNextTag));
  }

  // later: instances 0 and 1 run a job under tag 6 that instances 2 and 3
  // never join, and instance 1 is reset while both show active. The tag mix
  // shows it active under tag 4 for one sample.
  bool body_later() {
    const unsigned all = (1u << h_.active()) - 1;
    recording_ = true;
    h_.prepare(true);
    h_.tag_ = kStaleTag;
    h_.start(true, all & ~(1u << kWaiter) & ~(1u << kReset));
    if (!clock_to([&] { return all_show_active({kWaiter, kReset}); }, "instances 0 and 1 showing active"))
      return finish_tagged();
    for (uint64_t k = 0; k < delay_; k++) h_.clock();
    write_cycle_ = desc_lo_cycle(kWaiter);
    assert_reset();
    for (int k = 0; k < hold_; k++) h_.clock();
    release_reset();
    for (uint64_t k = 0; k < kTagWatch; k++) h_.clock();

    verdict_ = judge(write_cycle_, kStaleTag, h_.cycle_ - 1);
    if (!check_started(kStaleTag)) return finish_tagged();

    // Instance 0 owes instances 2 and 3, so a start of 2 under the tag is refused
    const int late = 2;
    ApbTb<Top> &apb = *h_.apbs_[late];
    apb.results.clear();
    apb.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    apb.write(QM_REG_DESC_LO, h_.desc_lo());
    if (!clock_to([&] { return apb.idle(); }, "the DESC_LO write of instance 2")) return finish_tagged();
    for (int k = 0; k < 200; k++) h_.clock();
    std::vector<uint32_t> v = read_regs(late, {QM_REG_STATUS, QM_REG_ERR});
    late_err_ = v[1];
    if (v[0] & QM_STATUS_BUSY_MASK) {
      note("instance 2 started under tag %u while instance 0 showed owe 0x%x under it, expected ERR.TAG", kStaleTag,
           owe_seen_);
      h_.apbs_[late]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
      if (!clock_to([&] { return !(read_regs(late, {QM_REG_STATUS})[0] & QM_STATUS_BUSY_MASK); },
                    "abort done of instance 2"))
        return finish_tagged();
    } else if (!(v[1] & QM_ERR_TAG_MASK)) {
      note("instance 2 neither started nor refused with ERR.TAG under tag %u (ERR 0x%x)", kStaleTag, v[1]);
    }
    return finish_tagged(restart_all(kNextTag));
  }

  bool all_show_active(std::initializer_list<int> instances) const {
    for (int i : instances)
      if (!wide_get(h_.tops_[i]->sb_out, kSbActive, 1)) return false;
    return true;
  }

  uint64_t desc_lo_cycle(int i) const {
    uint64_t cycle = 0;
    for (const ApbResult &r : h_.apbs_[i]->results)
      if (r.write && r.addr == QM_REG_DESC_LO) cycle = r.cycle;
    return cycle;
  }

  // Instance 0 against the verdict: refused, aborted by another instance, or
  // running until CTRL.ABORT, and then its owe bits under its tag
  bool check_started(uint32_t own) {
    const Verdict &v = verdict_;
    if (!v.complete) {
      note("bundles sampled by instance 0 not recorded in every cycle from two before its DESC_LO write in cycle "
           "%llu",
           (unsigned long long)write_cycle_);
      return false;
    }
    std::vector<uint32_t> r = read_regs(kWaiter, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    status_seen_ = r[1];
    err_seen_ = r[2];
    long long at = (long long)write_cycle_ - (long long)reset_cycle_;
    bool busy = r[1] & QM_STATUS_BUSY_MASK, done = r[1] & QM_STATUS_ABORT_DONE_MASK;
    if (v.refused) {
      if (busy || done || !(r[2] & QM_ERR_TAG_MASK))
        note("start of instance 0 under tag %u in cycle F%+lld not refused: STATUS 0x%x, ERR 0x%x, expected ERR.TAG "
             "alone from the owe bits of the two cycles before",
             own, at, r[1], r[2]);
      return true;
    }
    if (v.aborted) {
      if (busy || !done || !(r[2] & QM_ERR_REMOTE_MASK))
        note("start of instance 0 in cycle F%+lld not aborted by another instance: STATUS 0x%x, ERR 0x%x", at, r[1],
             r[2]);
      return true;
    }
    if (!busy || done || (r[2] & kCauses) || (r[0] & QM_IRQ_STATUS_ABORT_MASK))
      note("instance 0 started under tag %u in cycle F%+lld: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, expected BUSY "
           "with no abort and no refusal, since no two samples show an abort, an owe bit or a later job under tag %u",
           own, at, r[0], r[1], r[2], own);
    h_.apbs_[kWaiter]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!clock_to([&] { return h_.tops_[kWaiter]->irq && h_.apbs_[kWaiter]->idle(); }, "abort done of instance 0"))
      return false;
    for (int k = 0; k < 20; k++) h_.clock();
    owe_seen_ = (unsigned)wide_get(h_.tops_[kWaiter]->sb_out, kSbOwe, 4);
    tag_seen_ = (unsigned)wide_get(h_.tops_[kWaiter]->sb_out, kSbTag, 4);
    if (owe_seen_ != v.noted || tag_seen_ != own)
      note("instance 0 shows owe 0x%x under tag %u after CTRL.ABORT, expected 0x%x under tag %u", owe_seen_,
           tag_seen_, v.noted, own);
    r = read_regs(kWaiter, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    if ((r[0] & kIrqAll) != QM_IRQ_STATUS_ABORT_MASK || r[1] != QM_STATUS_ABORT_DONE_MASK || (r[2] & kCauses))
      note("instance 0 after CTRL.ABORT: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, expected ABORT alone, ABORT_DONE "
           "and no abort cause in ERR",
           r[0], r[1], r[2]);
    return true;
  }

  // The refusal of a start written in cycle write under tag, then the
  // abort and the noted instances up to cycle until. A flag alone acts on
  // one sample. An owe bit or a later job needs its flag in two samples and
  // takes the tag of the first.
  Verdict judge(uint64_t write, uint32_t tag, uint64_t until) const {
    Verdict v;
    const int n = h_.active();
    const Sample *older = sample_at(write - 2), *newer = sample_at(write - 1);
    if (!write || !older || !newer) {
      v.complete = false;
      return v;
    }
    for (int k = 1; k < n; k++) v.refused |= older->owe[k] && newer->owe[k] && older->tag[k] == tag;
    if (v.refused) return v;

    v.noted = ((1u << n) - 1) & ~1u;
    for (uint64_t cycle = write; cycle <= until; cycle++) {
      const Sample *now = sample_at(cycle), *before = sample_at(cycle - 1);
      if (!now || !before) {
        v.complete = false;
        break;
      }
      for (int k = 1; k < n; k++) {
        bool shown = ((now->active | now->abort) >> k) & 1;
        bool shown_before = ((before->active | before->abort) >> k) & 1;
        bool owed = (now->owe[k] & 1) && (before->owe[k] & 1) && before->tag[k] == tag;
        if ((now->abort >> k & 1) || (owed && !(before->active & 1))) v.aborted = true;
        if (shown || owed) v.noted &= ~(1u << k);
        if (shown && shown_before && before->tag[k] != tag) v.noted = 0;
      }
    }
    return v;
  }

  const Sample *sample_at(uint64_t cycle) const {
    if (samples_.empty() || cycle < samples_.front().cycle) return nullptr;
    size_t index = (size_t)(cycle - samples_.front().cycle);
    return index < samples_.size() && samples_[index].cycle == cycle ? &samples_[index] : nullptr;
  }

  // Fresh memory and the next job on every instance under a new tag, the
  // reset instance last. An input that took no beat still presents the first
  // beat of the same stream, and is left alone to keep TVALID up.
  bool restart_all(uint32_t tag) {
    const int n = h_.active();
    for (int i = 0; i < n; i++) {
      if (h_.ports_[i]->writes_pending()) note("instance %d writes pending before the next job", i);
      if (!h_.geoms_[i]->accepted) continue;
      if (!h_.geoms_[i]->ended()) note("instance %d input not drained to TLAST before the next job", i);
      h_.geoms_[i]->reset();
    }
    h_.dram_.clear();
    h_.place_memory();
    h_.clear_tracking();
    for (int i = 0; i < n; i++) {
      if (i == kReset) continue;
      h_.apbs_[i]->results.clear();
      h_.apbs_[i]->write(QM_REG_IRQ_CLEAR, kIrqAll);
      h_.apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    h_.tag_ = tag;
    std::vector<int> order;
    for (int i = 0; i < n; i++)
      if (i != kReset) order.push_back(i);
    order.push_back(kReset);
    for (int i : order) {
      if (!clock_to([&] { return all_idle(); }, "the start of the next job")) return false;
      h_.apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
      h_.apbs_[i]->write(QM_REG_DESC_LO, h_.desc_lo());
    }
    if (!clock_to([&] { return all_idle(); }, "the start of the next job")) return false;
    for (int i = 0; i < n; i++)
      for (const ApbResult &r : h_.apbs_[i]->results)
        if (r.slverr && !(i == kReset && r.addr == 0x0fc)) note("instance %d start refused", i);
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    recording_ = false;
    return true;
  }

  bool finish_tagged(bool next = false) {
    if (next && h_.wait(0)) {
      next_cycles_ = h_.measured.cycles;
      h_.check_start(kReset);
      h_.collect_status();
      h_.check_results();
      next_partials_ = h_.cuts_.size();
    }
    print_figures();
    return h_.finish();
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
      } else if (at_ == kMixAtLimit && limit_point(both)) {
        return true;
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

  // limit: winp of instance 1 has just risen, and the next triangle of
  // instance 0 lies at or above the limit of the cycle before, so the rise
  // alone would let it in. The reset comes at the first such cycle once
  // instance 0 has taken 20 triangles on odd seeds and at the second on even
  // seeds.
  bool limit_point(bool both) {
    const std::vector<InputBeat> &stream = h_.job_.stream[kWaiter];
    uint32_t winp = (uint32_t)wide_get(h_.tops_[kReset]->sb_out, kSbWinp, 32);
    uint32_t cutp = (uint32_t)wide_get(h_.tops_[kWaiter]->sb_out, kSbCutp, 32);
    uint64_t next = ~0ull;
    for (const InputBeat &beat : stream)
      if (!beat.marker && beat.seq >= cutp) {
        next = beat.seq;
        break;
      }
    bool warm = stream.size() > 20 && cutp > stream[20].seq;
    bool found = both && warm && winp > winp_before_ && next >= (uint64_t)winp_before_ + h_.job_.desc.window &&
                 next != ~0ull && ++limit_events_ > 1 - h_.knobs_.seed % 2;
    if (found) {
      winp_at_ = winp;
      next_at_ = (uint32_t)next;
      return true;
    }
    winp_before_ = winp;
    return false;
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    if (i == kReset && release_ && cycle >= release_ && top.psel && !first_psel_) first_psel_ = cycle;
    if (i == kReset && release_ && !first_done_ && !h_.apbs_[kReset]->results.empty())
      first_done_ = h_.apbs_[kReset]->results.front().cycle;
    if (i == kWaiter && recording_) record(top, cycle);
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

  void record(const Top &top, uint64_t cycle) {
    Sample sample;
    sample.cycle = cycle;
    for (int k = 0; k < h_.active() && k < kMaxInstances; k++) {
      int base = kSbWidth * k;
      sample.active |= (unsigned)wide_get(top.sb_in, base + kSbActive, 1) << k;
      sample.abort |= (unsigned)wide_get(top.sb_in, base + kSbAbort, 1) << k;
      sample.owe[k] = (uint8_t)wide_get(top.sb_in, base + kSbOwe, 4);
      sample.tag[k] = (uint8_t)wide_get(top.sb_in, base + kSbTag, 4);
    }
    samples_.push_back(sample);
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
    if (at_ == kMixAtLimit) {
      if (a.phase_changes)
        note("instance 0 left phase %u after instance 1 was reset, in %llu cycles", phase_at_,
             (unsigned long long)a.phase_changes);
      if (a.bitmaps)
        note("instance 0 wrote %llu touched-bitmap bursts after instance 1 was reset", (unsigned long long)a.bitmaps);
      check_quiet(a);
      return;
    }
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
    if (at_ == kMixAtLimit)
      std::printf("reset_mix limit: winp of instance 1 %u before the mixed edge and %u in it, next triangle of "
                  "instance 0 %u\n",
                  winp_before_, winp_at_, next_at_);
    if (at_ == kMixAtStart || at_ == kMixAtLater) {
      const Verdict &v = verdict_;
      std::printf("reset_mix tags: DESC_LO of instance 0 in cycle F%+lld, expected %s with noted 0x%x; STATUS 0x%x, "
                  "ERR 0x%x; owe 0x%x under tag %u after CTRL.ABORT; ERR of instance 2 0x%x\n",
                  (long long)write_cycle_ - (long long)reset_cycle_,
                  !v.complete ? "nothing" : v.refused ? "a refusal" : v.aborted ? "an abort" : "a running job", v.noted,
                  status_seen_, err_seen_, owe_seen_, tag_seen_, late_err_);
      if (v.refused) std::printf("reset_mix tags: start refused, so no CTRL.ABORT and no owe bits to compare\n");
    }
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
  int offset_ = 0;
  bool watching_ = false;
  bool recording_ = false;
  uint64_t reset_cycle_ = 0, write_cycle_ = 0;

  // Limit point
  uint64_t limit_events_ = 0;
  uint32_t winp_before_ = 0, winp_at_ = 0, next_at_ = 0;

  // Tag decisions
  std::vector<Sample> samples_;
  Verdict verdict_;
  uint32_t status_seen_ = 0, err_seen_ = 0, late_err_ = 0;
  unsigned owe_seen_ = 0, tag_seen_ = 0;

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
