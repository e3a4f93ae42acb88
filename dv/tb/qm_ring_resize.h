// =============================================================================
// qm_ring_resize.h : job sequence with a new ring_size per job
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"

#ifndef QM_TB_MOCK
#include "verilated.h"
#endif

namespace qm {

// Parameter buffers of one job of the sequence
struct RingStep {
  uint32_t ring_size;
  uint32_t list_wm;
  uint32_t prim_blocks;
  uint32_t prim_wm;
  uint32_t triangles;  // triangles kept at the head of each stream, 0 for all
  bool     partial;    // a partial render is required
};

template <class Top>
class RingResize : private DirectedSteps<Top> {
  using Steps = DirectedSteps<Top>;
  using Steps::h_;
  using Steps::note;
  using Steps::read_regs;

 public:
  explicit RingResize(Harness<Top> &harness) : Steps(harness, "ring_resize") {}

  bool run() {
    // A failing bound checker ends the process, so the line that names it
    // is printed from the exit callback
#ifndef QM_TB_MOCK
    Verilated::addExitCb(&RingResize::stopped, this);
#endif
    bool passed = body();
#ifndef QM_TB_MOCK
    Verilated::removeExitCb(&RingResize::stopped, this);
    if (Verilated::threadContextp()->errorCount()) {
      std::printf("ERROR: ring_resize: %llu bound checker failures\n",
                  (unsigned long long)Verilated::threadContextp()->errorCount());
      passed = false;
    }
#endif
    return passed;
  }

 private:
  // Larger to smaller and back. The 64-entry rings hold their list
  // watermark plus two blocks, so they stop binning every few triangles and
  // run on the first 4 triangles of each stream. The 128-entry ring comes
  // with a primitive region two blocks above its watermark, which the 30
  // triangles of the shortened run already pass, and runs on the first 120.
  static constexpr int kJobs = 7;
  static constexpr RingStep kSteps[kJobs] = {
      {1024, 64, 4096, 64, 0, false}, {64, 62, 4096, 64, 4, true},  {1024, 64, 4096, 64, 0, false},
      {128, 100, 256, 254, 120, true}, {256, 64, 4096, 64, 0, false}, {64, 62, 4096, 64, 4, true},
      {4096, 64, 4096, 64, 0, false},
  };

  struct Result {
    uint64_t cycles = 0;
    size_t   partials = 0;
    uint32_t blocks = 0;  // list blocks of instance 0
  };

  bool body() {
    const int n = h_.active();
    for (int i = 0; i < n; i++) full_[i] = h_.job_.stream[i];
    for (job_ = 0; job_ < kJobs; job_++) {
      const RingStep &s = kSteps[job_];
      for (int i = 0; i < n; i++) h_.job_.stream[i] = head(full_[i], s.triangles);
      LayoutKnobs &layout = h_.knobs_.layout;
      layout.ring_size = s.ring_size;
      layout.list_wm = s.list_wm;
      layout.prim_blocks = s.prim_blocks;
      layout.prim_wm = s.prim_wm;

      // Every job after the first starts without a reset, on a memory image
      // of its own
      if (job_ == 0) {
        h_.prepare(true);
      } else {
        h_.dram_.clear();
        h_.prepare(false);
        for (auto &port : h_.ports_) port->errors.clear();
        for (auto &shader : h_.shaders_) shader->errors.clear();
        for (auto &geom : h_.geoms_) geom->errors.clear();
        h_.components_collected_ = false;
      }
      size_t errors_before = h_.errors.size();
      h_.start(job_ == 0);
      if (!h_.wait(0)) {
        note("job %d (ring_size %u) did not end", job_ + 1, s.ring_size);
        print_figures();
        return h_.finish();
      }
      Result &r = results_[job_];
      r.cycles = h_.measured.cycles;
      h_.collect_status();
      h_.check_results();
      r.partials = h_.cuts_.size();
      check_blocks(r);
      if (s.partial && !r.partials) note("job %d (ring_size %u, list_wm %u) took no partial render", job_ + 1,
                                         s.ring_size, s.list_wm);
      std::printf("ring_resize: job %d, ring_size %u, list_wm %u, prim_blocks %u, prim_wm %u on %d instances, %s "
                  "triangles: done in %llu cycles, %zu partial renders, %u list blocks on instance 0, %zu errors\n",
                  job_ + 1, s.ring_size, s.list_wm, s.prim_blocks, s.prim_wm, n, (s.triangles ? "the first " + std::to_string(s.triangles) : std::string("all")).c_str(),
                  (unsigned long long)r.cycles,
                  r.partials, r.blocks, h_.errors.size() - errors_before);
    }
    print_figures();
    return h_.finish();
  }

  // The first triangles of a stream and an end marker with the sequence
  // number of the first beat left out, which no other stream uses
  static std::vector<InputBeat> head(const std::vector<InputBeat> &stream, uint32_t triangles) {
    if (!triangles) return stream;
    std::vector<InputBeat> kept;
    uint32_t count = 0;
    for (const InputBeat &beat : stream) {
      if (beat.last || (!beat.marker && count == triangles)) {
        InputBeat end = beat;
        end.marker = true;
        end.last = true;
        kept.push_back(end);
        break;
      }
      count += !beat.marker;
      kept.push_back(beat);
    }
    return kept;
  }

  // CNT_LIST_BLOCKS of every instance against the blocks its lists use
  void check_blocks(Result &r) {
    for (int i = 0; i < h_.active(); i++) {
      uint64_t taken = 0;
      for (const auto &epoch : h_.snapshots_)
        taken += std::set<uint32_t>(epoch[i].lists.blocks.begin(), epoch[i].lists.blocks.end()).size();
      std::vector<uint32_t> v = read_regs(i, {QM_REG_CNT_LIST_BLOCKS});
      if (v[0] != taken)
        note("job %d: instance %d CNT_LIST_BLOCKS %u, lists use %llu blocks", job_ + 1, i, v[0],
             (unsigned long long)taken);
      if (i == 0) r.blocks = v[0];
    }
  }

  void print_figures() const {
    std::string line;
    for (int k = 0; k < kJobs && k <= job_; k++) {
      const Result &r = results_[k];
      char text[120];
      std::snprintf(text, sizeof text, "%s%u/%u: %llu cycles %zu partials %u blocks", k ? ", " : "",
                    kSteps[k].ring_size, kSteps[k].list_wm, (unsigned long long)r.cycles, r.partials, r.blocks);
      line += text;
    }
    std::printf("ring_resize figures, %d instances, ring_size/list_wm by job: %s\n", h_.active(), line.c_str());
  }

  static void stopped(void *self) {
    const RingResize &test = *static_cast<const RingResize *>(self);
    const int job = test.job_ < kJobs ? test.job_ : kJobs - 1;
    std::printf("ERROR: ring_resize: a bound checker failed in job %d (ring_size %u, list_wm %u after ring_size %u), "
                "cycle %llu of the job\n",
                job + 1, kSteps[job].ring_size, kSteps[job].list_wm, job ? kSteps[job - 1].ring_size : 0,
                (unsigned long long)(test.h_.cycle_ - test.h_.job_start_));
    test.print_figures();
  }

  int job_ = 0;
  Result results_[kJobs];
  std::vector<InputBeat> full_[kMaxInstances];
};

}  // namespace qm
