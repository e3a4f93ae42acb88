// =============================================================================
// qm_job_repeat.h : the same job again after job done and after aborts
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"

namespace qm {

template <class Top>
class JobRepeat : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  explicit JobRepeat(Harness<Top> &harness) : Steps(harness, "job_repeat") {}

  bool run() {
    return Steps::run_watched(*this);
  }

 private:
  static constexpr uint32_t kListWrites   = 4;  // list block writes of instance 0 before the abort in binning

  struct Watch {
    uint64_t start = 0;                    // DESC_LO access phase
    uint64_t triangles = 0, tlast = 0, irq_rise = 0;
    bool     shown_active = false;
    uint64_t active_fall = 0;              // first cycle with active low after the job showed it
    uint64_t abort_shown = 0;
    uint32_t final_wlasts = 0;             // W beats with WLAST in the final render
    uint64_t last_wlast = 0, last_b = 0;
    uint32_t list_writes = 0;              // AW into the instance's list block pool
  };

  bool body() {
    const int n = h_.active();
    RefModel plain(h_.job_);
    plain.run();
    for (int i = 0; i < n; i++) frame_triangles_[i] = plain.events(i).triangles;

    // First job, checked before anything of it is overwritten
    h_.prepare(true);
    begin_job();
    h_.start(true);
    if (!h_.wait(0)) return h_.finish();
    uint64_t first_cycles = h_.measured.cycles;
    h_.check_results();
    size_t first_errors = h_.errors.size();
    std::printf("job_repeat: first job done in %llu cycles, %zu cuts, %zu errors\n",
                (unsigned long long)first_cycles, h_.cuts_.size(), first_errors);
    Calibration first = calibrate("first");

    // Second start: IRQ_CLEAR, DESC_HI and DESC_LO back to back, on a ring
    // filled again in another order
    next_job(2);
    uint64_t irq_at = h_.cycle_;
    for (int i = 0; i < n; i++) {
      h_.apbs_[i]->results.clear();
      h_.apbs_[i]->write(QM_REG_IRQ_CLEAR, kIrqAll);
      h_.apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
      h_.apbs_[i]->write(QM_REG_DESC_LO, h_.desc_lo());
    }
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    if (!h_.wait(0)) return h_.finish();
    for (int i = 0; i < n; i++) {
      const std::deque<ApbResult> &r = h_.apbs_[i]->results;
      if (r.size() < 3) {
        note("instance %d start accesses did not complete", i);
        continue;
      }
      std::printf("job_repeat: instance %d, DESC_LO of the second job done %llu cycles after the interrupt\n", i,
                  (unsigned long long)(r[2].cycle - irq_at));
      for (const ApbResult &a : r)
        if (a.slverr) note("instance %d PSLVERR on a start write", i);
    }
    std::printf("job_repeat: second job done in %llu cycles\n", (unsigned long long)h_.measured.cycles);
    Calibration second = calibrate("second");
    h_.collect_status();
    h_.check_results();
    check_ring("second");

    if (!abort_at_completion(first, second)) return h_.finish();
    if (!abort_in_binning()) return h_.finish();

    // Fifth job after the aborts, on a ring filled in a third order
    next_job(5);
    h_.start(false);
    if (!h_.wait(0)) return h_.finish();
    std::printf("job_repeat: fifth job done in %llu cycles\n", (unsigned long long)h_.measured.cycles);
    h_.collect_status();
    h_.check_results();
    check_ring("fifth");
    return h_.finish();
  }

  // ---------------------------------------------------------------------------
  // Completion cycle
  // ---------------------------------------------------------------------------
  // Job done follows the last B response of the final render by a fixed
  // number of cycles, and that response follows its WLAST by the fixed B
  // delay. Both jobs before measure it, and the third places CTRL.ABORT of
  // instance 0 in the cycle its bundle first shows active low.
  struct Calibration {
    bool     valid = false;
    uint64_t after_b = 0;                  // completion after the last B response
    uint32_t wlasts[kMaxInstances] = {};   // WLAST beats of the final render
  };

  Calibration calibrate(const char *job) {
    const int n = h_.active();
    Calibration c;
    uint64_t last_b = 0;
    for (int i = 0; i < n; i++) {
      const Watch &w = watch_[i];
      c.wlasts[i] = w.final_wlasts;
      last_b = std::max(last_b, w.last_b);
      std::printf("job_repeat: %s job, instance %d: %u WLAST beats in the final render, the last in cycle %llu, last "
                  "B response in %llu, active low from %llu\n",
                  job, i, w.final_wlasts, (unsigned long long)w.last_wlast, (unsigned long long)w.last_b,
                  (unsigned long long)w.active_fall);
      if (w.last_b != w.last_wlast + 1 + delay_b())
        std::printf("job_repeat: %s job, instance %d: last B response not %u cycles after its WLAST\n", job, i,
                    1 + delay_b());
    }
    c.valid = watch_[0].active_fall > last_b && last_b;
    c.after_b = c.valid ? watch_[0].active_fall - last_b : 0;
    std::printf("job_repeat: %s job completes %llu cycles after the last B response\n", job,
                (unsigned long long)c.after_b);
    return c;
  }

  uint32_t delay_b() const { return h_.knobs_.dram.b_delay_min; }

  bool abort_at_completion(const Calibration &first, const Calibration &second) {
    const int n = h_.active();
    bool plan = second.valid && first.valid && first.after_b == second.after_b &&
                h_.knobs_.dram.b_delay_min == h_.knobs_.dram.b_delay_max;
    for (int i = 0; i < n; i++) plan &= second.wlasts[i] && second.wlasts[i] == first.wlasts[i];
    if (!plan) {
      note("completion cycle cannot be placed: the first two jobs differ in their final render or the B delay is "
           "not fixed");
      return true;
    }

    next_job(3);
    h_.start(false);
    uint64_t placed = 0;
    while (!placed || h_.cycle_ + 1 < placed) {
      h_.clock();
      if (placed) continue;
      bool last = true;
      uint64_t last_b = 0;
      for (int i = 0; i < n; i++) {
        last &= watch_[i].final_wlasts >= second.wlasts[i];
        last_b = std::max(last_b, watch_[i].last_wlast + 1 + delay_b());
      }
      if (last) placed = last_b + second.after_b;
      if (h_.cycle_ - h_.job_start_ > h_.knobs_.max_cycles) {
        note("third job: final render not seen within %llu cycles", (unsigned long long)h_.knobs_.max_cycles);
        return false;
      }
    }
    if (h_.cycle_ + 1 != placed) {
      note("third job: CTRL.ABORT for cycle %llu cannot be placed from cycle %llu", (unsigned long long)placed,
           (unsigned long long)h_.cycle_);
      return false;
    }
    h_.apbs_[0]->results.clear();
    h_.apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!h_.wait(0)) return false;
    uint64_t write = h_.apbs_[0]->results.empty() ? 0 : h_.apbs_[0]->results.front().cycle;
    uint64_t done = watch_[0].active_fall;
    std::printf("job_repeat: third job, CTRL.ABORT of instance 0 in cycle %llu, active low from %llu, abort shown "
                "from %llu\n",
                (unsigned long long)write, (unsigned long long)done, (unsigned long long)watch_[0].abort_shown);
    if (!write || write != done) {
      note("third job: CTRL.ABORT in cycle %llu, not in the completion cycle %llu", (unsigned long long)write,
           (unsigned long long)done);
      return clear_status();
    }

    // Instance 0 aborts in place of job done, the others are done
    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> v = read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
      const Watch &w = watch_[i];
      std::printf("job_repeat: third job, instance %d: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x\n", i, v[0], v[1],
                  v[2]);
      uint32_t irq = i == 0 ? QM_IRQ_STATUS_ABORT_MASK : QM_IRQ_STATUS_DONE_MASK;
      uint32_t status = i == 0 ? QM_STATUS_ABORT_DONE_MASK : 0;
      if ((v[0] & kIrqAll) != irq) note("third job: instance %d IRQ_STATUS 0x%x, expected 0x%x (12.4)", i, v[0], irq);
      if (v[1] != status) note("third job: instance %d STATUS 0x%x, expected 0x%x (12.4)", i, v[1], status);
      if (v[2]) note("third job: instance %d ERR 0x%x", i, v[2]);
      if (i == 0 && (!w.abort_shown || w.abort_shown < done))
        note("third job: abort of instance 0 not shown on the sideband after the completion cycle");
      if (i > 0 && w.abort_shown) note("third job: instance %d showed abort in cycle %llu", i,
                                       (unsigned long long)w.abort_shown);
    }
    if ((uint32_t)wide_get(h_.tops_[0]->sb_out, kSbOwe, 4))
      note("third job: instance 0 shows owe bits after a job in which every instance took part");
    h_.check_results();
    return clear_status();
  }

  // ---------------------------------------------------------------------------
  // Abort in binning
  // ---------------------------------------------------------------------------
  // CTRL.ABORT of instance 0 once it has written list blocks. Every input is
  // drained to TLAST before abort done, and CNT_TRIANGLES then holds every
  // triangle beat of the frame.
  bool abort_in_binning() {
    const int n = h_.active();
    next_job(4);
    h_.start(false);
    if (!clock_to([&] { return watch_[0].list_writes >= kListWrites; }, "list block writes of instance 0"))
      return false;
    h_.apbs_[0]->results.clear();
    h_.apbs_[0]->write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    if (!h_.wait(0)) return false;
    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> v =
          read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR, QM_REG_CNT_TRIANGLES, QM_REG_CNT_LIST_BLOCKS});
      const Watch &w = watch_[i];
      std::printf("job_repeat: fourth job, instance %d: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, CNT_TRIANGLES %u, "
                  "CNT_LIST_BLOCKS %u, %llu triangle beats taken, TLAST in cycle %llu, irq from %llu\n",
                  i, v[0], v[1], v[2], v[3], v[4], (unsigned long long)w.triangles, (unsigned long long)w.tlast,
                  (unsigned long long)w.irq_rise);
      uint32_t irq = QM_IRQ_STATUS_ABORT_MASK | (i ? QM_IRQ_STATUS_ERROR_MASK : 0);
      uint32_t err = i ? QM_ERR_REMOTE_MASK : 0;
      if ((v[0] & kIrqAll) != irq) note("fourth job: instance %d IRQ_STATUS 0x%x, expected 0x%x", i, v[0], irq);
      if (v[1] != QM_STATUS_ABORT_DONE_MASK) note("fourth job: instance %d STATUS 0x%x, expected ABORT_DONE", i, v[1]);
      if (v[2] != err) note("fourth job: instance %d ERR 0x%x, expected 0x%x", i, v[2], err);
      if (v[3] != frame_triangles_[i] || w.triangles != frame_triangles_[i])
        note("fourth job: instance %d CNT_TRIANGLES %u with %llu triangle beats taken, the frame holds %u (12.6)", i,
             v[3], (unsigned long long)w.triangles, frame_triangles_[i]);
      if (!w.tlast || !w.irq_rise || w.tlast >= w.irq_rise)
        note("fourth job: instance %d abort done before its TLAST beat was taken (2.3, 12.6)", i);
    }
    return clear_status();
  }

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  // Results of the job before scrubbed, so that a tile or list a job leaves
  // unwritten cannot pass on old data, memory placed again, and the ring
  // filled in an order of its own
  void next_job(int job) {
    const int n = h_.active();
    scrub();
    h_.prepare(false);
    for (auto &port : h_.ports_) port->errors.clear();
    for (auto &shader : h_.shaders_) shader->errors.clear();
    for (auto &geom : h_.geoms_) geom->errors.clear();
    h_.components_collected_ = false;
    std::mt19937_64 rng(h_.knobs_.seed * 1000003u + (uint64_t)job);
    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> &ring = h_.placed_.ring_blocks[i];
      std::shuffle(ring.begin(), ring.end(), rng);
      for (size_t k = 0; k < ring.size(); k++) h_.dram_.write_le(h_.job_.desc.inst[i].ring_addr + 4 * k, 4, ring[k]);
    }
    begin_job();
  }

  void begin_job() {
    for (Watch &w : watch_) w = Watch();
    passes_ = 0;
    pass_phase_ = 0;
    final_render_ = false;
  }

  // List blocks of the job are ring entries 0 to N - 1, N from CNT_LIST_BLOCKS
  // (5.5). The harness matches each epoch to the entries that follow the
  // epoch before.
  void check_ring(const char *job) {
    for (int i = 0; i < h_.active(); i++) {
      uint64_t taken = 0;
      for (const auto &epoch : h_.snapshots_)
        taken += std::set<uint32_t>(epoch[i].lists.blocks.begin(), epoch[i].lists.blocks.end()).size();
      std::vector<uint32_t> v = read_regs(i, {QM_REG_CNT_LIST_BLOCKS});
      std::printf("job_repeat: %s job, instance %d: %llu list blocks in %zu epochs, CNT_LIST_BLOCKS %u\n", job, i,
                  (unsigned long long)taken, h_.snapshots_.size(), v[0]);
      if (v[0] != taken) note("%s job: instance %d CNT_LIST_BLOCKS %u, lists use %llu blocks", job, i, v[0],
                              (unsigned long long)taken);
    }
  }

  void fill(uint64_t addr, uint64_t size, uint8_t value) {
    std::vector<uint8_t> bytes(4096, value);
    for (uint64_t at = 0; at < size; at += bytes.size())
      h_.dram_.write(addr + at, bytes.data(), (size_t)std::min<uint64_t>(bytes.size(), size - at));
  }

  void scrub() {
    const JobDesc &d = h_.job_.desc;
    fill(d.color_addr, (uint64_t)d.pitch * d.height, 0x5a);
    int tiles_x = (d.width + 31) / 32, tiles_y = (d.height + 31) / 32;
    for (int ty = 0; ty < tiles_y; ty++)
      for (int tx = 0; tx < tiles_x; tx++) {
        uint64_t t = 256ull * ty + tx;
        fill(d.samp_addr + t * h_.placed_.tile_bytes, h_.placed_.tile_bytes, 0x5a);
        fill(d.zs_addr + t * 16384, 16384, 0x5a);
      }
    for (int i = 0; i < h_.active(); i++) {
      fill(d.inst[i].prim_base, 128ull * d.inst[i].prim_blocks, 0xee);
      fill(d.inst[i].bmp_base, 8192, 0x00);
    }
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    Watch &w = watch_[i];
    if (top.psel && top.penable && top.pwrite && top.pready && top.paddr == QM_REG_DESC_LO) {
      w = Watch();
      w.start = cycle;
    }
    if (top.irq && !w.irq_rise) w.irq_rise = cycle;
    bool active = wide_get(top.sb_out, kSbActive, 1) != 0;
    if (active) w.shown_active = true;
    if (w.shown_active && !active && !w.active_fall) w.active_fall = cycle;
    if (!w.abort_shown && wide_get(top.sb_out, kSbAbort, 1)) w.abort_shown = cycle;
    if (top.s_tri_tvalid && top.s_tri_tready && !top.s_tri_tuser) w.triangles++;
    if (top.s_tri_tvalid && top.s_tri_tready && top.s_tri_tlast) w.tlast = cycle;
    if (final_render_ && top.m_axi_wvalid && top.m_axi_wready && top.m_axi_wlast) {
      w.final_wlasts++;
      w.last_wlast = cycle;
    }
    if (top.m_axi_bvalid && top.m_axi_bready) w.last_b = cycle;
    uint64_t pool = h_.placed_.pool_base[i];
    if (top.m_axi_awvalid && top.m_axi_awready && top.m_axi_awaddr >= pool &&
        top.m_axi_awaddr < pool + 128ull * h_.job_.desc.inst[i].ring_size)
      w.list_writes++;

    // Barrier passes from the bundles on sb_in of instance 0. Odd passes end
    // binning, and one with no stop or with every input ended is final.
    if (i != 0) return;
    const int n = h_.active();
    bool all_active = true, any_stop = false, all_ended = true, same = true;
    uint64_t phase = wide_get(top.sb_in, kSbPhase, 2);
    for (int k = 0; k < n; k++) {
      int at = kSbWidth * k;
      all_active &= wide_get(top.sb_in, at + kSbActive, 1) != 0;
      any_stop |= wide_get(top.sb_in, at + kSbStop, 1) != 0;
      all_ended &= wide_get(top.sb_in, at + kSbEnded, 1) != 0;
      same &= wide_get(top.sb_in, at + kSbPhase, 2) == phase;
    }
    if (all_active && same && phase != pass_phase_) {
      pass_phase_ = phase;
      if (passes_++ % 2 == 0 && (!any_stop || all_ended)) final_render_ = true;
    }
  }

  Watch watch_[kMaxInstances];
  uint32_t frame_triangles_[kMaxInstances] = {};
  int passes_ = 0;
  uint64_t pass_phase_ = 0;
  bool final_render_ = false;
};

}  // namespace qm
