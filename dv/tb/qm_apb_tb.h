// =============================================================================
// qm_apb_tb.h : APB master for the register port
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>

namespace qm {

struct ApbResult {
  uint16_t addr;
  uint32_t data;
  bool     write;
  bool     slverr;
  uint64_t cycle;
};

template <class Top>
class ApbTb {
 public:
  std::deque<ApbResult> results;
  uint64_t last_done = 0;

  void write(uint16_t addr, uint32_t data) { queue_.push_back({addr, data, true, false, 0}); }
  void read(uint16_t addr) { queue_.push_back({addr, 0, false, false, 0}); }
  bool idle() const { return queue_.empty() && phase_ == kIdle; }

  void reset() {
    queue_.clear();
    phase_ = kIdle;
  }

  void drive(Top &top, uint64_t cycle) {
    cycle_ = cycle;
    if (phase_ == kIdle && !queue_.empty()) phase_ = kSetup;
    top.psel    = phase_ != kIdle;
    top.penable = phase_ == kAccess;
    if (phase_ != kIdle) {
      const ApbResult &op = queue_.front();
      top.pwrite = op.write;
      top.paddr  = op.addr;
      top.pwdata = op.data;
    }
  }

  void sample(const Top &top) {
    if (phase_ == kSetup) {
      phase_ = kAccess;
    } else if (phase_ == kAccess && top.pready) {
      ApbResult done = queue_.front();
      queue_.pop_front();
      if (!done.write) done.data = top.prdata;
      done.slverr = top.pslverr;
      done.cycle = cycle_;
      results.push_back(done);
      last_done = cycle_;
      phase_ = kIdle;
    }
  }

 private:
  enum Phase { kIdle, kSetup, kAccess };
  std::deque<ApbResult> queue_;
  Phase phase_ = kIdle;
  uint64_t cycle_ = 0;
};

}  // namespace qm
