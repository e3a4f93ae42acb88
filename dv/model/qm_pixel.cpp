// =============================================================================
// qm_pixel.cpp : depth, stencil, blend, format conversion and resolve
// =============================================================================
#include <algorithm>

#include "qm_ref.h"

namespace qm {

// -----------------------------------------------------------------------------
// Depth and stencil
// -----------------------------------------------------------------------------
bool depth_compare(uint8_t func, uint32_t incoming, uint32_t stored) {
  switch (func & 7) {
    case 0:  return false;
    case 1:  return incoming < stored;
    case 2:  return incoming == stored;
    case 3:  return incoming <= stored;
    case 4:  return incoming > stored;
    case 5:  return incoming != stored;
    case 6:  return incoming >= stored;
    default: return true;
  }
}

uint8_t stencil_op(uint8_t op, uint8_t stored, uint8_t ref) {
  switch (op & 7) {
    case 0:  return stored;
    case 1:  return 0;
    case 2:  return ref;
    case 3:  return stored == 0xff ? 0xff : (uint8_t)(stored + 1);
    case 4:  return stored == 0 ? 0 : (uint8_t)(stored - 1);
    case 5:  return (uint8_t)~stored;
    case 6:  return (uint8_t)(stored + 1);
    default: return (uint8_t)(stored - 1);
  }
}

// -----------------------------------------------------------------------------
// Exact sums for the RGBA16F resolve
// -----------------------------------------------------------------------------
namespace {

constexpr uint16_t kCanonicalNan = 0x7e00;

// negative gives the sign of an infinity or of a zero
struct Exact {
  enum Kind { kFinite, kInf, kNan } kind = kFinite;
  bool negative = false;
  __int128 value = 0;
};

bool exact_zero(const Exact &x) { return x.kind == Exact::kFinite && x.value == 0; }

Exact exact_of_f16(uint16_t h) {
  Exact e;
  if (f16_is_nan(h)) {
    e.kind = Exact::kNan;
  } else if (f16_is_inf(h)) {
    e.kind = Exact::kInf;
    e.negative = h & 0x8000;
  } else {
    e.value = f16_fixed24(h);
    e.negative = h & 0x8000;
  }
  return e;
}

Exact exact_add(const Exact &a, const Exact &b) {
  Exact e;
  if (a.kind == Exact::kNan || b.kind == Exact::kNan) {
    e.kind = Exact::kNan;
  } else if (a.kind == Exact::kInf && b.kind == Exact::kInf) {
    if (a.negative != b.negative)
      e.kind = Exact::kNan;
    else
      e = a;
  } else if (a.kind == Exact::kInf) {
    e = a;
  } else if (b.kind == Exact::kInf) {
    e = b;
  } else {
    e.value = a.value + b.value;
    e.negative = exact_zero(a) && exact_zero(b) && a.negative && b.negative;
  }
  return e;
}

uint16_t exact_to_f16(const Exact &e, int scale) {
  if (e.kind == Exact::kNan) return kCanonicalNan;
  if (e.kind == Exact::kInf) return e.negative ? 0xfc00 : 0x7c00;
  if (e.value == 0) return e.negative ? 0x8000 : 0;
  bool negative = e.value < 0;
  unsigned __int128 magnitude = negative ? (unsigned __int128)(-e.value) : (unsigned __int128)e.value;
  return f16_round(negative, magnitude, scale);
}

}  // namespace

// -----------------------------------------------------------------------------
// RGBA16F blend
// -----------------------------------------------------------------------------
// Each step is one binary32 operation in round to nearest even. Builds must
// keep -ffp-contract=off, because a fused multiply-add rounds once where the
// blend rounds twice.
static float one_minus(float x) {
  volatile float difference = 1.0f - x;
  return difference;
}

static float factor32(uint8_t factor, int channel, const float src[4], const float dst[4],
                      const float cst[4]) {
  switch (factor) {
    case 1:  return 1.0f;
    case 2:  return src[channel];
    case 3:  return one_minus(src[channel]);
    case 4:  return dst[channel];
    case 5:  return one_minus(dst[channel]);
    case 6:  return src[3];
    case 7:  return one_minus(src[3]);
    case 8:  return dst[3];
    case 9:  return one_minus(dst[3]);
    case 10: return cst[channel];
    case 11: return one_minus(cst[channel]);
    case 12: return cst[3];
    case 13: return one_minus(cst[3]);
    case 14: {
      if (channel == 3) return 1.0f;
      float inverse = one_minus(dst[3]);
      return src[3] < inverse ? src[3] : inverse;
    }
    default: return 0.0f;
  }
}

static uint16_t store16(float value) {
  uint16_t h = f32_to_f16(value);
  return f16_is_nan(h) ? kCanonicalNan : h;
}

uint16_t blend_channel16(uint8_t op, uint8_t src_factor, uint8_t dst_factor, int channel,
                         const uint16_t src[4], const uint16_t dst[4], const uint16_t cst[4]) {
  float s[4], d[4], c[4];
  for (int k = 0; k < 4; k++) {
    s[k] = f16_to_f32(src[k]);
    d[k] = f16_to_f32(dst[k]);
    c[k] = f16_to_f32(cst[k]);
  }
  if (op == 3 || op == 4) {
    bool take_src = op == 3 ? s[channel] < d[channel] : s[channel] > d[channel];
    uint16_t pick = take_src ? src[channel] : dst[channel];
    return f16_is_nan(pick) ? kCanonicalNan : pick;
  }

  volatile float ps = s[channel] * factor32(src_factor, channel, s, d, c);
  volatile float pd = d[channel] * factor32(dst_factor, channel, s, d, c);
  volatile float result;
  switch (op) {
    case 1:  result = ps - pd; break;
    case 2:  result = pd - ps; break;
    default: result = ps + pd; break;
  }
  return store16(result);
}

uint64_t blend_rgba16f(const StateEntry &st, uint64_t src, uint64_t dst) {
  uint16_t s[4], d[4];
  for (int c = 0; c < 4; c++) {
    s[c] = (uint16_t)(src >> (16 * c));
    d[c] = (uint16_t)(dst >> (16 * c));
  }
  uint64_t out = 0;
  for (int c = 0; c < 4; c++) {
    bool alpha = c == 3;
    uint16_t r = blend_channel16(alpha ? st.opa : st.opc, alpha ? st.srca : st.srcc,
                                 alpha ? st.dsta : st.dstc, c, s, d, st.constant);
    out |= (uint64_t)r << (16 * c);
  }
  return out;
}

// -----------------------------------------------------------------------------
// RGBA8
// -----------------------------------------------------------------------------
uint8_t f16_to_unorm8(uint16_t h) {
  if (f16_is_nan(h) || (h & 0x8000)) return 0;
  if (f16_is_inf(h)) return 255;
  int64_t fixed = f16_fixed24(h);
  if (fixed >= (1 << 24)) return 255;
  int64_t scaled = fixed * 255;
  int64_t q = scaled >> 24;
  int64_t rest = scaled - (q << 24);
  if (rest > (1 << 23) || (rest == (1 << 23) && (q & 1))) q++;
  return (uint8_t)q;
}

uint32_t rgba16f_to_rgba8(uint64_t color) {
  uint32_t out = 0;
  for (int c = 0; c < 4; c++) out |= (uint32_t)f16_to_unorm8((uint16_t)(color >> (16 * c))) << (8 * c);
  return out;
}

// Unorm8 blend on the 0 to 255 factor scale
static int factor8(uint8_t factor, int channel, const int src[4], const int dst[4], const int cst[4]) {
  switch (factor) {
    case 0:  return 0;
    case 1:  return 255;
    case 2:  return src[channel];
    case 3:  return 255 - src[channel];
    case 4:  return dst[channel];
    case 5:  return 255 - dst[channel];
    case 6:  return src[3];
    case 7:  return 255 - src[3];
    case 8:  return dst[3];
    case 9:  return 255 - dst[3];
    case 10: return cst[channel];
    case 11: return 255 - cst[channel];
    case 12: return cst[3];
    case 13: return 255 - cst[3];
    case 14: return channel == 3 ? 255 : std::min(src[3], 255 - dst[3]);
    default: return 0;
  }
}

uint32_t blend_rgba8(const StateEntry &st, uint64_t src16, uint32_t dst) {
  int s[4], d[4], k[4];
  uint32_t src8 = rgba16f_to_rgba8(src16);
  for (int c = 0; c < 4; c++) {
    s[c] = (src8 >> (8 * c)) & 0xff;
    d[c] = (dst >> (8 * c)) & 0xff;
    k[c] = f16_to_unorm8(st.constant[c]);
  }
  uint32_t out = 0;
  for (int c = 0; c < 4; c++) {
    bool alpha = c == 3;
    uint8_t op = alpha ? st.opa : st.opc;
    int result;
    if (op == 3) {
      result = std::min(s[c], d[c]);
    } else if (op == 4) {
      result = std::max(s[c], d[c]);
    } else {
      int sp = s[c] * factor8(alpha ? st.srca : st.srcc, c, s, d, k);
      int dp = d[c] * factor8(alpha ? st.dsta : st.dstc, c, s, d, k);
      int sum = op == 1 ? sp - dp : op == 2 ? dp - sp : sp + dp;
      result = std::min((std::max(sum, 0) + 127) / 255, 255);
    }
    out |= (uint32_t)result << (8 * c);
  }
  return out;
}

// -----------------------------------------------------------------------------
// Resolve
// -----------------------------------------------------------------------------
uint32_t resolve_rgba8(const uint32_t samples[4]) {
  uint32_t out = 0;
  for (int c = 0; c < 4; c++) {
    uint32_t sum = 2;
    for (int k = 0; k < 4; k++) sum += (samples[k] >> (8 * c)) & 0xff;
    out |= (sum >> 2) << (8 * c);
  }
  return out;
}

uint64_t resolve_rgba16f(const uint64_t samples[4]) {
  uint64_t out = 0;
  for (int c = 0; c < 4; c++) {
    Exact sum = exact_of_f16((uint16_t)(samples[0] >> (16 * c)));
    for (int k = 1; k < 4; k++) sum = exact_add(sum, exact_of_f16((uint16_t)(samples[k] >> (16 * c))));
    out |= (uint64_t)exact_to_f16(sum, -26) << (16 * c);
  }
  return out;
}

}  // namespace qm
