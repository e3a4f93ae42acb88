// =============================================================================
// qm_tb_bits.h : bit fields on wide port words
// =============================================================================
#pragma once

#include <cstdint>

namespace qm {

// Works on VlWide and on plain uint32_t arrays
template <class Wide>
uint64_t wide_get(const Wide &wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((wide[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

template <class Wide>
void wide_set(Wide &wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1)
      wide[bit >> 5] |= mask;
    else
      wide[bit >> 5] &= ~mask;
  }
}

template <class Wide>
void wide_clear(Wide &wide, int words) {
  for (int w = 0; w < words; w++) wide[w] = 0;
}

}  // namespace qm
