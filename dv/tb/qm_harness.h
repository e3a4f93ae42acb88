// =============================================================================
// qm_harness.h : top-level harness around one, two or four qm_top
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "qm_apb_tb.h"
#include "qm_axi_dram.h"
#include "qm_decode.h"
#include "qm_geom_tb.h"
#include "qm_job_builder.h"
#include "qm_ref.h"
#include "qm_regs.h"
#include "qm_sb_width.h"
#include "qm_shader_tb.h"
#include "qm_tb_bits.h"
#include "qm_window_check.h"

namespace qm {

// A point drawn from the earlier half of the candidate cycles of a first
// pass. The second pass follows a completed job and can end before a later
// point, for example with fewer partial renders on small rings.
inline uint64_t draw_early(const std::vector<uint64_t> &candidates, std::mt19937_64 &rng) {
  return candidates[rng() % ((candidates.size() + 1) / 2)];
}

template <class Top> class AbortRestart;
template <class Top> class AbortWrites;
template <class Top> class StaleTag;
template <class Top> class ErrorCapture;
template <class Top> class ErrorCodes;
template <class Top> class IrqClear;
template <class Top> class CounterTiming;
template <class Top> class DirectedSteps;
template <class Top> class JobRepeat;
template <class Top> class ResetMix;
template <class Top> class RingResize;
template <class Top> class NextFrame;
template <class Top> class StartProbe;
template <class Top> class StatusPhase;

// -----------------------------------------------------------------------------
// Sideband fields
// -----------------------------------------------------------------------------
// The width comes from the RTL include through a header written by the build
// (dv/top.mk), so the two cannot differ
constexpr int kSbWidth     = QM_SB_W;
constexpr int kSbPhase     = 0;
constexpr int kSbStop      = 2;
constexpr int kSbAbort     = 3;
constexpr int kSbFrozen    = 4;
constexpr int kSbEnded     = 5;
constexpr int kSbActive    = 6;
constexpr int kSbCutp      = 7;
constexpr int kSbWinp      = 39;
constexpr int kSbOwe       = 71;
constexpr int kSbTag       = 75;
constexpr int kSbWords     = (kSbWidth + 31) / 32;

// Bundle of an instance whose flops clear under rst_n, as the others capture
// it in the first edge after rst_n falls (+sb_mix): phase cleared, cutp bits
// 15:0 cleared, every field cleared but frozen and active, winp bits 1:0
// cleared, tag bits 1:0 cleared, or owe bits 1:0 cleared
enum SbMix { kMixNone, kMixPhase, kMixCutp, kMixFrozen, kMixLimit, kMixTag, kMixOwe, kMixCount };

inline const char *sb_mix_name(int mix) {
  static const char *const names[kMixCount] = {"none", "phase", "cutp", "frozen", "limit", "tag", "owe"};
  return mix >= 0 && mix < kMixCount ? names[mix] : "unknown";
}

inline int sb_mix_code(const std::string &name) {
  for (int mix = 0; mix < kMixCount; mix++)
    if (name == sb_mix_name(mix)) return mix;
  return -1;
}

inline void sb_mix_apply(uint32_t (&bundle)[kSbWords], int mix) {
  if (mix == kMixPhase) wide_set(bundle, kSbPhase, 2, 0);
  if (mix == kMixCutp) wide_set(bundle, kSbCutp, 16, 0);
  if (mix == kMixFrozen) {
    uint64_t frozen = wide_get(bundle, kSbFrozen, 1), active = wide_get(bundle, kSbActive, 1);
    for (uint32_t &word : bundle) word = 0;
    wide_set(bundle, kSbFrozen, 1, frozen);
    wide_set(bundle, kSbActive, 1, active);
  }
  if (mix == kMixLimit) wide_set(bundle, kSbWinp, 2, 0);
  if (mix == kMixTag) wide_set(bundle, kSbTag, 2, 0);
  if (mix == kMixOwe) wide_set(bundle, kSbOwe, 2, 0);
}

struct HarnessKnobs {
  uint64_t      seed          = 1;
  DramKnobs     dram;
  ShaderTbKnobs shader;
  GeomKnobs     geom;
  LayoutKnobs   layout;
  uint64_t      max_cycles    = 5000000;
  uint64_t      idle_limit    = 200000;   // cycles without any handshake
  uint64_t      reset_after   = 0;        // reset in mid-traffic, then run the job again
  uint8_t       abort_resp    = 0;        // 2 or 3: one burst class of instance 0 fails once
  int           abort_class   = 4;        // traffic class (AXI ID) of the failing bursts
  bool          abort_full    = false;    // CTRL.ABORT with 256 quads at the shader
  int           abort_start   = 0;        // 1 abort while instance 1 fetches, 2 start while abort shown
  bool          abort_late    = false;    // descriptor DECERR on instance 0, last instance started after it
  bool          abort_stop    = false;    // as abort_late, instance 1 never started, then a job on two
  bool          load_random   = true;     // random load surfaces when a load flag is set
  int           sweep_at      = -1;       // reset_sweep: activity at the reset (SweepAt), -1 no sweep
  bool          sweep_one     = false;    // reset_sweep: one instance reset alone, the others aborted
  int           sweep_idle    = 0;        // reset_sweep: cycles from the release to the next job's first access
  int           stale_at      = -1;       // abort_stale: read class outstanding at the abort (StaleAt), -1 none
  bool          stale_one     = false;    // abort_stale: CTRL.ABORT to one instance, not to all
  bool          stale_open    = false;    // abort_stale: abort only while an input has not ended
  int           writes_at     = -1;       // abort_writes: write kind outstanding at the abort (WritesAt), -1 none
  bool          writes_one    = false;    // abort_writes: CTRL.ABORT to one instance, not to all
  bool          stale_tag     = false;    // stale_tag: starts under the tag of a job that still owes
  int           sb_mix        = kMixNone; // mixed capture of a bundle in the first edge of its reset (SbMix)
};

// Read activity at which abort_stale writes CTRL.ABORT: the descriptor and
// state table before the job shows active (ID 0), render fetch (ID 1) and
// tile loads (ID 2)
enum StaleAt { kStaleDesc, kStaleFetch, kStaleLoad, kStaleCount };

inline const char *stale_name(int at) {
  static const char *const names[kStaleCount] = {"desc", "fetch", "load"};
  return at >= 0 && at < kStaleCount ? names[at] : "none";
}

// Activities of a job at which reset_sweep asserts rst_n, the last two
// during an abort
enum SweepAt { kAtAny, kAtBin, kAtFetch, kAtLoad, kAtShade, kAtStore, kAtPartial, kAtAbort, kAtAbortEnd, kAtCount };

inline const char *sweep_name(int at) {
  static const char *const names[kAtCount] = {"any",   "bin",     "fetch", "load",     "shade",
                                              "store", "partial", "abort", "abort_end"};
  return at >= 0 && at < kAtCount ? names[at] : "none";
}

// Beats of one instance by traffic class, with the tile stores and loads
// split by surface
struct Traffic {
  uint64_t read_beats[8]   = {};
  uint64_t write_beats[8]  = {};
  uint64_t store_resolved  = 0;
  uint64_t store_samples   = 0;
  uint64_t store_zs        = 0;
  uint64_t load_samples    = 0;
  uint64_t load_zs         = 0;
  uint64_t far_loads       = 0;   // load bursts of tiles at owner order index 4,096 and above
};

struct Measurements {
  uint64_t cycles          = 0;
  double   binner_rate     = 0;   // triangles per clock at the input
  uint64_t max_tile_gap    = 0;
  uint64_t max_warm_gap    = 0;   // tile gap once lists are prefetched
  uint64_t tile_gaps_over  = 0;
  int64_t  frame_end       = -1;  // last tile store AW after the last return
  uint32_t peak_reads      = 0;
  size_t   partial_renders = 0;
  uint64_t overtakes       = 0;   // cover: return ahead of an earlier quad at one position
  uint32_t peak_in_flight  = 0;   // cover: quads at the shader
  uint64_t record_writes   = 0;   // cover: tile record writes, all phases
  uint64_t touched_tiles   = 0;   // tiles listed, summed over binners and epochs
  uint64_t remiss_reads    = 0;   // cover: bin read class, tile record re-misses
  uint64_t chained_lists   = 0;   // cover: lists of two or more blocks
  uint64_t longest_chain   = 0;   // blocks
  uint64_t straddles       = 0;   // cover: list entry moved past bytes left in a block
  CoverCounts model_cover;        // model of the job with the cuts seen
  uint64_t model_culls[4]  = {};  // zero area, facing, guard band, scissor
  uint64_t stop_rises      = 0;
  uint64_t joint_stops     = 0;   // cover: every active instance raised stop in one cycle
  uint64_t stops_by_ended  = 0;   // cover: stop raised while another instance had ended
  uint64_t cuts_past_marker = 0;  // cover: cut with an instance whose winp is above it
  uint64_t winp_lags       = 0;   // cycles in which a winp was one cycle behind its cutp
  uint64_t abort_cycle     = 0;   // software abort with the scoreboard full
  uint64_t abort_returned  = 0;   // quads returned before it
  uint64_t abort_rise      = 0;   // abort_start: first cycle instance 0 shows abort
  uint64_t late_desc_lo    = 0;   // abort_start: cycle of the DESC_LO write to instance 1
  bool     late_in_fetch   = false;  // cover: abort shown while instance 1 fetches
  bool     late_in_abort   = false;  // cover: DESC_LO written while the abort is shown
  uint64_t mid_desc_lo     = 0;      // abort_late: DESC_LO of the instance started during the abort
  uint64_t last_desc_lo    = 0;      // abort_late: DESC_LO of the last instance
  bool     mid_in_abort    = false;  // cover: an instance started while instance 0 shows the abort
  bool     last_by_owe     = false;  // cover: last instance started with an owe bit and no abort shown
  bool     stale_owe       = false;  // cover: abort_stop, owe bits for instance 1 at the next job start
};

// Bundle of one instance into its slot of another's sb_in
template <class Top>
void copy_sideband(Top &to, const Top &from, int slot) {
  for (int b = 0; b < kSbWidth; b += 32) {
    int width = std::min(32, kSbWidth - b);
    wide_set(to.sb_in, kSbWidth * slot + b, width, wide_get(from.sb_out, b, width));
  }
}

template <class Top>
class Harness {
 public:
  Harness(const std::vector<Top *> &tops, const Job &job, const HarnessKnobs &knobs)
      : tops_(tops), job_(job), knobs_(knobs) {
    for (size_t i = 0; i < tops_.size(); i++) {
      ports_.emplace_back(new AxiSlavePort<Top>(dram_, (int)i, knobs.dram, stream_seed(0, i)));
      shaders_.emplace_back(new ShaderTb<Top>(job_, (int)i, knobs.shader, stream_seed(1, i)));
      geoms_.emplace_back(new GeomTb<Top>(job_.stream[i], knobs.geom, (int)i, stream_seed(2, i)));
      apbs_.emplace_back(new ApbTb<Top>());
      tops_[i]->strap_inst = (uint8_t)i;
    }

    // Coverage of accepted triangles for the dispatch check
    RefModel plain(job_);
    plain.run();
    for (int i = 0; i < kMaxInstances; i++) plain_errors_[i] = plain.errors(i);
    for (const Fragment &f : plain.accepted())
      setups_[f.seq] = triangle_setup(f.tri, job_.states[f.tri.state], job_.desc.width, job_.desc.height);
    for (auto &shader : shaders_)
      shader->coverage = [this](uint32_t seq, int x, int y) -> uint8_t {
        auto it = setups_.find(seq);
        if (it == setups_.end()) return 0;
        uint8_t bits = 0;
        for (int s = 0; s < 4; s++) bits |= (uint8_t)(sample_covered(it->second, x, y, s) << s);
        return bits;
      };
  }

  std::vector<std::string> errors;
  Measurements measured;
  Traffic traffic[kMaxInstances];

  // Called for every instance after the falling-edge evaluation, when the
  // handshakes of the coming edge are visible
  std::function<void(const Top &, int, uint64_t)> on_sample;

  // Called for every instance once the memory, shader and geometry models
  // have driven their outputs and before the APB master drives, so that an
  // access can be set up in the cycle of a response
  std::function<void(const Top &, int, uint64_t)> before_apb;

  bool run() {
    if (knobs_.sweep_at >= 0) return run_reset_sweep();
    if (knobs_.stale_at >= 0) return run_abort_stale();
    if (knobs_.writes_at >= 0) return AbortWrites<Top>(*this).run();
    if (knobs_.stale_tag) return StaleTag<Top>(*this).run();
    if (knobs_.reset_after) {
      prepare(true);
      start(true);
      reset_in_traffic_ = false;
      if (!wait(knobs_.reset_after)) return finish();
      if (!reset_in_traffic_) note("the job ended before the reset with writes outstanding");
    }

    prepare(true);
    if (knobs_.abort_start) return run_abort_start();
    if (knobs_.abort_late) return run_abort_late();
    if (knobs_.abort_stop) return run_abort_stop();
    start(true);
    if (knobs_.abort_resp || knobs_.abort_full) {
      // The job aborts, and the same job starts again in the first cycle
      // after the interrupt, with quads of the old job still returning
      if (!wait(0)) return finish();
      dram_.errors.clear();
      prepare(false);
      size_t first_read = 2;
      start(false);
      for (int i = 0; i < active(); i++) {
        for (uint16_t addr : {QM_REG_IRQ_STATUS, QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_ERR_ADDR_LO, QM_REG_ERR_ADDR_HI})
          apbs_[i]->read(addr);
        apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
        apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
      }
      if (!wait(0)) return finish();
      for (int i = 0; i < active(); i++) check_abort(i, first_read);
    } else {
      if (!wait(0)) return finish();
    }
    collect_status();
    check_results();
    return finish();
  }

  Dram &dram() { return dram_; }
  const Job &job() const { return job_; }

 private:
  friend class AbortRestart<Top>;
  friend class AbortWrites<Top>;
  friend class StaleTag<Top>;
  friend class ErrorCapture<Top>;
  friend class ErrorCodes<Top>;
  friend class IrqClear<Top>;
  friend class CounterTiming<Top>;
  friend class DirectedSteps<Top>;
  friend class JobRepeat<Top>;
  friend class ResetMix<Top>;
  friend class RingResize<Top>;
  friend class NextFrame<Top>;
  friend class StartProbe<Top>;
  friend class StatusPhase<Top>;

  // ---------------------------------------------------------------------------
  // Abort at job start
  // ---------------------------------------------------------------------------
  // Instance 0 starts and bins. Instance 0 is then aborted while instance 1
  // fetches its descriptor (1), or instance 1 gets its descriptor while
  // instance 0 shows the abort (2). Instance 1 must abort without starting
  // (1), or have its start refused for the stale tag (2, interface section
  // 9.5), and then the same job runs on both, under a new tag after (2).
  bool run_abort_start() {
    const int late = 1;
    start(true, 1u << late);
    watch_late_ = late;
    for (int k = 0; k < 2000; k++) clock();

    if (knobs_.abort_start == 1) {
      // STATUS is read until FETCH shows, and then instance 0 is aborted
      apbs_[late]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
      apbs_[late]->write(QM_REG_DESC_LO, desc_lo());
      bool fetching = false;
      for (size_t reads = 0; reads < 64 && !fetching; reads++) {
        apbs_[late]->read(QM_REG_STATUS);
        if (!clock_until([&] { return apbs_[late]->results.size() >= 6 + reads; })) return finish();
        fetching = (apbs_[late]->results.back().data & QM_STATUS_FETCH_MASK) != 0;
      }
      if (!fetching) note("instance 1 STATUS.FETCH not read high in 64 reads after DESC_LO");
      apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
      if (!clock_until([&] { return measured.abort_rise != 0; })) return finish();
      measured.late_desc_lo = apbs_[late]->results[4].cycle;
      measured.late_in_fetch = fetching && measured.abort_rise > measured.late_desc_lo && !late_active_;
    } else {
      apbs_[late]->write(QM_REG_IRQ_ENABLE,
                         QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK | QM_IRQ_ENABLE_ERROR_MASK);
      apbs_[late]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
      apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
      if (!clock_until([&] { return measured.abort_rise != 0; })) return finish();
      apbs_[late]->write(QM_REG_DESC_LO, desc_lo());
      if (!clock_until([&] { return apbs_[late]->results.size() >= 6; })) return finish();
      measured.late_desc_lo = apbs_[late]->results[5].cycle;
      measured.late_in_abort = measured.late_desc_lo >= measured.abort_rise &&
                               (!abort_fall_ || measured.late_desc_lo < abort_fall_);
    }
    if (!wait(0)) return finish();

    // Both report the abort, and only instance 1 a remote one
    for (int i = 0; i < active(); i++) {
      apbs_[i]->results.clear();
      for (uint16_t addr : {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR}) apbs_[i]->read(addr);
    }
    if (!clock_until([&] {
          for (int i = 0; i < active(); i++)
            if (!apbs_[i]->idle()) return false;
          return true;
        }))
      return finish();
    for (int i = 0; i < active(); i++) {
      if (i == late && knobs_.abort_start == 2)
        check_refused(i, 0);
      else
        check_abort_start(i, i == late);
    }
    watch_late_ = -1;

    // The same job again on both. A refused instance never opened its input,
    // so its frame still waits there from the first beat.
    if (knobs_.abort_start == 2) tag_ = (tag_ + 1) & 15;
    prepare(false, knobs_.abort_start == 2 ? ~(1u << late) : ~0u);
    for (int i = 0; i < active(); i++) {
      apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
      apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    start(false);
    if (!wait(0)) return finish();
    for (int i = 0; i < active(); i++)
      for (const ApbResult &r : apbs_[i]->results)
        if (r.slverr) note("instance " + std::to_string(i) + " restart refused");
    collect_status();
    check_results();
    return finish();
  }

  // ---------------------------------------------------------------------------
  // Abort during the job start, last instance started after it
  // ---------------------------------------------------------------------------
  // The descriptor read of instance 0 fails with DECERR. Instance 1 starts
  // with it, the next once instance 0 shows the abort, and the last one only
  // after every started instance shows abort done. The started instances
  // must end in an abort and the two late starts be refused for the stale
  // tag (interface section 9.5), and then the same job runs on all under a
  // new tag.
  bool run_abort_late() {
    const int last = active() - 1, mid = active() - 2;
    dram_.errors.push_back({placed_.desc_addr, placed_.desc_addr + 384, 3, true, false, 0, 0});
    start(true, (1u << mid) | (1u << last));
    watch_late_ = last;
    if (!clock_until([&] { return measured.abort_rise != 0; })) return finish();

    for (int i : {mid, last})
      apbs_[i]->write(QM_REG_IRQ_ENABLE,
                      QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK | QM_IRQ_ENABLE_ERROR_MASK);
    apbs_[mid]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
    apbs_[mid]->write(QM_REG_DESC_LO, desc_lo());
    if (!clock_until([&] { return apbs_[mid]->idle(); })) return finish();
    measured.mid_desc_lo = apbs_[mid]->results.back().cycle;
    measured.mid_in_abort = measured.mid_desc_lo >= measured.abort_rise &&
                            (!abort_fall_ || measured.mid_desc_lo < abort_fall_);
    for (int i = 0; i <= mid; i++) check_start(i);

    // STATUS of every started instance until each shows abort done
    for (int i = 0; i < mid; i++) {
      bool ended = false;
      for (int reads = 0; reads < 2000 && !ended; reads++) {
        apbs_[i]->results.clear();
        apbs_[i]->read(QM_REG_STATUS);
        if (!clock_until([&] { return apbs_[i]->idle(); })) return finish();
        uint32_t status = apbs_[i]->results.back().data;
        ended = (status & (QM_STATUS_ABORT_DONE_MASK | QM_STATUS_BUSY_MASK)) == QM_STATUS_ABORT_DONE_MASK;
      }
      if (!ended) {
        note("instance " + std::to_string(i) + " shows no abort done before the last start");
        return finish();
      }
    }
    for (int k = 0; k < 100; k++) clock();

    // Nothing on the sideband but the owe bits tells the last instance
    bool shown = false, owed = false;
    for (int i = 0; i < last; i++) {
      shown |= wide_get(tops_[i]->sb_out, kSbAbort, 1) != 0;
      owed |= wide_get(tops_[i]->sb_out, kSbOwe + last, 1) != 0;
    }
    measured.last_by_owe = !shown && owed;
    apbs_[last]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
    apbs_[last]->write(QM_REG_DESC_LO, desc_lo());
    if (!clock_until([&] { return apbs_[last]->idle(); })) return finish();
    measured.last_desc_lo = apbs_[last]->results.back().cycle;
    check_start(last);
    started_after_reset_ = false;
    if (!wait(0)) return finish();

    for (int i = 0; i < active(); i++) {
      apbs_[i]->results.clear();
      for (uint16_t addr : {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_ERR_ADDR_LO,
                            QM_REG_ERR_ADDR_HI})
        apbs_[i]->read(addr);
    }
    if (!clock_until([&] {
          for (int i = 0; i < active(); i++)
            if (!apbs_[i]->idle()) return false;
          return true;
        }))
      return finish();
    for (int i = 0; i < active(); i++) {
      if (i >= mid)
        check_refused(i, 0);
      else
        check_abort_late(i);
    }
    watch_late_ = -1;

    // The same job again on all, with no error
    dram_.errors.clear();
    tag_ = (tag_ + 1) & 15;
    prepare(false, (1u << mid) - 1);
    for (int i = 0; i < active(); i++) {
      apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
      apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    start(false);
    if (!wait(0)) return finish();
    for (int i = 0; i < active(); i++)
      for (const ApbResult &r : apbs_[i]->results)
        if (r.slverr) note("instance " + std::to_string(i) + " restart refused");
    collect_status();
    check_results();
    return finish();
  }

  // ---------------------------------------------------------------------------
  // Driver that stops after an error
  // ---------------------------------------------------------------------------
  // A job on four instances fails on the descriptor read of instance 0.
  // Instances 2 and 3 are started after it and refused for the stale tag,
  // and instance 1 is never started. The next job runs on instances 0 and 1
  // under another DESC_LO.TAG, instance 1 first and instance 0 only once
  // instance 1 shows active or has interrupted. Both must complete it.
  bool run_abort_stop() {
    const uint64_t failed_desc = 0x7f00000000ull;
    std::vector<uint8_t> desc(384);
    dram_.read(placed_.desc_addr, desc.data(), desc.size());
    desc[6] = (uint8_t)((desc[6] & ~7u) | 4u);
    dram_.write(failed_desc, desc.data(), desc.size());
    dram_.errors.push_back({failed_desc, failed_desc + 384, 3, true, false, 0, -1});
    uint32_t failed_lo = ((uint32_t)failed_desc & QM_DESC_LO_ADDR_MASK) | (4u << QM_DESC_LO_INSTS_SHIFT) |
                         (1u << QM_DESC_LO_TAG_SHIFT);

    // Failed job: instance 0, then 2 while the abort is shown, then 3
    for (int i = 0; i < (int)tops_.size(); i++) {
      apbs_[i]->results.clear();
      apbs_[i]->write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK |
                                             (i >= 2 ? QM_IRQ_ENABLE_ERROR_MASK : 0u));
    }
    apbs_[0]->write(QM_REG_DESC_HI, (uint32_t)(failed_desc >> 32));
    apbs_[0]->write(QM_REG_DESC_LO, failed_lo);
    job_start_ = cycle_;
    watch_late_ = 1;
    if (!clock_until([&] { return measured.abort_rise != 0; })) return finish();
    for (int i : {2, 3}) {
      apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(failed_desc >> 32));
      apbs_[i]->write(QM_REG_DESC_LO, failed_lo);
      if (!clock_until([&] { return apbs_[i]->idle() && tops_[i]->irq; })) return finish();
    }
    if (!clock_until([&] { return tops_[0]->irq != 0; })) return finish();
    for (int k = 0; k < 100; k++) clock();
    for (int i : {0, 2, 3}) {
      apbs_[i]->results.clear();
      for (uint16_t addr : {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR}) apbs_[i]->read(addr);
      if (!clock_until([&] { return apbs_[i]->idle(); })) return finish();
      uint32_t irq = register_value(i, 0), status = register_value(i, 1), err = register_value(i, 2);
      if (i != 0) {
        check_refused(i, 0);
      } else if ((irq & (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_DONE_MASK)) != QM_IRQ_STATUS_ABORT_MASK ||
                 status != QM_STATUS_ABORT_DONE_MASK || (err & (QM_ERR_AXI_MASK | QM_ERR_REMOTE_MASK)) != QM_ERR_AXI_MASK) {
        char text[160];
        std::snprintf(text, sizeof text, "instance %d after the failed job: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x", i,
                      irq, status, err);
        note(text);
      }
      measured.stale_owe |= wide_get(tops_[i]->sb_out, kSbOwe + 1, 1) != 0;
      apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
      apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    watch_late_ = -1;

    // Next job on instances 0 and 1. The input of instance 1 still holds the
    // first beat of its frame.
    dram_.errors.clear();
    prepare(false, 1u << 0);
    tag_ = 2;
    apbs_[1]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
    apbs_[1]->write(QM_REG_DESC_LO, desc_lo());
    job_start_ = cycle_;
    if (!clock_until([&] { return wide_get(tops_[1]->sb_out, kSbActive, 1) != 0 || tops_[1]->irq != 0; }))
      return finish();
    apbs_[0]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
    apbs_[0]->write(QM_REG_DESC_LO, desc_lo());
    if (!wait(0)) return finish();
    for (int i = 0; i < active(); i++)
      for (const ApbResult &r : apbs_[i]->results)
        if (r.slverr) note("instance " + std::to_string(i) + " start refused");
    collect_status();
    check_results();
    return finish();
  }

  // ---------------------------------------------------------------------------
  // Reset at a drawn point of the job
  // ---------------------------------------------------------------------------
  // A first pass of the job records the cycles of each activity. The second
  // pass repeats it, with every model drawing again from its first seed, and
  // asserts rst_n at a cycle drawn among those of the target activity. rst_n
  // is held for 1 to 64 cycles and the job starts again from the first cycle
  // after the release. The interconnect and the shader are reset with the
  // instance, so the models drop every burst and quad outstanding.
  //
  // An abort is drawn from the whole job up to kAbortLead cycles before the
  // first interrupt of instance 0, or at abort_end from the tile stores
  // after the last quad has returned. A late abort can end within a few
  // cycles, so a probe pass first runs the abort from the drawn cycle and
  // finds the cycles in which it is still in progress, and the reset pass
  // repeats it.
  bool run_reset_sweep() {
    std::mt19937_64 rng(knobs_.seed * 0x9e3779b97f4a7c15ull + 0x5eedull);
    const int n = active();
    const bool abort = knobs_.sweep_at >= kAtAbort;

    // First pass
    prepare(true);
    start(true);
    activity_.clear();
    first_irq_ = 0;
    recording_ = true;
    bool ended = wait(0);
    recording_ = false;
    if (!ended) return finish();
    uint64_t length = measured.cycles;
    const std::vector<uint8_t> first = activity_;
    int target = abort ? kAtAny : knobs_.sweep_at;
    uint64_t from = 0, last = first.size();
    if (abort) last = first_irq_ > kAbortLead ? std::min<uint64_t>(last, first_irq_ - kAbortLead) : 0;
    if (knobs_.sweep_at == kAtAbortEnd)
      for (uint64_t c = 0; c < last; c++)
        if (first[c] >> kAtShade & 1) from = c + 1;
    std::vector<uint64_t> candidates;
    for (uint64_t c = from; c < last; c++)
      if (knobs_.sweep_at == kAtAbortEnd ? (first[c] >> kAtStore & 1) : target == kAtAny || (first[c] >> target & 1))
        candidates.push_back(c);
    std::printf("reset_sweep: first pass %llu cycles, %zu of them with activity %s, %zu partial renders\n",
                (unsigned long long)length, candidates.size(),
                knobs_.sweep_at == kAtAbortEnd ? "store after the last return" : sweep_name(target), cuts_.size());
    if (candidates.empty()) {
      note(std::string("activity ") + sweep_name(target) + " never seen in the first pass");
      return finish();
    }
    uint64_t at = candidates[rng() % candidates.size()];
    int hold = 1 + (int)(rng() % 64);
    unsigned mask = (1u << n) - 1;
    int lone = -1;
    if (knobs_.sweep_one && n > 1) {
      lone = (int)(rng() % n);
      mask = 1u << lone;
    }

    // Probe pass of the abort
    uint64_t delay = 0;
    if (abort) {
      std::printf("reset_sweep: CTRL.ABORT drawn at cycle %llu of the job, %.1f%% of the cycles to the first "
                  "interrupt of instance 0 at %llu\n",
                  (unsigned long long)at, 100.0 * (double)at / (double)first_irq_, (unsigned long long)first_irq_);
      std::vector<uint64_t> open;
      if (!sweep_pass(first, at, target, "probe", &open, 0)) return finish();
      std::printf("reset_sweep: abort in progress in %zu of the first 16 cycles after it is shown\n", open.size());
      if (open.empty()) {
        note("reset_sweep: the abort ended before any reset cycle could be drawn");
        return finish();
      }
      delay = open[rng() % open.size()];
    }

    // Pass up to the reset
    if (!sweep_pass(first, at, target, "reset", nullptr, delay)) return finish();

    // State at the reset
    unsigned now = current_activity();
    bool aborting = false, all_irq = true;
    size_t quads = 0;
    uint32_t reads = 0, writes = 0;
    for (int i = 0; i < n; i++) {
      aborting |= wide_get(tops_[i]->sb_out, kSbAbort, 1) != 0;
      all_irq &= tops_[i]->irq != 0;
      quads += shaders_[i]->in_flight();
      for (int id = 0; id < 8; id++) {
        reads += reads_out_[i][id];
        writes += writes_out_[i][id];
      }
    }
    std::string shown;
    for (int a = kAtBin; a < kAtAbort; a++)
      if (now >> a & 1) shown += std::string(" ") + sweep_name(a);
    if (aborting) shown += " abort";
    std::printf("reset_sweep: rst_n low at cycle %llu of the job for %d cycles on %s, target %s, activity%s, "
                "%zu quads at the shader, %u reads and %u writes outstanding, %u binning barriers passed, %zu cuts\n",
                (unsigned long long)(cycle_ - job_start_), hold,
                lone < 0 ? "every instance" : ("instance " + std::to_string(lone)).c_str(),
                sweep_name(knobs_.sweep_at), shown.empty() ? " none" : shown.c_str(), quads, reads, writes,
                (unsigned)(barriers_ + 1) / 2, cuts_.size());
    if (abort && (!aborting || all_irq)) note("reset not taken during the abort");
    if (target != kAtAny && !(now >> target & 1)) note("reset not taken during the target activity");

    // Reset, and the first APB access in the first cycle after the release
    for (int i = 0; i < n; i++) {
      if (!(mask >> i & 1)) continue;
      tops_[i]->rst_n = 0;
      quiet_cycles_[i] = (uint64_t)hold + 3;
      std::fill(reads_out_[i], reads_out_[i] + 8, 0u);
      std::fill(writes_out_[i], writes_out_[i] + 8, 0u);
      ports_[i]->reset();
      shaders_[i]->reset();
      geoms_[i]->reset();
      apbs_[i]->reset();
    }
    if (lone >= 0) {
      // The others are aborted by software and restarted after abort done
      for (int i = 0; i < n; i++)
        if (i != lone) apbs_[i]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    } else {
      dram_.clear();
      place_memory();
      clear_tracking();
    }
    for (int k = 0; k < hold; k++) clock();
    for (int i = 0; i < n; i++)
      if (mask >> i & 1) tops_[i]->rst_n = 1;
    uint64_t release = cycle_;
    if (lone < 0) {
      for (int k = 0; k < knobs_.sweep_idle; k++) clock();
      start(true);
    } else {
      apbs_[lone]->results.clear();
      apbs_[lone]->read(QM_REG_INFO);
      apbs_[lone]->read(0x0fc);
      apbs_[lone]->write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
      if (!restart_after_lone(lone)) return finish();
    }
    if (lone < 0) {
      if (!clock_job([&] { return !apbs_[0]->results.empty(); })) return finish();
      std::printf("reset_sweep: rst_n high from cycle %llu, first APB access started in cycle %llu and completed "
                  "in cycle %llu\n",
                  (unsigned long long)release, (unsigned long long)(release + knobs_.sweep_idle),
                  (unsigned long long)apbs_[0]->results.front().cycle);
    }

    // The next job must match the model
    if (!wait(0)) return finish();
    if (lone >= 0) check_start(lone);
    collect_status();
    check_results();
    return finish();
  }

  // ---------------------------------------------------------------------------
  // Abort with read responses still to come
  // ---------------------------------------------------------------------------
  // A first pass records the reads of the target class outstanding in each
  // cycle. The second pass writes CTRL.ABORT, to one instance or to all, in
  // the first cycle from a drawn one that has at least half the peak
  // outstanding, so those responses arrive after the abort. The restart
  // waits a quiet spell longer than the read latency after the last abort
  // done, because a request issued after abort done would otherwise be
  // taken for one of the next job.
  bool run_abort_stale() {
    std::mt19937_64 rng(knobs_.seed * 0x9e3779b97f4a7c15ull + 0x57a1eull);
    const int n = active();

    // First pass
    prepare(true);
    start(true);
    stale_depth_.clear();
    stale_open_depth_.clear();
    recording_ = true;
    bool ended = wait(0);
    recording_ = false;
    if (!ended) return finish();
    // A job with no such read while an input is open is aborted at any
    // cycle of the activity
    uint32_t peak = 0, open_peak = 0;
    for (uint32_t depth : stale_depth_) peak = std::max(peak, depth);
    for (uint32_t depth : stale_open_depth_) open_peak = std::max(open_peak, depth);
    if (knobs_.stale_open && !open_peak) {
      std::printf("abort_stale: no %s read outstanding while an input is open, any cycle drawn\n",
                  stale_name(knobs_.stale_at));
      knobs_.stale_open = false;
    }
    if (knobs_.stale_open) {
      stale_depth_ = stale_open_depth_;
      peak = open_peak;
    }
    uint32_t floor = std::max<uint32_t>(1, (peak + 1) / 2);
    std::vector<uint64_t> candidates;
    for (uint64_t c = 0; c < stale_depth_.size(); c++)
      if (stale_depth_[c] >= floor) candidates.push_back(c);
    std::printf("abort_stale: first pass %llu cycles, peak %u %s reads outstanding, %zu cycles with %u or more\n",
                (unsigned long long)measured.cycles, peak, stale_name(knobs_.stale_at), candidates.size(), floor);
    if (candidates.empty()) {
      note(std::string("abort_stale: no ") + stale_name(knobs_.stale_at) + " read outstanding in the first pass");
      return finish();
    }
    uint64_t at = draw_early(candidates, rng);
    unsigned mask = (1u << n) - 1;
    if (knobs_.stale_one && n > 1) mask = 1u << (rng() % n);
    software_aborts_ = mask;

    // Second pass up to the abort
    prepare(true);
    start(true);
    if (!clock_job([&] { return cycle_ - job_start_ >= at && stale_depth(knobs_.stale_open) >= floor; }))
      return finish();
    uint32_t reads = 0, writes = 0, target = stale_depth(false);
    for (int i = 0; i < n; i++)
      for (int id = 0; id < 8; id++) {
        reads += reads_out_[i][id];
        writes += writes_out_[i][id];
      }
    std::printf("abort_stale: CTRL.ABORT written at cycle %llu of the job (drawn %llu) to %s, %u %s reads of "
                "%u reads and %u writes outstanding, read latency %u\n",
                (unsigned long long)(cycle_ - job_start_), (unsigned long long)at,
                mask == (1u << n) - 1 ? "every instance" : ("instance " + std::to_string(__builtin_ctz(mask))).c_str(),
                target, stale_name(knobs_.stale_at), reads, writes, knobs_.dram.read_latency_min);
    for (int i = 0; i < n; i++)
      if (mask >> i & 1) apbs_[i]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);

    // Abort done everywhere, then the quiet spell
    stale_abort_ = cycle_;
    for (int i = 0; i < kMaxInstances; i++) stale_[i] = StaleWatch();
    stale_watch_ = true;
    uint64_t limit = cycle_ + knobs_.idle_limit;
    while (true) {
      bool all = true;
      for (int i = 0; i < n; i++) all &= tops_[i]->irq && apbs_[i]->idle();
      if (all) break;
      if (cycle_ > limit) {
        note("abort_stale: abort done not reached on every instance within " + std::to_string(knobs_.idle_limit) +
             " cycles of the abort");
        stale_watch_ = false;
        return finish();
      }
      clock();
    }
    for (uint32_t k = 0; k < kStaleQuiet; k++) clock();
    stale_watch_ = false;
    report_stale(n);

    // The same job from fresh memory on every instance, with the abort
    // status read behind the start
    prepare(false);
    start(false);
    for (int i = 0; i < n; i++) {
      for (uint16_t addr : {QM_REG_IRQ_STATUS, QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_ERR_ADDR_LO, QM_REG_ERR_ADDR_HI})
        apbs_[i]->read(addr);
      apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
      apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    if (!wait(0)) return finish();
    for (int i = 0; i < n; i++) check_abort(i, 2);
    collect_status();
    check_results();
    return finish();
  }

  // Reads of the target class outstanding, the descriptor class only on
  // instances that do not show active yet, and with need_open none once
  // every input has ended
  uint32_t stale_depth(bool need_open) const {
    int cls = knobs_.stale_at == kStaleDesc ? 0 : knobs_.stale_at == kStaleFetch ? 1 : 2;
    uint32_t depth = 0;
    bool open = false;
    for (int i = 0; i < active() && i < kMaxInstances; i++) {
      open |= !geoms_[i]->ended();
      if (cls == 0 && wide_get(tops_[i]->sb_out, kSbActive, 1)) continue;
      depth += reads_out_[i][cls];
    }
    return need_open && !open ? 0 : depth;
  }

  // From the abort write to the end of the quiet spell, at the handshake
  // point of each cycle
  void watch_stale(const Top &top, int i) {
    StaleWatch &w = stale_[i];
    bool done = top.irq != 0;
    if (done && !w.done) {
      w.done = cycle_;
      w.drained = geoms_[i]->ended();
      w.beats_at_done = geoms_[i]->accepted;
      for (int id = 0; id < 8; id++) {
        w.reads_at_done += reads_out_[i][id];
        w.writes_at_done += writes_out_[i][id];
      }
    }
    if (wide_get(top.sb_out, kSbAbort, 1) && !w.shown) {
      w.shown = cycle_;
      w.beats_at_shown = geoms_[i]->accepted;
      w.ended_at_shown = geoms_[i]->ended();
    }
    if (top.m_axi_rvalid && !top.m_axi_rready) w.rready_low++;
    if (w.shown && !geoms_[i]->ended() && !top.s_tri_tready) w.tready_low++;
    if (!w.done) {
      if (top.m_axi_rvalid && top.m_axi_rready) {
        w.beats[top.m_axi_rid & 7]++;
        if (top.m_axi_rlast) w.bursts[top.m_axi_rid & 7]++;
      }
      if (w.shown && top.m_axi_arvalid && top.m_axi_arready) w.reads_after_shown++;
      if (w.shown && top.m_axi_awvalid && top.m_axi_awready) w.writes_after_shown++;
      return;
    }
    bool ar = top.m_axi_arvalid, aw = top.m_axi_awvalid, wv = top.m_axi_wvalid;
    if (!(ar || aw || wv)) return;
    if (ar) w.late_reads++;
    if (aw) w.late_writes++;
    if (aw && (top.m_axi_awid & 7) == 5) w.late_stores++;
    if (wv) w.late_data++;
    if (w.late_noted++ < 4) {
      char text[200];
      std::snprintf(text, sizeof text, "instance %d: %s%s%s %llu cycles after abort done, ID %u, address 0x%llx", i,
                    ar ? " ARVALID" : "", aw ? " AWVALID" : "", wv ? " WVALID" : "",
                    (unsigned long long)(cycle_ - w.done), ar ? (unsigned)(top.m_axi_arid & 7) : (unsigned)(top.m_axi_awid & 7),
                    (unsigned long long)(ar ? top.m_axi_araddr : top.m_axi_awaddr));
      note(text);
    }
  }

  void report_stale(int n) {
    int cls = knobs_.stale_at == kStaleDesc ? 0 : knobs_.stale_at == kStaleFetch ? 1 : 2;
    uint64_t stale_target = 0;
    for (int i = 0; i < n; i++) {
      const StaleWatch &w = stale_[i];
      std::string who = "instance " + std::to_string(i) + " ";
      std::printf("abort_stale: instance %d shows abort from cycle %llu, abort done %llu cycles after the write; "
                  "read bursts taken in between by ID %llu %llu %llu %llu (beats %llu %llu %llu %llu); AR %llu and "
                  "AW %llu accepted after abort shown; input beats %zu at abort shown (TLAST %s), %zu at abort "
                  "done\n",
                  i, (unsigned long long)(w.shown ? w.shown - stale_abort_ : 0),
                  (unsigned long long)(w.done ? w.done - stale_abort_ : 0), (unsigned long long)w.bursts[0],
                  (unsigned long long)w.bursts[1], (unsigned long long)w.bursts[2], (unsigned long long)w.bursts[3],
                  (unsigned long long)w.beats[0], (unsigned long long)w.beats[1], (unsigned long long)w.beats[2],
                  (unsigned long long)w.beats[3], (unsigned long long)w.reads_after_shown,
                  (unsigned long long)w.writes_after_shown, w.beats_at_shown, w.ended_at_shown ? "taken" : "not taken",
                  w.beats_at_done);
      stale_target += w.bursts[cls];
      if (!w.done) {
        note(who + "shows no abort done");
        continue;
      }
      if (!w.shown) note(who + "never shows abort on the sideband");
      if (w.reads_at_done || w.writes_at_done)
        note(who + std::to_string(w.reads_at_done) + " reads and " + std::to_string(w.writes_at_done) +
             " writes still outstanding at abort done");
      if (!w.drained) note(who + "input not drained to TLAST at abort done");
      if (w.tready_low) note(who + "s_tri_tready low in " + std::to_string(w.tready_low) + " cycles of the drain");
      if (w.rready_low) note(who + "RREADY low with RVALID in " + std::to_string(w.rready_low) + " cycles");
      if (w.late_reads || w.late_writes || w.late_data)
        note(who + "after abort done: " + std::to_string(w.late_reads) + " cycles with ARVALID, " +
             std::to_string(w.late_writes) + " with AWVALID (" + std::to_string(w.late_stores) + " of ID 5), " +
             std::to_string(w.late_data) + " with WVALID");
    }
    std::printf("cover: %llu %s read bursts answered between the abort and abort done\n",
                (unsigned long long)stale_target, stale_name(knobs_.stale_at));
    if (!stale_target) note(std::string("abort_stale: no ") + stale_name(knobs_.stale_at) + " response after the abort");
  }

  // A pass that repeats the first up to its point: the cycle at, the first
  // cycle from at with the target activity, or delay cycles after an abort
  // written at at is first shown. A probe pass lists in open the first 16
  // cycles of the abort in which a bundle shows abort and some instance has
  // not interrupted.
  bool sweep_pass(const std::vector<uint8_t> &first, uint64_t at, int target, const char *name,
                  std::vector<uint64_t> *open, uint64_t delay) {
    const int n = active();
    restart_streams();
    prepare(true);
    start(true);
    activity_.clear();
    recording_ = true;
    bool reached = clock_job([&] {
      return cycle_ - job_start_ >= at && (target == kAtAny || (current_activity() >> target & 1));
    });
    recording_ = false;

    // The models repeat the first pass, so its activities must repeat as well
    uint64_t same = 0;
    while (same < activity_.size() && same < first.size() && activity_[same] == first[same]) same++;
    if (same == activity_.size())
      std::printf("reset_sweep: %s pass repeats the activities of the first pass to cycle %llu\n", name,
                  (unsigned long long)same);
    else
      std::printf("reset_sweep: %s pass differs from the first pass from cycle %llu\n", name,
                  (unsigned long long)same);
    if (!reached || knobs_.sweep_at < kAtAbort) return reached;

    apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!clock_job([&] {
          for (int i = 0; i < n; i++)
            if (wide_get(tops_[i]->sb_out, kSbAbort, 1)) return true;
          return false;
        }))
      return false;
    for (uint64_t k = 0; k < (open ? 16 : delay); k++) {
      if (open) {
        bool aborting = false, all_irq = true;
        for (int i = 0; i < n; i++) {
          aborting |= wide_get(tops_[i]->sb_out, kSbAbort, 1) != 0;
          all_irq &= tops_[i]->irq != 0;
        }
        if (aborting && !all_irq) open->push_back(k);
      }
      clock();
    }
    return true;
  }

  // Every model draws again from its first seed
  void restart_streams() {
    for (size_t i = 0; i < tops_.size(); i++) {
      ports_[i]->reseed(stream_seed(0, i));
      shaders_[i]->reseed(stream_seed(1, i));
      geoms_[i]->reseed(stream_seed(2, i));
    }
  }

  uint64_t stream_seed(int model, size_t instance) const { return knobs_.seed * 16 + 4 * model + instance; }

  // One instance was reset: its INFO read, then abort done on the others,
  // a fresh memory image and the others started ahead of it, so that no
  // owe bit of the aborted job reaches its start
  bool restart_after_lone(int lone) {
    const int n = active();
    uint64_t release = cycle_;
    if (!clock_job([&] { return !apbs_[lone]->results.empty(); })) return false;
    std::printf("reset_sweep: rst_n high from cycle %llu, first APB access started in cycle %llu and completed in "
                "cycle %llu\n",
                (unsigned long long)release, (unsigned long long)release,
                (unsigned long long)apbs_[lone]->results.front().cycle);
    if (!clock_job([&] {
          for (int i = 0; i < n; i++)
            if (i != lone && !(tops_[i]->irq && apbs_[i]->idle())) return false;
          return apbs_[lone]->idle();
        }))
      return false;
    for (int k = 0; k < 50; k++) clock();
    for (int i = 0; i < n; i++) {
      if (i == lone) continue;
      if (!geoms_[i]->ended()) note("instance " + std::to_string(i) + " input not drained to TLAST at abort done");
      if (shaders_[i]->in_flight()) note("instance " + std::to_string(i) + " quads still at the shader at abort done");
      if (ports_[i]->writes_pending()) note("instance " + std::to_string(i) + " writes pending at abort done");
      geoms_[i]->reset();
    }
    dram_.clear();
    place_memory();
    clear_tracking();
    for (int i = 0; i < n; i++) {
      if (i == lone) continue;
      apbs_[i]->results.clear();
      apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
      apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
      apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
      apbs_[i]->write(QM_REG_DESC_LO, desc_lo());
    }
    if (!clock_job([&] {
          for (int i = 0; i < n; i++)
            if (!apbs_[i]->idle()) return false;
          return true;
        }))
      return false;
    apbs_[lone]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
    apbs_[lone]->write(QM_REG_DESC_LO, desc_lo());
    for (int i = 0; i < n; i++)
      for (const ApbResult &r : apbs_[i]->results)
        if (r.slverr && !(i == lone && r.addr == 0x0fc)) note("instance " + std::to_string(i) + " restart refused");
    job_start_ = cycle_;
    started_after_reset_ = false;
    return true;
  }

  // Clocks until done() holds, within the job's cycle limit. A job that
  // ends first ends the step.
  template <class Done>
  bool clock_job(Done done) {
    for (uint64_t k = 0; k < knobs_.max_cycles; k++) {
      if (done()) return true;
      bool ended = true;
      for (int i = 0; i < active(); i++) ended &= tops_[i]->irq && apbs_[i]->idle();
      if (ended && cycle_ > job_start_ + 16) {
        note("reset_sweep: the job ended before the step, cycle " + std::to_string(cycle_ - job_start_));
        return false;
      }
      clock();
    }
    note("reset_sweep: step not reached within " + std::to_string(knobs_.max_cycles) + " cycles");
    return false;
  }

  unsigned current_activity() const {
    unsigned bits = 0;
    for (int i = 0; i < active(); i++) {
      const Top &top = *tops_[i];
      if (!wide_get(top.sb_out, kSbActive, 1)) continue;
      if (barriers_ % 2 == 0) bits |= 1u << kAtBin;
      if (barriers_ % 2 == 1 && cuts_.size() * 2 > (size_t)barriers_) bits |= 1u << kAtPartial;
      if (i < kMaxInstances && reads_out_[i][1]) bits |= 1u << kAtFetch;
      if (i < kMaxInstances && reads_out_[i][2]) bits |= 1u << kAtLoad;
      if (i < kMaxInstances && writes_out_[i][5]) bits |= 1u << kAtStore;
      if (shaders_[i]->in_flight()) bits |= 1u << kAtShade;
    }
    return bits;
  }

  void record_activity() {
    uint64_t at = cycle_ - job_start_;
    if (activity_.size() <= at) activity_.resize(at + 1, 0);
    activity_[at] = (uint8_t)current_activity();
    if (!first_irq_ && tops_[0]->irq) first_irq_ = at;
    if (knobs_.stale_at >= 0) {
      if (stale_depth_.size() <= at) stale_depth_.resize(at + 1, 0);
      if (stale_open_depth_.size() <= at) stale_open_depth_.resize(at + 1, 0);
      stale_depth_[at] = stale_depth(false);
      stale_open_depth_[at] = stale_depth(true);
    }
  }

  // A start refused for its stale tag: ERR.TAG and IRQ_STATUS.ERROR, no
  // abort, no job done, not busy (IRQ_STATUS, STATUS and ERR from index first)
  void check_refused(int i, size_t first) {
    std::string who = "instance " + std::to_string(i) + " ";
    if (apbs_[i]->results.size() < first + 3) {
      note(who + "refusal status reads did not complete");
      return;
    }
    uint32_t irq = register_value(i, first), status = register_value(i, first + 1), err = register_value(i, first + 2);
    uint32_t busy = QM_STATUS_BUSY_MASK | QM_STATUS_ABORTING_MASK | QM_STATUS_ABORT_DONE_MASK;
    bool good = (irq & (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_DONE_MASK | QM_IRQ_STATUS_ERROR_MASK)) ==
                    QM_IRQ_STATUS_ERROR_MASK &&
                !(status & busy) && (err & QM_ERR_TAG_MASK) &&
                !(err & (QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK | QM_ERR_REMOTE_MASK));
    if (!good) {
      char text[160];
      std::snprintf(text, sizeof text, "after a start under a stale tag: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x", irq,
                    status, err);
      note(who + text);
    }
  }

  // Instance 0 reports the DECERR of its descriptor read, the others a
  // remote abort. Every one shows abort done and no job done.
  void check_abort_late(int i) {
    std::string who = "instance " + std::to_string(i) + " ";
    if (apbs_[i]->results.size() < 6) {
      note(who + "abort status reads did not complete");
      return;
    }
    uint32_t irq = register_value(i, 0), status = register_value(i, 1), err = register_value(i, 2);
    uint32_t info = register_value(i, 3);
    uint64_t addr = register_value(i, 4) | ((uint64_t)(register_value(i, 5) & 0xff) << 32);
    char text[200];
    std::snprintf(text, sizeof text, "after the abort: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, ERR_INFO 0x%x, address 0x%llx",
                  irq, status, err, info, (unsigned long long)addr);
    bool good = (irq & (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_DONE_MASK)) == QM_IRQ_STATUS_ABORT_MASK &&
                status == QM_STATUS_ABORT_DONE_MASK && !(err & (QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK));
    if (i == 0)
      good &= (err & (QM_ERR_AXI_MASK | QM_ERR_REMOTE_MASK)) == QM_ERR_AXI_MASK && (info & QM_ERR_INFO_VALID_MASK) &&
              ((info & QM_ERR_INFO_RESP_MASK) >> QM_ERR_INFO_RESP_SHIFT) == 3 && (info & QM_ERR_INFO_CLASS_MASK) == 0 &&
              addr >= placed_.desc_addr && addr < placed_.desc_addr + 384;
    else
      good &= (err & (QM_ERR_AXI_MASK | QM_ERR_REMOTE_MASK)) == QM_ERR_REMOTE_MASK && !(info & QM_ERR_INFO_VALID_MASK);
    if (!good) note(who + text);
  }

  // Clocks until done() holds, or fails after the idle limit
  template <class Done>
  bool clock_until(Done done) {
    for (uint64_t k = 0; k < knobs_.idle_limit; k++) {
      if (done()) return true;
      clock();
    }
    note("abort_start: step not reached within " + std::to_string(knobs_.idle_limit) + " cycles");
    return false;
  }

  // IRQ_STATUS, STATUS and ERR read once both instances interrupted
  void check_abort_start(int i, bool late) {
    std::string who = "instance " + std::to_string(i) + " ";
    const std::deque<ApbResult> &r = apbs_[i]->results;
    if (r.size() < 3) {
      note(who + "abort status reads did not complete");
      return;
    }
    uint32_t irq = r[0].data, status = r[1].data, err = r[2].data;
    char text[160];
    std::snprintf(text, sizeof text, "after the abort: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x", irq, status, err);
    bool good = (irq & (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_DONE_MASK)) == QM_IRQ_STATUS_ABORT_MASK &&
                status == QM_STATUS_ABORT_DONE_MASK && !(err & (QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK));
    good &= late ? (err & QM_ERR_REMOTE_MASK) != 0 : (err & QM_ERR_REMOTE_MASK) == 0;
    if (!good) note(who + text);
  }

  struct Snapshot {
    DecodedLists lists;
    std::vector<uint8_t> prims;
  };

  int active() const { return std::min<int>(job_.desc.insts, (int)tops_.size()); }

  // DESC_LO: address bits 31:7, the tag and the instance count
  uint32_t desc_lo() const {
    return ((uint32_t)placed_.desc_addr & QM_DESC_LO_ADDR_MASK) | ((uint32_t)job_.desc.insts << QM_DESC_LO_INSTS_SHIFT) |
           (tag_ << QM_DESC_LO_TAG_SHIFT);
  }

  void note(const std::string &what) {
    if (errors.size() < 100) errors.push_back(what);
  }

  // ---------------------------------------------------------------------------
  // One clock for every instance
  // ---------------------------------------------------------------------------
  void clock() {
    for (size_t i = 0; i < tops_.size(); i++) {
      Top &top = *tops_[i];
      ports_[i]->drive(top, cycle_);
      shaders_[i]->drive(top, cycle_);
      geoms_[i]->drive(top, cycle_);
      if (before_apb) before_apb(top, (int)i, cycle_);
      apbs_[i]->drive(top, cycle_);
    }
    // A bundle whose rst_n has just fallen still holds its flops here, and
    // the others take it mixed in this edge alone
    uint32_t mixed[kMaxInstances][kSbWords] = {};
    unsigned mixing = 0;
    for (size_t k = 0; k < tops_.size() && k < kMaxInstances; k++) {
      bool low = !tops_[k]->rst_n;
      if (knobs_.sb_mix != kMixNone && low && !rst_low_[k]) {
        mixing |= 1u << k;
        for (int b = 0; b < kSbWidth; b += 32)
          wide_set(mixed[k], b, std::min(32, kSbWidth - b), wide_get(tops_[k]->sb_out, b, std::min(32, kSbWidth - b)));
        sb_mix_apply(mixed[k], knobs_.sb_mix);
        mixed_captures_++;
      }
      rst_low_[k] = low;
    }
    for (Top *top : tops_) {
      for (int w = 0; w < 10; w++) top->sb_in[w] = 0;
      for (size_t k = 0; k < tops_.size(); k++) {
        if (!(mixing >> k & 1) || top == tops_[k]) {
          copy_sideband(*top, *tops_[k], (int)k);
          continue;
        }
        for (int b = 0; b < kSbWidth; b += 32)
          wide_set(top->sb_in, kSbWidth * (int)k + b, std::min(32, kSbWidth - b),
                   wide_get(mixed[k], b, std::min(32, kSbWidth - b)));
      }
      top->clk = 0;
      top->eval();
    }
    for (size_t i = 0; i < tops_.size(); i++) {
      Top &top = *tops_[i];
      check_quiet(top, (int)i);
      ports_[i]->sample(top);
      shaders_[i]->sample(top);
      geoms_[i]->sample(top);
      apbs_[i]->sample(top);
      if (on_sample) on_sample(top, (int)i, cycle_);
      if ((int)i < active() && (int)i < kMaxInstances) sample_window(top, (int)i);
      if (stale_watch_ && (int)i < kMaxInstances) watch_stale(top, (int)i);
      if (top.m_axi_awvalid && top.m_axi_awready && (top.m_axi_awid & 15) == 4 && (int)i < active()) {
        uint64_t rec = job_.desc.inst[i].rec_base;
        if (top.m_axi_awaddr >= rec && top.m_axi_awaddr < rec + (2ull << 20)) measured.record_writes++;
      }
      if ((int)i < kMaxInstances) count_traffic(top, traffic[i]);
      if ((top.s_tri_tvalid && top.s_tri_tready) || (top.m_quad_tvalid && top.m_quad_tready) ||
          (top.s_ret_tvalid && top.s_ret_tready) || (top.m_axi_rvalid && top.m_axi_rready) ||
          (top.m_axi_wvalid && top.m_axi_wready) || (top.m_axi_bvalid && top.m_axi_bready))
        last_progress_ = cycle_;
    }
    check_write_under_read();
    for (Top *top : tops_) {
      top->clk = 1;
      top->eval();
    }
    for (uint64_t &quiet : quiet_cycles_)
      if (quiet > 0) quiet--;
    if (recording_) record_activity();
    check_window();
    watch_sideband();
    cycle_++;
  }

  // AXI leaves a read and a later write of another ID unordered, so memory
  // can take the write first. No AW handshake may therefore name a line that
  // a read of any port, taken in an earlier cycle, has not answered in full.
  void check_write_under_read() {
    for (size_t i = 0; i < ports_.size(); i++) {
      for (const auto &write : ports_[i]->new_write_lines) {
        for (size_t k = 0; k < ports_.size(); k++) {
          uint8_t id = 0;
          uint64_t since = 0;
          if (!ports_[k]->read_under(write.first, &id, &since)) continue;
          char text[200];
          std::snprintf(text, sizeof text,
                        "instance %zu wrote line %010llx (ID %u) in cycle %llu under a read of instance %zu "
                        "(ID %u) taken in cycle %llu",
                        i, (unsigned long long)(write.first << 5), write.second, (unsigned long long)cycle_, k,
                        id, (unsigned long long)since);
          note(text);
        }
      }
    }
  }

  // Surface of a tile store or load from its address
  void count_traffic(const Top &top, Traffic &t) {
    const JobDesc &d = job_.desc;
    uint64_t tile_bytes = d.format == kFormatRgba8 ? 16384 : 32768;
    uint64_t tiles = 256ull * (((d.height + 31) / 32) - 1) + (d.width + 31) / 32;
    if (top.m_axi_arvalid && top.m_axi_arready) {
      uint64_t addr = top.m_axi_araddr, beats = (top.m_axi_arlen & 3) + 1;
      unsigned id = top.m_axi_arid & 7;
      t.read_beats[id] += beats;
      uint64_t tile = ~0ull;
      if (id == 2 && addr >= d.samp_addr && addr < d.samp_addr + tiles * tile_bytes) {
        t.load_samples += beats;
        tile = (addr - d.samp_addr) / tile_bytes;
      } else if (id == 2 && addr >= d.zs_addr && addr < d.zs_addr + tiles * 16384) {
        t.load_zs += beats;
        tile = (addr - d.zs_addr) / 16384;
      }
      if (tile != ~0ull && order_index(tile) >= 4096) t.far_loads++;
    }
    if (top.m_axi_awvalid && top.m_axi_awready) {
      uint64_t addr = top.m_axi_awaddr, beats = (top.m_axi_awlen & 3) + 1;
      unsigned id = top.m_axi_awid & 7;
      t.write_beats[id] += beats;
      if (id == 5 && addr >= d.samp_addr && addr < d.samp_addr + tiles * tile_bytes)
        t.store_samples += beats;
      else if (id == 5 && addr >= d.zs_addr && addr < d.zs_addr + tiles * 16384)
        t.store_zs += beats;
      else if (id == 5)
        t.store_resolved += beats;
    }
  }

  // Position of tile t = 256 ty + tx in its owner's order
  uint64_t order_index(uint64_t tile) const {
    uint64_t tx = tile & 255, ty = tile >> 8;
    switch (active()) {
      case 4:  return 128 * (ty / 2) + tx / 2;
      case 2:  return 128 * ty + tx / 2;
      default: return tile;
    }
  }

  // In reset and in cycles R to R + 2 (R the first with rst_n high), no
  // ready, no valid, no interrupt and a zero sideband bundle
  void check_quiet(const Top &top, int instance) {
    if (instance < kMaxInstances) {
      track_outstanding(top, instance);
      check_unstarted(top, instance);
    }
    if (instance >= kMaxInstances || !quiet_cycles_[instance]) return;
    bool bundle = false;
    for (int b = 0; b < kSbWidth; b++) bundle |= wide_get(top.sb_out, b, 1) != 0;
    if (top.s_tri_tready || top.s_ret_tready || top.m_quad_tvalid || top.m_axi_arvalid || top.m_axi_awvalid ||
        top.m_axi_wvalid || top.pready || top.irq || bundle)
      note("instance " + std::to_string(instance) + " not quiet in reset, cycle " + std::to_string(cycle_));
    if (knobs_.sweep_at < 0) return;

    // The sweep also holds the AXI readies to the rule for every ready
    // output, and counts any handshake the models would see
    std::string what;
    if (top.m_axi_rready) what += " rready";
    if (top.m_axi_bready) what += " bready";
    if (top.s_tri_tvalid && top.s_tri_tready) what += " triangle";
    if (top.m_quad_tvalid && top.m_quad_tready) what += " dispatch";
    if (top.s_ret_tvalid && top.s_ret_tready) what += " return";
    if (top.m_axi_arvalid && top.m_axi_arready) what += " AR";
    if (top.m_axi_awvalid && top.m_axi_awready) what += " AW";
    if (top.m_axi_wvalid && top.m_axi_wready) what += " W";
    if (top.m_axi_rvalid && top.m_axi_rready) what += " R";
    if (top.m_axi_bvalid && top.m_axi_bready) what += " B";
    if (top.psel && top.penable && top.pready) what += " APB";
    if (!what.empty() && quiet_noted_[instance]++ < 4)
      note("instance " + std::to_string(instance) + " in reset or in cycles R to R + 2 with" + what +
           ", cycle " + std::to_string(cycle_));
  }

  // From reset to the first write of DESC_LO no job is active (section 11.2),
  // so no AXI address or data valid, no quad dispatched and no triangle beat
  // taken (section 2.3)
  void check_unstarted(const Top &top, int i) {
    if (!top.rst_n) {
      unstarted_[i] = true;
      return;
    }
    if (!unstarted_[i]) return;
    std::string what;
    if (top.m_axi_arvalid) what += " m_axi_arvalid";
    if (top.m_axi_awvalid) what += " m_axi_awvalid";
    if (top.m_axi_wvalid) what += " m_axi_wvalid";
    if (top.m_quad_tvalid) what += " m_quad_tvalid";
    if (top.s_tri_tready) what += " s_tri_tready";
    if (!what.empty() && unstarted_noted_[i]++ < 4)
      note("instance " + std::to_string(i) + " asserted" + what + " after reset before its first job start, cycle " +
           std::to_string(cycle_));
    if (top.psel && top.penable && top.pready && top.pwrite && top.paddr == QM_REG_DESC_LO) unstarted_[i] = false;
  }

  // Bursts outstanding by traffic class, from the handshakes
  void track_outstanding(const Top &top, int i) {
    if (top.m_axi_arvalid && top.m_axi_arready) reads_out_[i][top.m_axi_arid & 7]++;
    if (top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rlast && reads_out_[i][top.m_axi_rid & 7])
      reads_out_[i][top.m_axi_rid & 7]--;
    if (top.m_axi_awvalid && top.m_axi_awready) writes_out_[i][top.m_axi_awid & 7]++;
    if (top.m_axi_bvalid && top.m_axi_bready && writes_out_[i][top.m_axi_bid & 7])
      writes_out_[i][top.m_axi_bid & 7]--;
  }

  void apply_reset(int cycles) {
    for (Top *top : tops_) top->rst_n = 0;
    for (size_t i = 0; i < tops_.size() && i < kMaxInstances; i++) {
      quiet_cycles_[i] = (uint64_t)cycles + 3;
      std::fill(reads_out_[i], reads_out_[i] + 8, 0u);
      std::fill(writes_out_[i], writes_out_[i] + 8, 0u);
    }
    for (size_t i = 0; i < tops_.size(); i++) {
      ports_[i]->reset();
      shaders_[i]->reset();
      geoms_[i]->reset();
      apbs_[i]->reset();
    }
    for (int k = 0; k < cycles; k++) clock();
    for (Top *top : tops_) top->rst_n = 1;
    for (int k = 0; k < 3; k++) clock();
  }

  // ---------------------------------------------------------------------------
  // Window limit of every instance
  // ---------------------------------------------------------------------------
  // Bundles that instance i takes at the coming edge, the mixed capture of a
  // reset included. A DESC_LO write while the instance shows neither active
  // nor abort starts a job, and one while it shows either is refused.
  void sample_window(const Top &top, int i) {
    WindowCheck &check = window_[i];
    if (!top.rst_n) {
      check.reset();
      return;
    }
    int n = active();
    SbSample bundles[kMaxInstances];
    unsigned in_reset = 0;
    for (int k = 0; k < n; k++) {
      int base = kSbWidth * k;
      SbSample &b = bundles[k];
      b.active = wide_get(top.sb_in, base + kSbActive, 1) != 0;
      b.ended = wide_get(top.sb_in, base + kSbEnded, 1) != 0;
      b.frozen = wide_get(top.sb_in, base + kSbFrozen, 1) != 0;
      b.phase = (uint32_t)wide_get(top.sb_in, base + kSbPhase, 2);
      b.cutp = (uint32_t)wide_get(top.sb_in, base + kSbCutp, 32);
      b.winp = (uint32_t)wide_get(top.sb_in, base + kSbWinp, 32);
      if (!tops_[k]->rst_n) in_reset |= 1u << k;
    }
    bool busy = bundles[i].active || wide_get(top.sb_in, kSbWidth * i + kSbAbort, 1);
    if (top.psel && top.penable && top.pready && top.pwrite && top.paddr == QM_REG_DESC_LO && !busy) check.start();
    check.sample(cycle_, bundles, n, job_.desc.window, in_reset);
  }

  // A change of cutp across the edge is the triangle accepted in the cycle
  // before this one
  void check_window() {
    for (int i = 0; i < active() && i < kMaxInstances; i++) {
      if (!tops_[i]->rst_n) continue;
      std::string failure = window_[i].accepted(cycle_, (uint32_t)wide_get(tops_[i]->sb_out, kSbCutp, 32));
      if (!failure.empty()) note("instance " + std::to_string(i) + " " + failure);
    }
  }

  // ---------------------------------------------------------------------------
  // Sideband: cuts and barriers
  // ---------------------------------------------------------------------------
  void watch_sideband() {
    int n = active();
    bool all_frozen = n > 0, all_active = n > 0, all_ended = n > 0, same_phase = true, any_stop = false;
    uint32_t cut = 0;
    uint64_t phase0 = wide_get(tops_[0]->sb_out, kSbPhase, 2);
    uint64_t high_winp = 0;

    // Phases are compared with the first bundle that shows active, because
    // an instance in reset shows phase 0 without active (9.6 property 1)
    int shown_first = -1;
    for (int i = 0; i < n && shown_first < 0; i++)
      if (wide_get(tops_[i]->sb_out, kSbActive, 1)) shown_first = i;
    uint64_t phase_shown = shown_first < 0 ? 0 : wide_get(tops_[shown_first]->sb_out, kSbPhase, 2);

    // An abort, a reset or a job end drops active or shows abort, and each
    // may clear a stop (9.6 property 5)
    for (int i = 0; i < n; i++)
      if (wide_get(tops_[i]->sb_out, kSbAbort, 1) || !wide_get(tops_[i]->sb_out, kSbActive, 1)) stop_free_ = cycle_;
    int rises = 0, ended = 0;
    for (int i = 0; i < n; i++) ended += wide_get(tops_[i]->sb_out, kSbEnded, 1) != 0;

    for (int i = 0; i < n; i++) {
      const Top &top = *tops_[i];
      bool shows_active = wide_get(top.sb_out, kSbActive, 1) != 0;
      uint64_t phase = wide_get(top.sb_out, kSbPhase, 2);
      all_active &= shows_active;
      all_frozen &= wide_get(top.sb_out, kSbFrozen, 1) != 0;
      all_ended &= wide_get(top.sb_out, kSbEnded, 1) != 0;
      any_stop |= wide_get(top.sb_out, kSbStop, 1) != 0;
      cut = std::max<uint32_t>(cut, (uint32_t)wide_get(top.sb_out, kSbCutp, 32));
      same_phase &= phase == phase0;
      if (shows_active && ((phase - phase_shown) & 3) == 2)
        note("phase counters two apart, cycle " + std::to_string(cycle_));
      if (!wide_get(top.sb_out, kSbEnded, 1))
        high_winp = std::max<uint64_t>(high_winp, wide_get(top.sb_out, kSbWinp, 32));

      // Stop rises only while binning, that is with an even phase
      bool stop = wide_get(top.sb_out, kSbStop, 1) != 0;
      if (stop && !stop_seen_[i] && (phase & 1))
        note("instance " + std::to_string(i) + " raised stop outside binning, cycle " + std::to_string(cycle_));
      if (stop && !stop_seen_[i]) {
        rises++;
        measured.stops_by_ended += ended > (wide_get(top.sb_out, kSbEnded, 1) ? 1 : 0);
      }

      // Stop falls only at the release after a barrier, or with an abort
      if (!stop && stop_seen_[i] && cycle_ > barrier_reached_ + kStopFallSlack &&
          cycle_ > stop_free_ + kStopFallSlack && !stop_fall_noted_[i]++)
        note("instance " + std::to_string(i) + " dropped stop away from a barrier and an abort, cycle " +
             std::to_string(cycle_));
      stop_seen_[i] = stop;

      // Progress never falls within a job
      uint32_t winp = (uint32_t)wide_get(top.sb_out, kSbWinp, 32);
      if (shows_active && winp_seen_[i] && winp < winp_seen_[i] && !winp_fall_noted_[i]++)
        note("instance " + std::to_string(i) + " winp fell from " + std::to_string(winp_seen_[i]) + " to " +
             std::to_string(winp) + ", cycle " + std::to_string(cycle_));
      winp_seen_[i] = shows_active ? winp : 0;
      // winp is at least cutp. A winp one cycle behind cutp is counted and
      // printed, because the lag only lowers the other instances' limits.
      uint32_t own_cutp = (uint32_t)wide_get(top.sb_out, kSbCutp, 32);
      if (shows_active && winp < own_cutp) measured.winp_lags++;
      if (shows_active && was_active_[i] && winp < cutp_before_[i] && !winp_low_noted_[i]++)
        note("instance " + std::to_string(i) + " winp " + std::to_string(winp) + " below the cutp " +
             std::to_string(cutp_before_[i]) + " of the cycle before, cycle " + std::to_string(cycle_));
      was_active_[i] = shows_active;
      cutp_before_[i] = own_cutp;
    }
    measured.stop_rises += rises;

    // Abort at job start: the late instance never starts. The values seen
    // here are those of the next cycle.
    if (watch_late_ >= 0) {
      const Top &late = *tops_[watch_late_];
      bool shown = wide_get(tops_[0]->sb_out, kSbAbort, 1) != 0;
      if (shown && !measured.abort_rise) {
        measured.abort_rise = cycle_ + 1;
        late_active_ = wide_get(late.sb_out, kSbActive, 1) != 0;
      }
      if (!shown && measured.abort_rise && !abort_fall_) abort_fall_ = cycle_ + 1;
      if ((wide_get(late.sb_out, kSbActive, 1) || wide_get(late.sb_out, kSbPhase, 2)) && !late_started_noted_++)
        note("instance " + std::to_string(watch_late_) + " shows active or a phase before the restart, cycle " +
             std::to_string(cycle_ + 1));
    }
    if (n > 1 && rises == n) measured.joint_stops++;

    // One cut per binning phase, in the first cycle that every bundle shows
    // frozen with a stop present. All frozen without a stop is the final
    // barrier, and frozen seen again later in the phase is not a new cut.
    bool binning = barriers_ % 2 == 0 && (int)cuts_.size() == barriers_ / 2;
    if (all_active && all_frozen && any_stop && binning) {
      cuts_.push_back(cut);
      if (high_winp > cut) measured.cuts_past_marker++;
    }

    if (all_active && same_phase && phase0 != barrier_phase_) {
      barrier_phase_ = phase0;
      barrier_reached_ = cycle_;
      for (auto &port : ports_) port->new_phase();
      // An end-of-binning barrier is partial with a stop present and an
      // instance still binning. Otherwise the render is final, and a cut
      // taken in the phase makes no epoch.
      if (barriers_++ % 2 == 0) {
        snapshot();
        int epoch = (barriers_ - 1) / 2;
        bool partial = any_stop && !all_ended;
        if (!partial && (int)cuts_.size() == epoch + 1) cuts_.pop_back();
      }
    }
  }

  void snapshot() {
    std::vector<Snapshot> epoch;
    for (int b = 0; b < active(); b++) {
      Snapshot s;
      s.lists = decode_lists(dram_, job_.desc, b);
      measured.chained_lists += s.lists.chained;
      measured.straddles += s.lists.straddles;
      measured.longest_chain = std::max<uint64_t>(measured.longest_chain, s.lists.longest);
      measured.touched_tiles += s.lists.lists.size();
      s.prims.resize(128ull * job_.desc.inst[b].prim_blocks);
      dram_.read(job_.desc.inst[b].prim_base, s.prims.data(), s.prims.size());
      epoch.push_back(std::move(s));
    }
    snapshots_.push_back(std::move(epoch));
  }

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  // Memory image, tracking state and, when asked, a reset of every instance
  void prepare(bool with_reset, unsigned drained = ~0u) {
    if (with_reset) dram_.clear();
    place_memory();
    if (with_reset && knobs_.abort_resp) {
      error_range();
      dram_.errors.push_back({error_lo_, error_hi_, knobs_.abort_resp, knobs_.abort_class < 4,
                              knobs_.abort_class >= 4, 0});

      // The render fetch reads the same records first, so only the re-miss
      // reads (ID 3) see the error
      if (knobs_.abort_class == 3) dram_.errors.back().id = 3;
    }
    // The restart after an abort must not be aborted again
    if (with_reset) abort_sent_ = false;
    clear_tracking();

    if (with_reset) {
      apply_reset(8);
    } else {
      for (int i = 0; i < active(); i++) {
        if (!(drained >> i & 1)) continue;
        if (!geoms_[i]->ended()) note("instance " + std::to_string(i) + " input not drained to TLAST at abort done");
        geoms_[i]->reset();
        apbs_[i]->results.clear();
      }
    }
  }

  // Job image in memory and the ports' rewrite ranges
  void place_memory() {
    if (knobs_.load_random && (job_.desc.flags & (kFlagColorLoad | kFlagZsLoad)) &&
        job_.load_color.empty() && job_.load_zs.empty())
      random_loads(job_, knobs_.seed);
    placed_ = place_job(dram_, job_, knobs_.layout, knobs_.seed);
    for (auto &port : ports_) {
      port->rewrite_ok.clear();
      for (int i = 0; i < active(); i++)
        port->rewrite_ok.push_back({job_.desc.inst[i].rec_base, job_.desc.inst[i].rec_base + (2ull << 20)});
      port->new_phase();
    }
  }

  void clear_tracking() {
    cuts_.clear();
    snapshots_.clear();
    barriers_ = 0;
    barrier_phase_ = 0;
    for (int i = 0; i < kMaxInstances; i++) {
      stop_seen_[i] = false;
      winp_seen_[i] = 0;
      was_active_[i] = false;
    }
  }

  // Bursts of instance 0 that fail, by traffic class
  void error_range() {
    const JobDesc &d = job_.desc;
    const InstanceDesc &own = d.inst[0];
    int tiles_x = (d.width + 31) / 32, tiles_y = (d.height + 31) / 32;
    uint64_t tile_span = 256ull * (tiles_y - 1) + tiles_x;
    switch (knobs_.abort_class) {
      case 0:  error_lo_ = own.ring_addr; error_hi_ = own.ring_addr + 4ull * own.ring_size; break;
      case 1:  error_lo_ = own.prim_base; error_hi_ = own.prim_base + 128ull * own.prim_blocks; break;
      case 2:  error_lo_ = d.samp_addr; error_hi_ = d.samp_addr + tile_span * placed_.tile_bytes; break;
      case 3:  error_lo_ = own.rec_base; error_hi_ = own.rec_base + (2ull << 20); break;
      case 5:  error_lo_ = d.color_addr; error_hi_ = d.color_addr + (uint64_t)d.pitch * d.height; break;
      default: error_lo_ = placed_.pool_base[0]; error_hi_ = error_lo_ + 128ull * knobs_.layout.ring_size; break;
    }
  }

  // After a reset the first access comes in the first cycle it may. The
  // descriptors of the instances in held are written later by the test.
  void start(bool after_reset, unsigned held = 0) {
    for (int i = 0; i < active(); i++) {
      apbs_[i]->results.clear();
      if (after_reset) {
        apbs_[i]->read(QM_REG_INFO);
        apbs_[i]->read(0x0fc);
        apbs_[i]->write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
      }
      if (held >> i & 1) continue;
      apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(placed_.desc_addr >> 32));
      apbs_[i]->write(QM_REG_DESC_LO, desc_lo());
    }
    started_after_reset_ = after_reset;
    job_start_ = cycle_;
  }

  // Runs until every instance interrupts with its register accesses done,
  // or until the mid-traffic reset
  bool wait(uint64_t reset_after) {
    last_progress_ = cycle_;
    while (true) {
      clock();
      if (knobs_.abort_full && !abort_sent_ && shaders_[0]->in_flight() >= 256 && shaders_[0]->returned > 0) {
        apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
        abort_sent_ = true;
        measured.abort_cycle = cycle_ - job_start_;
        measured.abort_returned = shaders_[0]->returned;
      }
      bool all_irq = true;
      for (int i = 0; i < active(); i++)
        all_irq &= tops_[i]->irq != 0 && apbs_[i]->idle() && cycle_ > apbs_[i]->last_done + 2;
      if (all_irq) break;
      if (reset_after && cycle_ - job_start_ >= reset_after) {
        bool writing = false;
        for (auto &port : ports_) writing |= port->writes_pending() > 0;
        if (writing) {
          apply_reset(5);
          reset_in_traffic_ = true;
          return true;
        }
      }
      if ((cycle_ - job_start_) % 1000000 == 0) progress();
      if (cycle_ - job_start_ > knobs_.max_cycles) {
        note("job did not finish within " + std::to_string(knobs_.max_cycles) + " cycles");
        return false;
      }
      if (cycle_ - last_progress_ > knobs_.idle_limit) {
        note("no handshake for " + std::to_string(knobs_.idle_limit) + " cycles, cycle " + std::to_string(cycle_));
        for (int i = 0; i < active(); i++) {
          const Top &top = *tops_[i];
          char text[200];
          std::snprintf(text, sizeof text,
                        "instance %d: phase %u stop %u frozen %u ended %u active %u cutp %u, %zu beats taken, "
                        "%zu quads at the shader, %llu writes pending",
                        i, (unsigned)wide_get(top.sb_out, kSbPhase, 2), (unsigned)wide_get(top.sb_out, kSbStop, 1),
                        (unsigned)wide_get(top.sb_out, kSbFrozen, 1), (unsigned)wide_get(top.sb_out, kSbEnded, 1),
                        (unsigned)wide_get(top.sb_out, kSbActive, 1), (unsigned)wide_get(top.sb_out, kSbCutp, 32),
                        geoms_[i]->accepted, shaders_[i]->in_flight(),
                        (unsigned long long)ports_[i]->writes_pending());
          note(text);
        }
        return false;
      }
    }
    measured.cycles = cycle_ - job_start_;
    if (started_after_reset_)
      for (int i = 0; i < active(); i++) check_start(i);
    return true;
  }

  // One line per instance on long runs, so a run stopped by its time limit
  // still shows how far it got
  void progress() {
    std::printf("cycle %llu, %zu cuts\n", (unsigned long long)(cycle_ - job_start_), cuts_.size());
    for (int i = 0; i < active(); i++) {
      const Top &top = *tops_[i];
      std::printf("  instance %d: phase %u stop %u ended %u cutp %u, %zu beats taken, %llu quads returned\n", i,
                  (unsigned)wide_get(top.sb_out, kSbPhase, 2), (unsigned)wide_get(top.sb_out, kSbStop, 1),
                  (unsigned)wide_get(top.sb_out, kSbEnded, 1), (unsigned)wide_get(top.sb_out, kSbCutp, 32),
                  geoms_[i]->accepted, (unsigned long long)shaders_[i]->returned);
      print_traffic(i);
    }
  }

  void print_traffic(int i) {
    const Traffic &t = traffic[i];
    std::printf("    read beats: control %llu, fetch %llu, load %llu (samples %llu, D24S8 %llu), re-miss %llu\n",
                (unsigned long long)t.read_beats[0], (unsigned long long)t.read_beats[1],
                (unsigned long long)t.read_beats[2], (unsigned long long)t.load_samples,
                (unsigned long long)t.load_zs, (unsigned long long)t.read_beats[3]);
    std::printf("    write beats: bin %llu, store %llu (resolved %llu, samples %llu, D24S8 %llu)\n",
                (unsigned long long)t.write_beats[4], (unsigned long long)t.write_beats[5],
                (unsigned long long)t.store_resolved, (unsigned long long)t.store_samples,
                (unsigned long long)t.store_zs);
  }

  // Status, errors and interrupt clear
  void collect_status() {
    for (int i = 0; i < active(); i++) {
      apbs_[i]->results.clear();
      for (uint16_t addr : {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_ERR_ADDR_LO,
                            QM_REG_ERR_ADDR_HI})
        apbs_[i]->read(addr);
      apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
      apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    for (int k = 0; k < 40; k++) clock();
    for (int i = 0; i < active(); i++) {
      if (tops_[i]->irq) note("instance " + std::to_string(i) + " irq still high after IRQ_CLEAR");
      check_status(i);
    }
  }

  uint32_t register_value(int instance, size_t index) {
    const std::deque<ApbResult> &r = apbs_[instance]->results;
    return index < r.size() ? r[index].data : 0xdeadbeefu;
  }

  void check_start(int i) {
    const std::deque<ApbResult> &r = apbs_[i]->results;
    std::string who = "instance " + std::to_string(i) + " ";
    if (r.size() < 5) {
      note(who + "start accesses did not complete");
      return;
    }
    if (r[0].data != (QM_INFO_RESET | (uint32_t)i) || r[0].slverr) note(who + "INFO reads " + std::to_string(r[0].data));
    if (!r[1].slverr || r[1].data) note(who + "unmapped offset without PSLVERR or with data");
    for (size_t k = 2; k < 5; k++)
      if (r[k].slverr) note(who + "PSLVERR on a start write");
  }

  // Abort of the first run, read after the restart (IRQ_STATUS, ERR,
  // ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI from index first)
  void check_abort(int i, size_t first) {
    std::string who = "instance " + std::to_string(i) + " ";
    if (apbs_[i]->results.size() < first + 5) {
      note(who + "abort status reads did not complete");
      return;
    }
    uint32_t irq = register_value(i, first), err = register_value(i, first + 1), info = register_value(i, first + 2);
    uint64_t addr = register_value(i, first + 3) | ((uint64_t)(register_value(i, first + 4) & 0xff) << 32);
    for (size_t k = 0; k < first; k++)
      if (apbs_[i]->results[k].slverr) note(who + "restart refused");
    if (!(irq & QM_IRQ_STATUS_ABORT_MASK)) note(who + "abort not reported");
    if (!(software_aborts_ >> i & 1)) {
      if (!(err & QM_ERR_REMOTE_MASK)) note(who + "ERR.REMOTE not set by the abort of another instance");
      if (err & QM_ERR_AXI_MASK) note(who + "ERR.AXI set without an error response on its port");
      return;
    }
    if (err & QM_ERR_REFUSED_MASK) note(who + "job start refused after abort done");
    if (!knobs_.abort_resp) {
      if (err & (QM_ERR_AXI_MASK | QM_ERR_OOM_MASK)) note(who + "AXI or OOM error after a software abort");
      return;
    }
    char text[200];
    std::snprintf(text, sizeof text,
                  "AXI error capture wrong: ERR 0x%x, ERR_INFO 0x%x, address 0x%llx, expected class %d, "
                  "response %d, address in 0x%llx to 0x%llx",
                  err, info, (unsigned long long)addr, knobs_.abort_class, knobs_.abort_resp,
                  (unsigned long long)error_lo_, (unsigned long long)error_hi_);
    if (!(err & QM_ERR_AXI_MASK) || !(info & QM_ERR_INFO_VALID_MASK) ||
        ((info & QM_ERR_INFO_RESP_MASK) >> QM_ERR_INFO_RESP_SHIFT) != knobs_.abort_resp ||
        (int)(info & QM_ERR_INFO_CLASS_MASK) != knobs_.abort_class || addr < error_lo_ || addr >= error_hi_)
      note(who + text);
  }

  // Expected error bits from the model and the injected faults
  void check_status(int i) {
    std::string who = "instance " + std::to_string(i) + " ";
    if (apbs_[i]->results.size() < 6) {
      note(who + "status reads did not complete");
      return;
    }
    uint32_t irq = register_value(i, 0), status = register_value(i, 1), err = register_value(i, 2);
    if (status & QM_STATUS_BUSY_MASK) note(who + "BUSY after the interrupt");
    if (!(irq & QM_IRQ_STATUS_DONE_MASK)) note(who + "DONE not set");
    const ErrorCounts &e = plain_errors_[i];
    bool drop = e.seq_drops + e.state_drops > 0;
    if (((err & QM_ERR_DROP_MASK) != 0) != drop) note(who + "ERR.DROP disagrees with the model");
    if (drop && ((err & QM_ERR_DROP_CAUSE_MASK) >> QM_ERR_DROP_CAUSE_SHIFT) != e.last_drop_cause)
      note(who + "ERR.DROP_CAUSE disagrees with the model");
    if (((err & QM_ERR_STRAY_MASK) != 0) != (shaders_[i]->bad_tags_sent > 0)) note(who + "ERR.STRAY wrong");
    bool discard = (err & QM_ERR_DISCARD_MASK) != 0;
    if ((e.bad_discard_passing && !discard) || (!e.bad_discard_quads && discard))
      note(who + "ERR.DISCARD disagrees with the model");
    if (err & (QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REFUSED_MASK | QM_ERR_REMOTE_MASK))
      note(who + "unexpected ERR " + std::to_string(err));
  }

  void collect_component_errors() {
    if (components_collected_) return;
    components_collected_ = true;
    for (auto &port : ports_)
      for (const std::string &e : port->errors) note("AXI " + e);
    for (auto &shader : shaders_)
      for (const std::string &e : shader->errors) note("quad " + e);
    for (auto &geom : geoms_)
      for (const std::string &e : geom->errors) note("input " + e);
  }

  void check_results() {
    collect_component_errors();

    Job final_job = job_;
    final_job.cuts = cuts_;
    RefModel model(final_job);
    model.run();
    measured.model_cover = model.cover();
    for (int i = 0; i < active(); i++) {
      const EventCounts &e = model.events(i);
      measured.model_culls[0] += e.culled_area;
      measured.model_culls[1] += e.culled_facing;
      measured.model_culls[2] += e.culled_guard;
      measured.model_culls[3] += e.culled_scissor;
    }

    if ((int)snapshots_.size() != model.epochs())
      note(std::to_string(snapshots_.size()) + " binning phases seen, " + std::to_string(cuts_.size()) + " cuts");
    for (size_t e = 0; e < snapshots_.size() && (int)e < model.epochs(); e++)
      for (int b = 0; b < active(); b++) {
        const Snapshot &s = snapshots_[e][b];
        compare_lists(s.lists, model.binned(b, (int)e), b, (int)e, errors);
        const BinnerEpoch &want = model.binned(b, (int)e);
        for (size_t k = 0; k < want.blocks.size(); k++) {
          uint8_t bytes[kBlockBytes];
          want.blocks[k].encode(bytes);
          if (128 * (k + 1) > s.prims.size() || !std::equal(bytes, bytes + kBlockBytes, s.prims.begin() + 128 * k))
            note("binner " + std::to_string(b) + " epoch " + std::to_string(e) + " primitive block " +
                 std::to_string(k) + " differs");
        }
      }
    // The blocks of an epoch are the ring entries after those of the epoch
    // before, and each serves one chain
    uint64_t consumed[kMaxInstances] = {};
    for (size_t e = 0; e < snapshots_.size(); e++) {
      std::map<uint32_t, int> users;
      for (int b = 0; b < active(); b++) {
        const std::vector<uint32_t> &ring = placed_.ring_blocks[b];
        std::set<uint32_t> used;
        for (uint32_t block : snapshots_[e][b].lists.blocks) {
          used.insert(block);
          if (users[block]++) note("list block " + std::to_string(block) + " used twice in epoch " + std::to_string(e));
        }
        std::set<uint32_t> expected;
        for (size_t j = 0; j < used.size() && !ring.empty(); j++) expected.insert(ring[(consumed[b] + j) % ring.size()]);
        if (used != expected)
          note("binner " + std::to_string(b) + " epoch " + std::to_string(e) + " list blocks are not the next ring entries");
        consumed[b] += used.size();
      }
    }

    compare_images(dram_, job_.desc, model, knobs_.layout, errors);

    // Measurements
    uint64_t last_return = 0, last_store = 0;
    for (auto &shader : shaders_) {
      last_return = std::max(last_return, shader->last_return);
      measured.max_tile_gap = std::max(measured.max_tile_gap, shader->max_tile_gap);
      measured.max_warm_gap = std::max(measured.max_warm_gap, shader->max_warm_gap);
      measured.tile_gaps_over += shader->tile_gaps_over;
      measured.overtakes += shader->overtakes;
      measured.peak_in_flight = std::max(measured.peak_in_flight, shader->peak_in_flight);
    }
    for (auto &port : ports_) {
      last_store = std::max(last_store, port->last_store_cycle);
      measured.peak_reads = std::max(measured.peak_reads, port->peak_reads);
      measured.remiss_reads += port->reads_by_id[3];
    }
    measured.frame_end = (int64_t)last_store - (int64_t)last_return;
    uint64_t accepted = 0, span = 0;
    for (int i = 0; i < active(); i++) {
      accepted += geoms_[i]->accepted;
      span = std::max<uint64_t>(span, geoms_[i]->last_accept - geoms_[i]->first_accept + 1);
    }
    measured.binner_rate = span ? (double)accepted / (double)span : 0;
    measured.partial_renders = cuts_.size();
  }

  bool finish() {
    collect_component_errors();
    for (const std::string &e : errors) std::printf("ERROR: %s\n", e.c_str());
    std::printf("cycles %llu, partial renders %zu, binner rate %.3f, tile gap %llu, after warm-up %llu "
                "(%llu over 16), frame end %lld, peak reads %u, peak quads %u, overtakes %llu\n",
                (unsigned long long)measured.cycles, measured.partial_renders, measured.binner_rate,
                (unsigned long long)measured.max_tile_gap, (unsigned long long)measured.max_warm_gap,
                (unsigned long long)measured.tile_gaps_over,
                (long long)measured.frame_end, measured.peak_reads, measured.peak_in_flight,
                (unsigned long long)measured.overtakes);
    std::printf("cover: record writes %llu for %llu listed tiles, record re-miss reads %llu, lists of two or more "
                "blocks %llu, longest %llu blocks, stop rises %llu, all instances in one cycle %llu, cuts with an instance "
                "ahead %llu, winp one cycle behind cutp %llu\n",
                (unsigned long long)measured.record_writes, (unsigned long long)measured.touched_tiles,
                (unsigned long long)measured.remiss_reads, (unsigned long long)measured.chained_lists,
                (unsigned long long)measured.longest_chain, (unsigned long long)measured.stop_rises,
                (unsigned long long)measured.joint_stops, (unsigned long long)measured.cuts_past_marker,
                (unsigned long long)measured.winp_lags);
    std::string window;
    for (int i = 0; i < active() && i < kMaxInstances; i++) {
      const WindowCheck::Figures &f = window_[i].figures;
      char text[200];
      std::snprintf(text, sizeof text,
                    "%sinstance %d: %llu checked, %llu one below the limit, %llu in the first cycle it allowed, "
                    "%llu under a cut, %llu after a drop of active",
                    i ? "; " : "", i, (unsigned long long)f.checked, (unsigned long long)f.tight,
                    (unsigned long long)f.first, (unsigned long long)f.under_cut, (unsigned long long)f.released);
      window += text;
    }
    std::printf("window: %s\n", window.c_str());
    const CoverCounts &mc = measured.model_cover;
    std::printf("cover: list entries moved past bytes left in a block %llu, primitive blocks closed by the ninth "
                "slot %u, by the eleventh vertex %u, by both %u, model culls by zero area %llu, facing %llu, guard "
                "band %llu, scissor %llu\n",
                (unsigned long long)measured.straddles, mc.closed_by_slot, mc.closed_by_vertex, mc.closed_by_both,
                (unsigned long long)measured.model_culls[0], (unsigned long long)measured.model_culls[1],
                (unsigned long long)measured.model_culls[2], (unsigned long long)measured.model_culls[3]);
    std::printf("cover: blended with a sample, color factors 0x%04x, alpha factors 0x%04x, color operations 0x%02x, "
                "alpha operations 0x%02x, stencil operations 0x%02x\n",
                mc.color_factors, mc.alpha_factors, mc.color_ops, mc.alpha_ops, mc.stencil_ops);
    uint64_t strays = 0;
    for (auto &shader : shaders_) strays += shader->bad_tags_sent;
    ErrorCounts drops;
    for (int i = 0; i < active(); i++) {
      drops.seq_drops += plain_errors_[i].seq_drops;
      drops.state_drops += plain_errors_[i].state_drops;
      drops.bad_discard_quads += plain_errors_[i].bad_discard_quads;
      drops.bad_discard_passing += plain_errors_[i].bad_discard_passing;
    }
    std::printf("cover: stops raised while another instance had ended %llu, stray tags returned %llu, model drops by "
                "sequence %u and by state %u, quads with a bad discard %u, %u of them with a passing sample\n",
                (unsigned long long)measured.stops_by_ended, (unsigned long long)strays, drops.seq_drops,
                drops.state_drops, drops.bad_discard_quads, drops.bad_discard_passing);
    if (knobs_.abort_resp)
      std::printf("cover: %s injected on class %d of instance 0\n", knobs_.abort_resp == 3 ? "DECERR" : "SLVERR",
                  knobs_.abort_class);
    if (knobs_.abort_start)
      std::printf("abort at job start: instance 0 shows abort from cycle %llu to %llu, DESC_LO of instance 1 in "
                  "cycle %llu\n",
                  (unsigned long long)measured.abort_rise, (unsigned long long)abort_fall_,
                  (unsigned long long)measured.late_desc_lo);
    if (knobs_.abort_late)
      std::printf("abort at job start: instance 0 shows abort from cycle %llu to %llu, DESC_LO of instance %d in "
                  "cycle %llu, of instance %d in cycle %llu with %s\n",
                  (unsigned long long)measured.abort_rise, (unsigned long long)abort_fall_, active() - 2,
                  (unsigned long long)measured.mid_desc_lo, active() - 1, (unsigned long long)measured.last_desc_lo,
                  measured.last_by_owe ? "an owe bit and no abort shown" : "an abort still shown or no owe bit");
    for (int i = 0; i < active(); i++) {
      std::printf("traffic of instance %d\n", i);
      print_traffic(i);
    }
    if (knobs_.abort_full)
      std::printf("software abort at cycle %llu with %llu quads returned before it\n",
                  (unsigned long long)measured.abort_cycle, (unsigned long long)measured.abort_returned);
    return errors.empty();
  }

  std::vector<Top *> tops_;
  Job job_;
  HarnessKnobs knobs_;
  Dram dram_;
  Placement placed_;
  uint32_t tag_ = 0;
  std::vector<std::unique_ptr<AxiSlavePort<Top>>> ports_;
  std::vector<std::unique_ptr<ShaderTb<Top>>> shaders_;
  std::vector<std::unique_ptr<GeomTb<Top>>> geoms_;
  std::vector<std::unique_ptr<ApbTb<Top>>> apbs_;
  std::map<uint32_t, Setup> setups_;
  ErrorCounts plain_errors_[kMaxInstances];

  uint64_t cycle_ = 0;
  uint64_t job_start_ = 0;
  bool started_after_reset_ = false;
  bool reset_in_traffic_ = false;
  bool components_collected_ = false;
  uint64_t last_progress_ = 0;
  uint64_t quiet_cycles_[kMaxInstances] = {};
  uint64_t quiet_noted_[kMaxInstances] = {};
  bool unstarted_[kMaxInstances] = {true, true, true, true};
  uint64_t unstarted_noted_[kMaxInstances] = {};
  bool rst_low_[kMaxInstances] = {};
  uint64_t mixed_captures_ = 0;
  uint32_t reads_out_[kMaxInstances][8] = {};
  uint32_t writes_out_[kMaxInstances][8] = {};
  bool recording_ = false;
  std::vector<uint8_t> activity_;
  uint64_t first_irq_ = 0;                       // cycle of the job with the first interrupt of instance 0
  std::vector<uint32_t> cuts_;
  std::vector<std::vector<Snapshot>> snapshots_;
  int barriers_ = 0;
  uint64_t barrier_phase_ = 0;
  uint64_t barrier_reached_ = 0;  // every active bundle showed a new phase
  uint64_t stop_free_ = 0;        // an active bundle showed abort or dropped active
  uint8_t stop_fall_noted_[kMaxInstances] = {};
  static constexpr uint64_t kStopFallSlack = 6;  // barrier pass two cycles on, release and bundle flop
  bool stop_seen_[kMaxInstances] = {};
  uint32_t winp_seen_[kMaxInstances] = {};
  uint64_t winp_low_noted_[kMaxInstances] = {};
  bool was_active_[kMaxInstances] = {};          // showed active in the cycle before
  uint32_t cutp_before_[kMaxInstances] = {};
  uint64_t winp_fall_noted_[kMaxInstances] = {};
  uint64_t error_lo_ = 0, error_hi_ = 0;
  bool abort_sent_ = false;
  int watch_late_ = -1;
  bool late_active_ = false;
  uint64_t abort_fall_ = 0;
  uint64_t late_started_noted_ = 0;
  WindowCheck window_[kMaxInstances];

  // reset_sweep: CTRL.ABORT no later than this before the job done of instance 0
  static constexpr uint64_t kAbortLead = 8;

  // abort_stale
  static constexpr uint32_t kStaleQuiet = 600;
  struct StaleWatch {
    uint64_t shown = 0, done = 0;
    bool     drained = false, ended_at_shown = false;
    size_t   beats_at_shown = 0, beats_at_done = 0;
    uint64_t reads_at_done = 0, writes_at_done = 0;
    uint64_t beats[8] = {}, bursts[8] = {};
    uint64_t reads_after_shown = 0, writes_after_shown = 0;
    uint64_t rready_low = 0, tready_low = 0;
    uint64_t late_reads = 0, late_writes = 0, late_stores = 0, late_data = 0, late_noted = 0;
  };
  unsigned software_aborts_ = 1;   // instances that get CTRL.ABORT or the error, the others abort remotely
  bool stale_watch_ = false;
  uint64_t stale_abort_ = 0;
  StaleWatch stale_[kMaxInstances];
  std::vector<uint32_t> stale_depth_;
  std::vector<uint32_t> stale_open_depth_;
};

}  // namespace qm
