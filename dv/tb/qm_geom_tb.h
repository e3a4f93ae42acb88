// =============================================================================
// qm_geom_tb.h : geometry pipeline model for one instance
// =============================================================================
#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "qm_ref.h"

namespace qm {

struct GeomKnobs {
  double   gap_rate    = 0.1;   // probability of an idle cycle before a beat
  int      stall_instance = -1;  // this instance holds one beat back
  size_t   stall_beat     = 0;
  uint64_t stall_until    = 0;  // cycle
  size_t   late_beat      = 0;  // a later beat of the same instance held longer
  uint64_t late_until     = 0;
  bool     marker_fill    = false;  // random bits outside the sequence field of a marker
};

template <class Top>
class GeomTb {
 public:
  GeomTb(const std::vector<InputBeat> &beats, const GeomKnobs &knobs, int instance, uint64_t seed)
      : beats_(beats), knobs_(knobs), instance_(instance), rng_(seed) {}

  uint64_t first_accept = 0;
  uint64_t last_accept  = 0;
  size_t   accepted     = 0;
  std::vector<std::string> errors;
  bool done() const { return next_ >= beats_.size(); }
  bool ended() const { return ended_ || beats_.empty(); }

  void reseed(uint64_t seed) { rng_.seed(seed); }

  void reset() {
    next_ = 0;
    valid_ = false;
    accepted = 0;
    ended_ = false;
  }

  // The beats after TLAST belong to the next frame, which a new job takes
  // from where the last one ended
  void next_frame() {
    ended_ = false;
    accepted = 0;
  }

  void drive(Top &top, uint64_t cycle) {
    cycle_ = cycle;
    bool held = instance_ == knobs_.stall_instance && ((next_ == knobs_.stall_beat && cycle < knobs_.stall_until) ||
                                                       (next_ == knobs_.late_beat && cycle < knobs_.late_until));
    if (!valid_ && next_ < beats_.size() && !held &&
        !(knobs_.gap_rate > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < knobs_.gap_rate))
      valid_ = true;
    top.s_tri_tvalid = valid_ ? 1 : 0;
    if (valid_) {
      uint32_t words[8];
      beats_[next_].to_tdata(words);
      if (knobs_.marker_fill && beats_[next_].marker) fill_marker(words);
      for (int w = 0; w < 8; w++) top.s_tri_tdata[w] = words[w];
      top.s_tri_tuser = beats_[next_].marker ? 1 : 0;
      top.s_tri_tlast = beats_[next_].last ? 1 : 0;
    }
  }

  void sample(const Top &top) {
    if (ended_ && top.s_tri_tready && errors.empty())
      errors.push_back("instance " + std::to_string(instance_) + " s_tri_tready high after TLAST, cycle " +
                       std::to_string(cycle_));
    if (valid_ && top.s_tri_tready) {
      ended_ = beats_[next_].last;
      if (!accepted) first_accept = cycle_;
      last_accept = cycle_;
      accepted++;
      next_++;
      valid_ = false;
    }
  }

 private:
  // Drawn from the beat index, so the data stays stable while TVALID waits
  void fill_marker(uint32_t words[8]) const {
    std::mt19937_64 fill(0x9e3779b97f4a7c15ull * (next_ + 1) + (uint64_t)instance_);
    for (int w = 0; w < 6; w++) words[w] = (uint32_t)fill();
    words[6] = (words[6] & 0xff000000u) | ((uint32_t)fill() & 0x00ffffffu);
    words[7] = (words[7] & 0x00ffffffu) | ((uint32_t)fill() & 0xff000000u);
  }

  const std::vector<InputBeat> &beats_;
  GeomKnobs knobs_;
  int instance_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  size_t next_ = 0;
  bool valid_ = false;
  bool ended_ = false;
};

}  // namespace qm
