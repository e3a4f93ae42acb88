// =============================================================================
// qm_tb_bits.h : bit fields on wide port words
// =============================================================================
#pragma once

#include <cstdint>

namespace qm {

// Works on VlWide and on plain uint32_t arrays, up to 64 bits, one word
// piece at a time
template <class Wide>
uint64_t wide_get(const Wide &wide, int lsb, int width) {
  uint64_t value = 0;
  for (int done = 0; done < width;) {
    int bit = lsb + done, shift = bit & 31;
    int take = width - done < 32 - shift ? width - done : 32 - shift;
    uint64_t mask = take == 32 ? 0xffffffffull : (1ull << take) - 1;
    value |= (((uint64_t)wide[bit >> 5] >> shift) & mask) << done;
    done += take;
  }
  return value;
}

template <class Wide>
void wide_set(Wide &wide, int lsb, int width, uint64_t value) {
  for (int done = 0; done < width;) {
    int bit = lsb + done, shift = bit & 31;
    int take = width - done < 32 - shift ? width - done : 32 - shift;
    uint64_t mask = take == 32 ? 0xffffffffull : (1ull << take) - 1;
    uint32_t field = (uint32_t)(mask << shift);
    wide[bit >> 5] = (wide[bit >> 5] & ~field) | ((uint32_t)(((value >> done) & mask) << shift) & field);
    done += take;
  }
}

template <class Wide>
void wide_clear(Wide &wide, int words) {
  for (int w = 0; w < words; w++) wide[w] = 0;
}

}  // namespace qm
