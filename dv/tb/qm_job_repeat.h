// =============================================================================
// qm_job_repeat.h : the same job again right after job done
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "qm_harness.h"

namespace qm {

template <class Top>
class JobRepeat {
 public:
  explicit JobRepeat(Harness<Top> &harness) : h_(harness) {}

  bool run() {
    const int n = h_.active();

    // First job, checked before anything of it is overwritten
    h_.prepare(true);
    h_.start(true);
    if (!h_.wait(0)) return h_.finish();
    uint64_t first_cycles = h_.measured.cycles;
    h_.check_results();
    size_t first_errors = h_.errors.size();
    std::printf("job_repeat: first job done in %llu cycles, %zu cuts, %zu errors\n",
                (unsigned long long)first_cycles, h_.cuts_.size(), first_errors);

    // Results of the first job are scrubbed, so that a tile or list the
    // second job leaves unwritten cannot pass on old data
    scrub();
    for (auto &port : h_.ports_) port->errors.clear();
    for (auto &shader : h_.shaders_) shader->errors.clear();
    for (auto &geom : h_.geoms_) geom->errors.clear();
    h_.components_collected_ = false;

    // Second start: IRQ_CLEAR, DESC_HI and DESC_LO back to back
    h_.prepare(false);
    uint64_t irq_at = h_.cycle_;
    for (int i = 0; i < n; i++) {
      h_.apbs_[i]->results.clear();
      h_.apbs_[i]->write(QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK);
      h_.apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
      h_.apbs_[i]->write(QM_REG_DESC_LO, h_.desc_lo());
    }
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    h_.abort_seen_ = false;
    if (!h_.wait(0)) return h_.finish();
    for (int i = 0; i < n; i++) {
      const std::deque<ApbResult> &r = h_.apbs_[i]->results;
      if (r.size() < 3) {
        h_.note("job_repeat: instance " + std::to_string(i) + " start accesses did not complete");
        continue;
      }
      std::printf("job_repeat: instance %d, DESC_LO of the second job done %llu cycles after the interrupt\n", i,
                  (unsigned long long)(r[2].cycle - irq_at));
      for (const ApbResult &a : r)
        if (a.slverr) h_.note("job_repeat: instance " + std::to_string(i) + " PSLVERR on a start write");
    }
    std::printf("job_repeat: second job done in %llu cycles\n", (unsigned long long)h_.measured.cycles);
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

 private:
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

  Harness<Top> &h_;
};

}  // namespace qm
