// =============================================================================
// zs_ref.h : depth and stencil rules and state entries for tests
// =============================================================================
#pragma once
#include <cstdint>
#include <random>

namespace zsref {

enum { CMP_NEVER, CMP_LESS, CMP_EQUAL, CMP_LEQUAL, CMP_GREATER, CMP_NOTEQUAL, CMP_GEQUAL,
       CMP_ALWAYS };
enum { SOP_KEEP, SOP_ZERO, SOP_REPLACE, SOP_INCR_SAT, SOP_DECR_SAT, SOP_INVERT, SOP_INCR_WRAP,
       SOP_DECR_WRAP };

struct Face {
  int func = CMP_ALWAYS, ref = 0, rmask = 0xff, wmask = 0xff;
  int fail = SOP_KEEP, zfail = SOP_KEEP, zpass = SOP_KEEP;
};

struct State {
  bool scis = false;
  int sx0 = 0, sy0 = 0, sx1 = 0, sy1 = 0;
  bool ztest = true;
  int zfunc = CMP_LESS;
  bool zwrite = true;
  bool sten = false;
  Face front, back;
  bool discard = false, zout = false;
};

inline bool compare(int func, uint32_t a, uint32_t b) {
  switch (func) {
    case CMP_NEVER: return false;
    case CMP_LESS: return a < b;
    case CMP_EQUAL: return a == b;
    case CMP_LEQUAL: return a <= b;
    case CMP_GREATER: return a > b;
    case CMP_NOTEQUAL: return a != b;
    case CMP_GEQUAL: return a >= b;
    default: return true;
  }
}

inline uint8_t stencil_op(int op, uint8_t s, uint8_t ref) {
  switch (op) {
    case SOP_KEEP: return s;
    case SOP_ZERO: return 0;
    case SOP_REPLACE: return ref;
    case SOP_INCR_SAT: return s == 255 ? 255 : s + 1;
    case SOP_DECR_SAT: return s == 0 ? 0 : s - 1;
    case SOP_INVERT: return ~s;
    case SOP_INCR_WRAP: return s + 1;
    default: return s - 1;
  }
}

// One sample through stencil and depth. Returns true when both pass.
inline bool test_sample(const State& st, bool front, uint32_t z, uint32_t& dz, uint8_t& ds) {
  const Face& f = front ? st.front : st.back;
  bool spass = !st.sten || compare(f.func, f.ref & f.rmask, ds & f.rmask);
  bool zpass = !st.ztest || compare(st.zfunc, z, dz);
  if (st.sten) {
    int op = !spass ? f.fail : (!zpass ? f.zfail : f.zpass);
    uint8_t nv = stencil_op(op, ds, (uint8_t)f.ref);
    ds = (ds & ~f.wmask) | (nv & f.wmask);
  }
  if (spass && zpass && st.ztest && st.zwrite) dz = z;
  return spass && zpass;
}

// 256-bit state entry as eight 32-bit words
inline void put(uint32_t* w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t bit = (v >> i) & 1;
    w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (bit << (b % 32));
  }
}

inline uint64_t face_bits(const Face& f) {
  return (uint64_t)f.func | ((uint64_t)f.ref << 3) | ((uint64_t)f.rmask << 11) |
         ((uint64_t)f.wmask << 19) | ((uint64_t)f.fail << 27) | ((uint64_t)f.zfail << 30) |
         ((uint64_t)f.zpass << 33);
}

inline void encode(const State& st, uint32_t* w) {
  for (int i = 0; i < 8; i++) w[i] = 0;
  put(w, 3, 1, st.scis);
  put(w, 4, 14, st.sx0);
  put(w, 18, 14, st.sy0);
  put(w, 32, 14, st.sx1);
  put(w, 46, 14, st.sy1);
  put(w, 60, 1, st.ztest);
  put(w, 61, 3, st.zfunc);
  put(w, 64, 1, st.zwrite);
  put(w, 65, 1, st.sten);
  put(w, 66, 36, face_bits(st.front));
  put(w, 102, 36, face_bits(st.back));
  put(w, 138, 1, st.discard);
  put(w, 139, 1, st.zout);
}

inline Face random_face(std::mt19937_64& rng, bool keep_bias) {
  Face f;
  f.func = rng() % 8;
  f.ref = rng() % 256;
  f.rmask = (rng() % 3) ? 0xff : (int)(rng() % 256);
  f.wmask = (rng() % 3) ? 0xff : (int)(rng() % 256);
  f.fail = (keep_bias && rng() % 2) ? SOP_KEEP : (int)(rng() % 8);
  f.zfail = (keep_bias && rng() % 2) ? SOP_KEEP : (int)(rng() % 8);
  f.zpass = rng() % 8;
  return f;
}

}  // namespace zsref
