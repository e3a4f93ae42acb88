// =============================================================================
// qm_shader_fn.h : deterministic shader function, testbench and model
// =============================================================================
#pragma once

#include <cstdint>

#include "qm_fp16.h"

namespace qm {

struct ShaderKnobs {
  uint64_t seed             = 1;
  float    color_min        = 0.0f;
  float    color_max        = 1.0f;
  float    alpha_min        = 0.0f;
  float    alpha_max        = 1.0f;
  double   special_rate     = 0.0;   // per channel: NaN, Inf, denormal, negative, large
  double   discard_rate     = 0.0;   // per pixel, states that may discard
  double   bad_discard_rate = 0.0;   // per pixel, states that may not
  uint32_t depth_min        = 0;
  uint32_t depth_max        = 0xffffff;
};

struct PixelShade {
  uint16_t rgba[4];
  uint32_t depth;
  bool     discard;
};

inline uint64_t shader_mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

inline uint64_t shader_hash(const ShaderKnobs &knobs, uint32_t seq, uint8_t state, uint32_t x,
                            uint32_t y, uint32_t salt) {
  uint64_t h = shader_mix(knobs.seed ^ ((uint64_t)salt << 56));
  h = shader_mix(h ^ seq ^ ((uint64_t)state << 32));
  return shader_mix(h ^ x ^ ((uint64_t)y << 20));
}

inline double shader_unit(uint64_t h) { return (double)(h >> 11) * (1.0 / 9007199254740992.0); }

inline uint16_t shader_special(uint64_t h) {
  uint16_t sign = (h & 1) ? 0x8000 : 0;
  switch ((h >> 1) % 8) {
    case 0:  return 0x7e00 | sign;                          // quiet NaN
    case 1:  return 0x7c01 | (uint16_t)((h >> 8) & 0x1ff);  // signalling NaN
    case 2:  return 0x7c00 | sign;                          // infinity
    case 3:  return sign | (uint16_t)(1 + ((h >> 8) % 0x3ff));  // denormal
    case 4:  return 0x8000;                                 // negative zero
    case 5:  return 0x7bff | sign;                          // largest finite
    case 6:  return 0x8000 | (uint16_t)(0x0400 + ((h >> 8) % 0x7800));  // negative normal
    default: return sign | (uint16_t)(0x3c00 + ((h >> 8) % 0x0800));   // 1 to 4
  }
}

// Same (seq, state, x, y) always gives the same pixel, whatever the quad
// or the return order.
inline PixelShade shade_pixel(const ShaderKnobs &knobs, uint32_t seq, uint8_t state,
                              bool state_discards, uint32_t x, uint32_t y) {
  PixelShade out;
  for (int c = 0; c < 4; c++) {
    uint64_t h = shader_hash(knobs, seq, state, x, y, (uint32_t)c);
    if (knobs.special_rate > 0 && shader_unit(shader_mix(h ^ 0x5a)) < knobs.special_rate) {
      out.rgba[c] = shader_special(shader_mix(h ^ 0xa5));
      continue;
    }
    float lo = c == 3 ? knobs.alpha_min : knobs.color_min;
    float hi = c == 3 ? knobs.alpha_max : knobs.color_max;
    out.rgba[c] = f32_to_f16((float)(lo + shader_unit(h) * (hi - lo)));
  }

  uint64_t hd = shader_hash(knobs, seq, state, x, y, 4);
  uint64_t span = (uint64_t)knobs.depth_max - knobs.depth_min + 1;
  out.depth = (uint32_t)(knobs.depth_min + hd % span) & 0xffffff;

  double rate = state_discards ? knobs.discard_rate : knobs.bad_discard_rate;
  out.discard = rate > 0 && shader_unit(shader_hash(knobs, seq, state, x, y, 5)) < rate;
  return out;
}

}  // namespace qm
