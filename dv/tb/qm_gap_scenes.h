// =============================================================================
// qm_gap_scenes.h : input error and sequence range scenes
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <random>
#include <vector>

#include "qm_ref.h"
#include "qm_scene_gen.h"

namespace qm {

// -----------------------------------------------------------------------------
// Input errors between valid beats
// -----------------------------------------------------------------------------
// Sequence numbers and the window are spread by eight, so that the numbers
// 8 s + 1 to 8 s + 7 belong to the instance that owns 8 s. Error beats are
// placed between the valid ones, where each drop cause can be told from the
// other and from a wrongly moved reference.
constexpr uint32_t kInputSpread = 8;

enum InputFault { kBadStateAhead, kMarkerThenRepeat, kBothFaults, kMarkerRepeat, kInputFaults };

inline Job input_rules_scene(uint64_t seed, int insts, uint8_t format) {
  Job job = random_scene(seed, insts, 400, 128, 96, format);
  job.desc.window *= kInputSpread;
  const uint8_t bad = (uint8_t)job.states.size();
  std::mt19937_64 rng(seed ^ 0x1a9e5ull);
  auto bad_state = [&] { return (uint8_t)(bad + rng() % (256 - bad)); };

  for (int i = 0; i < insts; i++) {
    std::vector<InputBeat> out;
    uint32_t prev = 0;
    bool have = false;
    for (InputBeat beat : job.stream[i]) {
      beat.seq *= kInputSpread;
      if (i == 0 && out.empty()) beat.seq = 0;

      // An error group in front of about one beat in five
      if (have && !beat.last && rng() % 5 == 0) {
        InputBeat extra = beat;
        extra.last = false;
        switch ((InputFault)(rng() % kInputFaults)) {
          case kBadStateAhead:
            // Above the next valid beat, which must still be accepted
            extra.marker = false;
            extra.seq = beat.seq + 1;
            extra.state = bad_state();
            out.push_back(extra);
            break;
          case kMarkerThenRepeat:
            extra.marker = true;
            extra.seq = prev + 1;
            out.push_back(extra);
            extra.marker = false;
            out.push_back(extra);
            prev = extra.seq;
            break;
          case kBothFaults:
            extra.marker = false;
            extra.seq = prev;
            extra.state = bad_state();
            out.push_back(extra);
            break;
          default:
            extra.marker = true;
            extra.seq = prev;
            out.push_back(extra);
            break;
        }
      }

      // Frame ends: instance 0 on a beat with both faults (cause 1 by
      // precedence), 1 on a bad state handle, 2 on a repeated marker, 3 on
      // a valid marker
      if (beat.last && have) {
        switch (i) {
          case 0:
            beat.marker = false;
            beat.seq = prev;
            beat.state = bad_state();
            break;
          case 1:
            beat.marker = false;
            beat.state = bad_state();
            break;
          case 2:
            beat.marker = true;
            beat.seq = prev;
            break;
          default:
            break;
        }
      }
      out.push_back(beat);
      if (!beat.marker && beat.state >= bad) continue;
      prev = beat.seq;
      have = true;
    }
    job.stream[i] = out;
  }
  return job;
}

// -----------------------------------------------------------------------------
// Sequence numbers at the top of the range or across 2^31
// -----------------------------------------------------------------------------
// Numbers are spread by four from base, and every stream opens with a marker
// one below its first beat, which no other stream uses. A base of zero puts
// the last end marker at 2^32 - 2.
constexpr uint32_t kSeqSpread = 4;

inline void move_sequences(Job &job, uint32_t base) {
  uint32_t top = 0;
  for (int i = 0; i < job.desc.insts; i++)
    for (const InputBeat &beat : job.stream[i]) top = std::max(top, beat.seq);
  if (!base) base = 0xfffffffeu - kSeqSpread * top;
  for (int i = 0; i < job.desc.insts; i++) {
    std::vector<InputBeat> &stream = job.stream[i];
    for (InputBeat &beat : stream) beat.seq = base + kSeqSpread * beat.seq;
    if (stream.empty()) continue;
    InputBeat lead;
    lead.marker = true;
    lead.seq = stream.front().seq - 1;
    stream.insert(stream.begin(), lead);
  }
  job.desc.window = job.desc.window >= 0xffffffffu / kSeqSpread ? 0xffffffffu : job.desc.window * kSeqSpread;
}

}  // namespace qm
