// =============================================================================
// blend_model.h : reference blend and resolve numerics
// =============================================================================
#pragma once
#include <cmath>
#include <cstdint>

namespace bm {

// -----------------------------------------------------------------------------
// Format conversions
// -----------------------------------------------------------------------------
inline double f16_value(uint16_t h) {
  int e = (h >> 10) & 31;
  int f = h & 1023;
  double sign = (h & 0x8000) ? -1.0 : 1.0;
  if (e == 31) return f ? NAN : sign * INFINITY;
  if (e == 0) return sign * std::ldexp(f, -24);
  return sign * std::ldexp(1024 + f, e - 25);
}

inline float f16_to_f32(uint16_t h) { return (float)f16_value(h); }

inline bool f16_is_nan(uint16_t h) { return ((h >> 10) & 31) == 31 && (h & 1023); }

// Rounds any double to fp16, nearest even, by scaling to the fp16 grid.
inline uint16_t to_f16(double x) {
  if (std::isnan(x)) return 0x7e00;
  uint16_t sign = std::signbit(x) ? 0x8000 : 0;
  double a = std::fabs(x);
  if (std::isinf(a)) return sign | 0x7c00;
  if (a == 0.0) return sign;
  int exp;
  std::frexp(a, &exp);  // a = m * 2^exp, m in [0.5, 1)
  int e = exp - 1;      // a in [2^e, 2^(e+1))
  if (e < -14) e = -14;
  double ulp = std::ldexp(1.0, e - 10);
  double q = std::nearbyint(a / ulp);  // exact scaling, default mode rounds to even
  double r = q * ulp;
  if (r >= 65536.0) return sign | 0x7c00;
  if (r < std::ldexp(1.0, -14)) return sign | (uint16_t)std::lround(r * std::ldexp(1.0, 24));
  std::frexp(r, &exp);
  int be = exp - 1;
  uint16_t frac = (uint16_t)std::lround((r / std::ldexp(1.0, be) - 1.0) * 1024.0);
  return sign | (uint16_t)((be + 15) << 10) | frac;
}

inline uint16_t f32_to_f16(float x) { return to_f16((double)x); }

inline uint8_t f16_to_u8(uint16_t h) {
  double v = f16_value(h);
  if (std::isnan(v) || v <= 0.0) return 0;
  if (v >= 1.0) return 255;
  return (uint8_t)std::nearbyint(v * 255.0);
}

// -----------------------------------------------------------------------------
// Blend state
// -----------------------------------------------------------------------------
struct State {
  bool discard = false;
  bool blend_en = false;
  int srcc = 0, dstc = 0, opc = 0, srca = 0, dsta = 0, opa = 0;
  int wmask = 15;
  uint16_t cst[4] = {0, 0, 0, 0};
};

enum { ZERO, ONE, SRC_COLOR, INV_SRC_COLOR, DST_COLOR, INV_DST_COLOR, SRC_ALPHA,
       INV_SRC_ALPHA, DST_ALPHA, INV_DST_ALPHA, CONST_COLOR, INV_CONST_COLOR,
       CONST_ALPHA, INV_CONST_ALPHA, SRC_ALPHA_SAT };
enum { OP_ADD, OP_SUB, OP_REV_SUB, OP_MIN, OP_MAX };

// -----------------------------------------------------------------------------
// RGBA16F
// -----------------------------------------------------------------------------
inline float factor_f(int code, int ch, const float* s, const float* d, const float* c) {
  float x_s = s[ch], x_d = d[ch], x_c = c[ch];
  float one = 1.0f;
  switch (code) {
    case ONE: return one;
    case SRC_COLOR: return x_s;
    case INV_SRC_COLOR: return one - x_s;
    case DST_COLOR: return x_d;
    case INV_DST_COLOR: return one - x_d;
    case SRC_ALPHA: return s[3];
    case INV_SRC_ALPHA: return one - s[3];
    case DST_ALPHA: return d[3];
    case INV_DST_ALPHA: return one - d[3];
    case CONST_COLOR: return x_c;
    case INV_CONST_COLOR: return one - x_c;
    case CONST_ALPHA: return c[3];
    case INV_CONST_ALPHA: return one - c[3];
    case SRC_ALPHA_SAT: {
      if (ch == 3) return one;
      float inv = one - d[3];
      return (s[3] < inv) ? s[3] : inv;
    }
    default: return 0.0f;
  }
}

inline uint64_t blend_f16(const State& st, uint64_t src, uint64_t dst) {
  uint16_t sh[4], dh[4];
  float s[4], d[4], c[4];
  for (int ch = 0; ch < 4; ch++) {
    sh[ch] = (uint16_t)(src >> (16 * ch));
    dh[ch] = (uint16_t)(dst >> (16 * ch));
    s[ch] = f16_to_f32(sh[ch]);
    d[ch] = f16_to_f32(dh[ch]);
    c[ch] = f16_to_f32(st.cst[ch]);
  }
  uint64_t out = 0;
  for (int ch = 0; ch < 4; ch++) {
    uint16_t r;
    int op = ch == 3 ? st.opa : st.opc;
    if (!((st.wmask >> ch) & 1)) {
      r = dh[ch];
    } else if (!st.blend_en) {
      r = sh[ch];
    } else if (op == OP_MIN || op == OP_MAX) {
      if (op == OP_MIN) r = (s[ch] < d[ch]) ? sh[ch] : dh[ch];
      else r = (s[ch] > d[ch]) ? sh[ch] : dh[ch];
      if (f16_is_nan(r)) r = 0x7e00;
    } else {
      volatile float fs = factor_f(ch == 3 ? st.srca : st.srcc, ch, s, d, c);
      volatile float fd = factor_f(ch == 3 ? st.dsta : st.dstc, ch, s, d, c);
      volatile float ps = s[ch] * fs;
      volatile float pd = d[ch] * fd;
      volatile float v;
      if (op == OP_SUB) v = ps - pd;
      else if (op == OP_REV_SUB) v = pd - ps;
      else v = ps + pd;
      r = std::isnan(v) ? 0x7e00 : f32_to_f16(v);
    }
    out |= (uint64_t)r << (16 * ch);
  }
  return out;
}

// -----------------------------------------------------------------------------
// RGBA8
// -----------------------------------------------------------------------------
inline int factor_u(int code, int ch, const int* s, const int* d, const int* c) {
  switch (code) {
    case ONE: return 255;
    case SRC_COLOR: return s[ch];
    case INV_SRC_COLOR: return 255 - s[ch];
    case DST_COLOR: return d[ch];
    case INV_DST_COLOR: return 255 - d[ch];
    case SRC_ALPHA: return s[3];
    case INV_SRC_ALPHA: return 255 - s[3];
    case DST_ALPHA: return d[3];
    case INV_DST_ALPHA: return 255 - d[3];
    case CONST_COLOR: return c[ch];
    case INV_CONST_COLOR: return 255 - c[ch];
    case CONST_ALPHA: return c[3];
    case INV_CONST_ALPHA: return 255 - c[3];
    case SRC_ALPHA_SAT: return ch == 3 ? 255 : std::min(s[3], 255 - d[3]);
    default: return 0;
  }
}

inline uint32_t blend_u8(const State& st, uint64_t src, uint32_t dst) {
  int s[4], d[4], c[4];
  for (int ch = 0; ch < 4; ch++) {
    s[ch] = f16_to_u8((uint16_t)(src >> (16 * ch)));
    c[ch] = f16_to_u8(st.cst[ch]);
    d[ch] = (dst >> (8 * ch)) & 255;
  }
  uint32_t out = 0;
  for (int ch = 0; ch < 4; ch++) {
    int r;
    int op = ch == 3 ? st.opa : st.opc;
    if (!((st.wmask >> ch) & 1)) {
      r = d[ch];
    } else if (!st.blend_en) {
      r = s[ch];
    } else if (op == OP_MIN) {
      r = std::min(s[ch], d[ch]);
    } else if (op == OP_MAX) {
      r = std::max(s[ch], d[ch]);
    } else {
      int ps = s[ch] * factor_u(ch == 3 ? st.srca : st.srcc, ch, s, d, c);
      int pd = d[ch] * factor_u(ch == 3 ? st.dsta : st.dstc, ch, s, d, c);
      int v = op == OP_SUB ? ps - pd : op == OP_REV_SUB ? pd - ps : ps + pd;
      if (v < 0) v = 0;
      r = std::min((v + 127) / 255, 255);
    }
    out |= (uint32_t)r << (8 * ch);
  }
  return out;
}

// -----------------------------------------------------------------------------
// Resolve
// -----------------------------------------------------------------------------
inline uint32_t resolve_u8(const uint32_t* smp) {
  uint32_t out = 0;
  for (int ch = 0; ch < 4; ch++) {
    int sum = 2;
    for (int k = 0; k < 4; k++) sum += (smp[k] >> (8 * ch)) & 255;
    out |= (uint32_t)(sum / 4) << (8 * ch);
  }
  return out;
}

inline uint64_t resolve_f16(const uint64_t* smp) {
  uint64_t out = 0;
  for (int ch = 0; ch < 4; ch++) {
    double sum = 0.0;
    bool nan = false;
    for (int k = 0; k < 4; k++) {
      uint16_t h = (uint16_t)(smp[k] >> (16 * ch));
      if (f16_is_nan(h)) nan = true;
      sum += f16_value(h);
    }
    uint16_t r = (nan || std::isnan(sum)) ? 0x7e00 : to_f16(sum * 0.25);
    out |= (uint64_t)r << (16 * ch);
  }
  return out;
}

}  // namespace bm
