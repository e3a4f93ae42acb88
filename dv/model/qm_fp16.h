// =============================================================================
// qm_fp16.h : half and single precision bit-level helpers
// =============================================================================
#pragma once

#include <cstdint>
#include <cstring>

namespace qm {

inline uint32_t f32_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

inline float f32_from_bits(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

inline bool f16_is_nan(uint16_t h) { return (h & 0x7c00) == 0x7c00 && (h & 0x03ff) != 0; }
inline bool f16_is_inf(uint16_t h) { return (h & 0x7fff) == 0x7c00; }

// Widening is exact
inline float f16_to_f32(uint16_t h) {
  uint32_t sign = (uint32_t)(h >> 15) << 31;
  uint32_t exponent = (h >> 10) & 0x1f;
  uint32_t mantissa = h & 0x3ff;
  if (exponent == 0x1f) return f32_from_bits(sign | 0x7f800000u | (mantissa << 13));
  if (exponent == 0) {
    if (mantissa == 0) return f32_from_bits(sign);
    float magnitude = (float)mantissa * (1.0f / 16777216.0f);
    return sign ? -magnitude : magnitude;
  }
  return f32_from_bits(sign | ((exponent + 112) << 23) | (mantissa << 13));
}

// -----------------------------------------------------------------------------
// Round a sign and an exact binary fraction to fp16, nearest even
// -----------------------------------------------------------------------------
// The value is magnitude * 2^scale with an unsigned 128-bit magnitude.
inline uint16_t f16_round(bool negative, unsigned __int128 magnitude, int scale) {
  uint16_t sign = negative ? 0x8000 : 0;
  if (magnitude == 0) return sign;

  int msb = 127;
  while (!((magnitude >> msb) & 1)) msb--;
  int exponent = msb + scale;

  // Target LSB weight: 2^(exponent - 10) for normals, 2^-24 for denormals
  int lsb_weight = exponent < -14 ? -24 : exponent - 10;
  int shift = lsb_weight - scale;
  unsigned __int128 kept;
  if (shift <= 0) {
    kept = magnitude << (-shift);
  } else if (shift > 127) {
    return sign;
  } else {
    kept = magnitude >> shift;
    unsigned __int128 rest = magnitude - (kept << shift);
    unsigned __int128 half = (unsigned __int128)1 << (shift - 1);
    if (rest > half || (rest == half && (kept & 1))) kept++;
  }

  // kept is the significand at the LSB weight, possibly carried to 2^11
  // At 2^-24 the subnormal and first two normal codes count up in steps of
  // one, so a carry to 0x800 is the code of 2^-13 and needs no renormalizing.
  if (lsb_weight == -24) return sign | (uint16_t)kept;
  if (kept >= 0x800) {
    kept >>= 1;
    lsb_weight++;
  }
  int biased = lsb_weight + 10 + 15;
  if (biased >= 31) return sign | 0x7c00;
  return sign | (uint16_t)((biased << 10) | (kept & 0x3ff));
}

// Narrowing with one rounding to nearest even. A NaN keeps its sign and
// becomes quiet.
inline uint16_t f32_to_f16(float value) {
  uint32_t bits = f32_bits(value);
  bool negative = bits >> 31;
  uint32_t exponent = (bits >> 23) & 0xff;
  uint32_t mantissa = bits & 0x7fffff;
  if (exponent == 0xff) {
    if (mantissa) return (negative ? 0x8000 : 0) | 0x7e00;
    return (negative ? 0x8000 : 0) | 0x7c00;
  }
  if (exponent == 0) return f16_round(negative, mantissa, -149);
  return f16_round(negative, mantissa | 0x800000u, (int)exponent - 150);
}

// Exact value of a finite fp16 as an integer multiple of 2^-24
inline int64_t f16_fixed24(uint16_t h) {
  uint32_t exponent = (h >> 10) & 0x1f;
  int64_t mantissa = h & 0x3ff;
  int64_t magnitude = exponent == 0 ? mantissa : ((mantissa | 0x400) << (exponent - 1));
  return (h & 0x8000) ? -magnitude : magnitude;
}

}  // namespace qm
