// =============================================================================
// qm_cover_probe.h : context, color slot and slot-wait counts
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>

#include "qm_ref.h"

namespace qm {

// Reads rs_or_bind_* and or_ax_slot_wait through the probe configuration
// (dv/tb/qm_top_probe.vlt). The mock top has neither, so it counts nothing.
template <class Top>
class CoverProbe {
 public:
  uint64_t binds_by_context[4] = {};
  uint64_t binds_by_slot[2] = {};
  uint64_t slot_wait_cycles = 0;
  uint64_t contexts_seen = 0;  // distinct contexts bound, per instance, summed

  void sample(const Top &top, int instance) {
#ifndef QM_TB_MOCK
    const auto *root = top.rootp;
    if (root->qm_top__DOT__rs_or_bind_valid) {
      int context = root->qm_top__DOT__rs_or_bind_ctx & 3;
      binds_by_context[context]++;
      binds_by_slot[root->qm_top__DOT__rs_or_bind_cslot & 1]++;
      if (!(seen_[instance] >> context & 1)) contexts_seen++;
      seen_[instance] |= (uint8_t)(1 << context);
    }
    slot_wait_cycles += root->qm_top__DOT__or_ax_slot_wait ? 1 : 0;
#else
    (void)top;
    (void)instance;
#endif
  }

  void print() const {
    std::printf("cover: color slot bindings by context %llu %llu %llu %llu, by slot %llu %llu, cycles with a "
                "return waiting for a color slot %llu\n",
                (unsigned long long)binds_by_context[0], (unsigned long long)binds_by_context[1],
                (unsigned long long)binds_by_context[2], (unsigned long long)binds_by_context[3],
                (unsigned long long)binds_by_slot[0], (unsigned long long)binds_by_slot[1],
                (unsigned long long)slot_wait_cycles);
  }

 private:
  uint8_t seen_[kMaxInstances] = {};
};

}  // namespace qm
