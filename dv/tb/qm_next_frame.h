// =============================================================================
// qm_next_frame.h : beats of the next frame waiting behind TLAST
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"

namespace qm {

template <class Top>
class NextFrame : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  explicit NextFrame(Harness<Top> &harness) : Steps(harness, "next_frame") {}

  bool run() { return Steps::run_watched(*this); }

 private:
  // Four copies of the frame: completed, aborted after every TLAST, aborted
  // in binning, completed and checked against the model
  enum Kind { kDone, kAfterLast, kInBinning, kChecked, kKinds };
  static constexpr int kIdle = 500;  // cycles with the next frame waiting between jobs

  static const char *kind_name(int k) {
    static const char *const names[kKinds] = {"completed", "aborted after TLAST", "aborted in binning",
                                              "completed and checked"};
    return names[k];
  }

  struct Port {
    bool     in_job = false;
    uint64_t taken = 0;       // beats taken in this job
    uint64_t between = 0;     // beats taken with no job started after a TLAST
    uint64_t offered = 0;     // cycles with TVALID high and no job
  };

  bool body() {
    const int n = h_.active();
    for (int i = 0; i < n; i++) {
      frames_[i].clear();
      for (int k = 0; k < kKinds; k++)
        for (const InputBeat &beat : h_.job_.stream[i]) frames_[i].push_back(beat);
      h_.geoms_[i].reset(new GeomTb<Top>(frames_[i], h_.knobs_.geom, i, 0x6e657874u + (uint64_t)i));
    }

    for (int k = 0; k < kKinds; k++) {
      if (k == 0) {
        h_.prepare(true);
      } else {
        h_.prepare(false, 0);
        for (int i = 0; i < n; i++) h_.geoms_[i]->next_frame();
      }
      for (int i = 0; i < n; i++) ports_[i].taken = 0;
      h_.start(k == 0);
      bool sent = k == kDone || k == kChecked;
      bool passed = clock_to(
          [&] {
            if (!sent && all_idle() && ready_to_abort(k)) {
              h_.apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
              sent = true;
            }
            bool all_irq = true;
            for (int i = 0; i < n; i++) all_irq &= h_.tops_[i]->irq != 0;
            return sent && all_irq && all_idle();
          },
          kind_name(k));
      if (!passed) return h_.finish();
      for (int i = 0; i < n; i++) ports_[i].in_job = false;

      // Outcome of the job, and the beats it took
      for (int i = 0; i < n; i++) {
        uint32_t irq = read_regs(i, {QM_REG_IRQ_STATUS})[0];
        bool aborted = (irq & QM_IRQ_STATUS_ABORT_MASK) != 0;
        if (aborted != (k == kAfterLast || k == kInBinning)) {
          note("%s job: instance %d ended with IRQ_STATUS 0x%x", kind_name(k), i, irq);
          if (k == kAfterLast) std::printf("COVER MISSED: abort after every TLAST before job done\n");
        }
        std::printf("next_frame: %s job, instance %d took %llu beats of its frame of %zu, IRQ_STATUS 0x%x\n",
                    kind_name(k), i, (unsigned long long)ports_[i].taken, h_.job_.stream[i].size(), irq);
        if (ports_[i].taken != h_.job_.stream[i].size())
          note("%s job: instance %d took %llu beats, its frame has %zu", kind_name(k), i,
               (unsigned long long)ports_[i].taken, h_.job_.stream[i].size());
      }
      if (k == kChecked) break;

      // The next frame waits at the port
      uint64_t offered[kMaxInstances] = {};
      for (int i = 0; i < n; i++) offered[i] = ports_[i].offered;
      if (!Steps::clear_status()) return h_.finish();
      for (int c = 0; c < kIdle; c++) h_.clock();
      for (int i = 0; i < n; i++)
        if (ports_[i].offered == offered[i]) note("instance %d: no beat of the next frame offered between jobs", i);
    }
    for (int i = 0; i < n; i++)
      if (ports_[i].between)
        note("instance %d took %llu beats of the next frame before its job started", i,
             (unsigned long long)ports_[i].between);
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  // After TLAST on every instance with the job still rendering, or with
  // instance 0 halfway through its frame
  bool ready_to_abort(int k) const {
    const int n = h_.active();
    if (k == kAfterLast) {
      for (int i = 0; i < n; i++)
        if (!h_.geoms_[i]->ended()) return false;
      return true;
    }
    return !h_.geoms_[0]->ended() && 2 * ports_[0].taken >= h_.job_.stream[0].size();
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    if (i >= h_.active()) return;
    Port &p = ports_[i];
    if (top.psel && top.penable && top.pwrite && top.pready && top.paddr == QM_REG_DESC_LO) p.in_job = true;
    bool taken = top.s_tri_tvalid && top.s_tri_tready;
    if (p.in_job) {
      p.taken += taken;
      return;
    }
    p.offered += top.s_tri_tvalid;
    if (taken && p.between++ < 4)
      note("instance %d took a beat of the next frame with no job started, cycle %llu", i,
           (unsigned long long)cycle);
  }

  std::vector<InputBeat> frames_[kMaxInstances];
  Port ports_[kMaxInstances];
};

}  // namespace qm
