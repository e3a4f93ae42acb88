// =============================================================================
// raster_tb.cpp : qm_raster unit test against a C++ coverage model
// =============================================================================
#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vqm_raster.h"
#include "../zs/zs_ref.h"

using namespace zsref;
typedef __int128 i128;

// -----------------------------------------------------------------------------
// Field positions (interface beat layouts)
// -----------------------------------------------------------------------------
static const int SU_KIND = 0, SU_CTX = 3, SU_TX = 5, SU_TY = 13, SU_SEQ = 21, SU_STATE = 53,
                 SU_FRONT = 61, SU_FLAGS = 62, SU_E0 = 70, SU_ZA = 394, SU_ZB = 442, SU_ZC = 490,
                 SU_ZMIN = 538, SU_ZMAX = 562;
static const int ST_STAMP = 70, ST_MASK = 76, ST_DEPTH = 140;
static const int KIND_TRI = 0, KIND_TILE_START = 1, KIND_TILE_END = 2;
static const int SPOS_X[4] = {6, 14, 2, 10};
static const int SPOS_Y[4] = {2, 6, 10, 14};
static const uint32_t ZMAXV = (1u << 24) - 1;

template <class W>
static void wset(W& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t bit = (v >> i) & 1;
    w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (bit << (b % 32));
  }
}

template <class W>
static uint64_t wget(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

static int mask_bit(int px, int py, int s) {
  return 16 * (2 * (py / 2) + px / 2) + 4 * (2 * (py % 2) + px % 2) + s;
}

// -----------------------------------------------------------------------------
// Reference primitive
// -----------------------------------------------------------------------------
struct Item {
  int kind = KIND_TRI;
  int ctx = 0, tx = 0, ty = 0, state = 0, flags = 0;
  uint32_t seq = 0;
  bool front = true;
  int64_t a[3], b[3];
  i128 c[3];
  uint64_t za = 0, zb = 0, zc = 0;
  uint32_t zmin = 0, zmax = ZMAXV;
  // Reference result per stamp
  uint64_t mask[64];
  uint32_t depth[64][64];
};

struct Tb {
  Vqm_raster* dut;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  long checks = 0;
  int errors = 0;
  int width = 200, height = 150;
  State states[256];
  // Depth buffer per context, sample 4 (32 y + x) + s
  uint32_t zbuf[4][4096];
  uint8_t sbuf[4][4096];

  std::deque<Item> to_send;
  std::deque<Item> expected;
  bool have_current = false;
  Item current;
  std::vector<int> cur_stamps;
  std::map<int, bool> cur_seen;
  std::deque<std::pair<int, int>> reports;  // (ctx, block)
  std::deque<int> pending_report_stamps;
  int ready_pct = 80, valid_pct = 80;
  long stamps_out = 0, rejected_blocks = 0, emitted_prims = 0, narrow_sent = 0;
  uint64_t first_stamp_cycle = 0, last_stamp_cycle = 0;

  void fail(const char* msg) {
    if (errors < 20) printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, msg);
    errors++;
  }

  // ---------------------------------------------------------------------------
  // Edge setup per interface 10.2, at the tile origin
  // ---------------------------------------------------------------------------
  bool make_edges(Item& it, int64_t x[3], int64_t y[3]) {
    i128 area = (i128)(x[1] - x[0]) * (y[2] - y[0]) - (i128)(x[2] - x[0]) * (y[1] - y[0]);
    if (area == 0) return false;
    if (area < 0) {
      std::swap(x[1], x[2]);
      std::swap(y[1], y[2]);
    }
    const int ea[3] = {1, 2, 0}, eb[3] = {2, 0, 1};
    int64_t x0 = 8192LL * it.tx, y0 = 8192LL * it.ty;
    for (int e = 0; e < 3; e++) {
      int64_t xa = x[ea[e]], ya = y[ea[e]], xb = x[eb[e]], yb = y[eb[e]];
      int64_t A = ya - yb, B = xb - xa;
      i128 C = (i128)xa * yb - (i128)xb * ya;
      bool tl = A > 0 || (A == 0 && B > 0);
      C += (i128)A * x0 + (i128)B * y0;
      if (!tl) C -= 1;
      it.a[e] = A;
      it.b[e] = B;
      it.c[e] = C;
    }
    return true;
  }

  bool inside_pixel(const Item& it, int px, int py) {
    int x = 32 * it.tx + px, y = 32 * it.ty + py;
    if (x >= width || y >= height) return false;
    const State& st = states[it.state];
    if (st.scis && (x < st.sx0 || x >= st.sx1 || y < st.sy0 || y >= st.sy1)) return false;
    return true;
  }

  uint32_t sample_depth(const Item& it, int u16, int v16) {
    uint64_t t = (it.zc + it.za * (uint64_t)u16 + it.zb * (uint64_t)v16) & ((1ULL << 48) - 1);
    int64_t ts = (t & (1ULL << 47)) ? (int64_t)(t | ~((1ULL << 48) - 1)) : (int64_t)t;
    int64_t z = (ts + (1LL << 19)) >> 20;  // arithmetic shift is floor
    if (z < 0) z = 0;
    if (z > ZMAXV) z = ZMAXV;
    return (uint32_t)z;
  }

  void reference(Item& it) {
    for (int st = 0; st < 64; st++) {
      it.mask[st] = 0;
      int sx = st % 8, sy = st / 8;
      for (int py = 0; py < 4; py++)
        for (int px = 0; px < 4; px++)
          for (int s = 0; s < 4; s++) {
            int pxt = 4 * sx + px, pyt = 4 * sy + py;
            int64_t u = 256 * pxt + 16 * SPOS_X[s], v = 256 * pyt + 16 * SPOS_Y[s];
            bool cov = inside_pixel(it, pxt, pyt);
            for (int e = 0; e < 3; e++)
              if (it.c[e] + (i128)it.a[e] * u + (i128)it.b[e] * v < 0) cov = false;
            int bit = mask_bit(px, py, s);
            if (cov) it.mask[st] |= 1ULL << bit;
            it.depth[st][bit] = sample_depth(it, 16 * pxt + SPOS_X[s], 16 * pyt + SPOS_Y[s]);
          }
    }
  }

  // Exact depth bounds over the covered samples
  void bounds(Item& it) {
    uint32_t lo = ZMAXV, hi = 0;
    bool any = false;
    for (int st = 0; st < 64; st++)
      for (int i = 0; i < 64; i++)
        if (it.mask[st] >> i & 1) {
          any = true;
          lo = std::min(lo, it.depth[st][i]);
          hi = std::max(hi, it.depth[st][i]);
        }
    if (!any) lo = hi = (uint32_t)(rng() % (ZMAXV + 1));
    it.zmin = lo;
    it.zmax = hi;
  }

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  uint32_t seq = 1;

  Item token(int kind, int ctx, int tx, int ty) {
    Item it;
    it.kind = kind;
    it.ctx = ctx;
    it.tx = tx;
    it.ty = ty;
    it.seq = seq;
    it.flags = rng() % 256;
    it.state = rng() % 256;
    it.front = rng() % 2;
    for (int e = 0; e < 3; e++) it.a[e] = it.b[e] = 0, it.c[e] = 0;
    return it;
  }

  bool tri(Item& it, int ctx, int tx, int ty, int state, int spread, uint32_t zcenter, int grad) {
    it.kind = KIND_TRI;
    it.ctx = ctx;
    it.tx = tx;
    it.ty = ty;
    it.state = state;
    it.front = rng() % 2;
    it.flags = 0;
    int64_t x[3], y[3];
    int64_t cx = 8192LL * tx + 4096, cy = 8192LL * ty + 4096;
    for (int i = 0; i < 3; i++) {
      x[i] = cx + (int64_t)(rng() % (2 * spread + 1)) - spread;
      y[i] = cy + (int64_t)(rng() % (2 * spread + 1)) - spread;
      if (rng() % 8 == 0) x[i] = (x[i] / 256) * 256;  // on pixel corners
      if (rng() % 8 == 0) y[i] = (y[i] / 2048) * 2048;
    }
    if (!make_edges(it, x, y)) return false;
    it.seq = seq++;
    it.za = (uint64_t)((int64_t)(rng() % (2 * grad + 1)) - grad) & ((1ULL << 48) - 1);
    it.zb = (uint64_t)((int64_t)(rng() % (2 * grad + 1)) - grad) & ((1ULL << 48) - 1);
    it.zc = ((uint64_t)zcenter << 20) - (uint64_t)256 * it.za - (uint64_t)256 * it.zb;
    it.zc &= (1ULL << 48) - 1;
    reference(it);
    bounds(it);
    return true;
  }

  // Full-tile triangle at constant depth
  void cover(Item& it, int ctx, int tx, int ty, int state, uint32_t z) {
    it.kind = KIND_TRI;
    it.ctx = ctx;
    it.tx = tx;
    it.ty = ty;
    it.state = state;
    it.front = true;
    it.flags = 0;
    int64_t x0 = 8192LL * tx, y0 = 8192LL * ty;
    int64_t x[3] = {x0 - 8192, x0 + 3 * 8192, x0 - 8192};
    int64_t y[3] = {y0 - 8192, y0 - 8192, y0 + 3 * 8192};
    make_edges(it, x, y);
    it.seq = seq++;
    it.za = it.zb = 0;
    it.zc = (uint64_t)z << 20;
    reference(it);
    bounds(it);
  }

  // ---------------------------------------------------------------------------
  // Port drive
  // ---------------------------------------------------------------------------
  void drive_item(const Item& it) {
    for (int i = 0; i < 19; i++) dut->su_ra_data[i] = 0;
    wset(dut->su_ra_data, SU_KIND, 3, it.kind);
    wset(dut->su_ra_data, SU_CTX, 2, it.ctx);
    wset(dut->su_ra_data, SU_TX, 8, it.tx);
    wset(dut->su_ra_data, SU_TY, 8, it.ty);
    wset(dut->su_ra_data, SU_SEQ, 32, it.seq);
    wset(dut->su_ra_data, SU_STATE, 8, it.state);
    wset(dut->su_ra_data, SU_FRONT, 1, it.front);
    wset(dut->su_ra_data, SU_FLAGS, 8, it.flags);
    for (int e = 0; e < 3; e++) {
      int base = SU_E0 + 108 * e;
      wset(dut->su_ra_data, base, 26, (uint64_t)it.a[e]);
      wset(dut->su_ra_data, base + 26, 26, (uint64_t)it.b[e]);
      wset(dut->su_ra_data, base + 52, 56, (uint64_t)(int64_t)it.c[e]);
    }
    wset(dut->su_ra_data, SU_ZA, 48, it.za);
    wset(dut->su_ra_data, SU_ZB, 48, it.zb);
    wset(dut->su_ra_data, SU_ZC, 48, it.zc);
    wset(dut->su_ra_data, SU_ZMIN, 24, it.zmin);
    wset(dut->su_ra_data, SU_ZMAX, 24, it.zmax);
  }

  void broadcast_state(int idx) {
    uint32_t w[8];
    encode(states[idx], w);
    dut->ax_st_valid = 1;
    dut->ax_st_index = idx;
    for (int i = 0; i < 8; i++) dut->ax_st_data[i] = w[i];
    tick();
    dut->ax_st_valid = 0;
  }

  void hiz_init(int ctx, uint32_t lo, uint32_t hi) {
    dut->rs_ra_hiz_valid = 1;
    dut->rs_ra_hiz_ctx = ctx;
    dut->rs_ra_hiz_min = lo;
    dut->rs_ra_hiz_max = hi;
    tick();
    dut->rs_ra_hiz_valid = 0;
  }

  // ---------------------------------------------------------------------------
  // Model of the depth test behind the raster
  // ---------------------------------------------------------------------------
  void check_header(const Item& it, const char* what) {
    char buf[200];
    bool ok = wget(dut->ra_zs_data, 0, 3) == (uint64_t)it.kind &&
              wget(dut->ra_zs_data, 3, 2) == (uint64_t)it.ctx &&
              wget(dut->ra_zs_data, 5, 8) == (uint64_t)it.tx &&
              wget(dut->ra_zs_data, 13, 8) == (uint64_t)it.ty &&
              wget(dut->ra_zs_data, 21, 32) == it.seq &&
              wget(dut->ra_zs_data, 53, 8) == (uint64_t)it.state &&
              wget(dut->ra_zs_data, 61, 1) == (uint64_t)it.front &&
              wget(dut->ra_zs_data, 62, 8) == (uint64_t)it.flags;
    checks++;
    if (!ok) {
      snprintf(buf, sizeof buf, "%s header mismatch seq %u", what, it.seq);
      fail(buf);
    }
  }

  // Apply a finished primitive to the model buffer, checking every sample the
  // design did not send.
  void finish_current() {
    if (!have_current) return;
    Item& it = current;
    const State& st = states[it.state];
    char buf[200];
    for (int s = 0; s < 64; s++) {
      if (!it.mask[s]) continue;
      bool sent = cur_seen.count(s) > 0;
      if (!sent) {
        // Not sent: every covered sample must be invisible and leave no trace
        for (int i = 0; i < 64; i++) {
          if (!(it.mask[s] >> i & 1)) continue;
          int q = i / 16, p = (i / 4) % 4, sm = i % 4;
          int px = 4 * (s % 8) + 2 * (q % 2) + p % 2, py = 4 * (s / 8) + 2 * (q / 2) + p / 2;
          int idx = 4 * (32 * py + px) + sm;
          uint32_t dz = zbuf[it.ctx][idx];
          uint8_t ds = sbuf[it.ctx][idx];
          uint32_t z = st.zout ? 0 : it.depth[s][i];
          bool vis = st.zout || test_sample(st, it.front, z, dz, ds);
          checks++;
          if (vis || dz != zbuf[it.ctx][idx] || ds != sbuf[it.ctx][idx]) {
            snprintf(buf, sizeof buf, "seq %u stamp %d sample %d dropped but visible or changed",
                     it.seq, s, i);
            fail(buf);
          }
        }
      }
    }
    // Apply in mask order, shader depth taken as random for depth-writing states
    for (int s = 0; s < 64; s++) {
      for (int i = 0; i < 64; i++) {
        if (!(it.mask[s] >> i & 1)) continue;
        int q = i / 16, p = (i / 4) % 4, sm = i % 4;
        int px = 4 * (s % 8) + 2 * (q % 2) + p % 2, py = 4 * (s / 8) + 2 * (q / 2) + p / 2;
        int idx = 4 * (32 * py + px) + sm;
        uint32_t z = st.zout ? (uint32_t)(rng() % (ZMAXV + 1)) : it.depth[s][i];
        test_sample(st, it.front, z, zbuf[it.ctx][idx], sbuf[it.ctx][idx]);
      }
    }
    for (int s : cur_stamps) pending_report_stamps.push_back((it.ctx << 8) | s);
    have_current = false;
  }

  void block_range(int ctx, int blk, uint32_t& lo, uint32_t& hi) {
    lo = ZMAXV;
    hi = 0;
    int bx = blk % 4, by = blk / 4;
    for (int y = 8 * by; y < 8 * by + 8; y++)
      for (int x = 8 * bx; x < 8 * bx + 8; x++)
        for (int s = 0; s < 4; s++) {
          uint32_t z = zbuf[ctx][4 * (32 * y + x) + s];
          lo = std::min(lo, z);
          hi = std::max(hi, z);
        }
  }

  void take_output() {
    char buf[200];
    int kind = (int)wget(dut->ra_zs_data, 0, 3);
    uint32_t oseq = (uint32_t)wget(dut->ra_zs_data, 21, 32);
    if (kind != KIND_TRI) {
      finish_current();
      // Every primitive still expected before the token emitted nothing
      while (!expected.empty() && expected.front().kind == KIND_TRI) {
        current = expected.front();
        expected.pop_front();
        have_current = true;
        cur_stamps.clear();
        cur_seen.clear();
        finish_current();
      }
      if (expected.empty()) {
        fail("token with nothing expected");
        return;
      }
      check_header(expected.front(), "token");
      expected.pop_front();
      return;
    }
    if (!have_current || current.seq != oseq) {
      finish_current();
      while (!expected.empty() && expected.front().kind == KIND_TRI &&
             expected.front().seq != oseq) {
        current = expected.front();
        expected.pop_front();
        have_current = true;
        cur_stamps.clear();
        cur_seen.clear();
        finish_current();
      }
      if (expected.empty() || expected.front().kind != KIND_TRI) {
        snprintf(buf, sizeof buf, "stamp of seq %u out of order", oseq);
        fail(buf);
        return;
      }
      current = expected.front();
      expected.pop_front();
      have_current = true;
      cur_stamps.clear();
      cur_seen.clear();
      emitted_prims++;
    }
    check_header(current, "stamp");
    int s = (int)wget(dut->ra_zs_data, ST_STAMP, 6);
    uint64_t m = wget(dut->ra_zs_data, ST_MASK, 64);
    checks++;
    if (cur_seen.count(s)) fail("stamp sent twice");
    cur_seen[s] = true;
    cur_stamps.push_back(s);
    if (m != current.mask[s]) {
      snprintf(buf, sizeof buf, "seq %u stamp %d mask %016llx expected %016llx", current.seq, s,
               (unsigned long long)m, (unsigned long long)current.mask[s]);
      fail(buf);
    }
    for (int i = 0; i < 64; i++) {
      if (!(m >> i & 1)) continue;
      uint32_t z = (uint32_t)wget(dut->ra_zs_data, ST_DEPTH + 24 * i, 24);
      checks++;
      if (z != current.depth[s][i]) {
        snprintf(buf, sizeof buf, "seq %u stamp %d sample %d depth %06x expected %06x",
                 current.seq, s, i, z, current.depth[s][i]);
        fail(buf);
      }
    }
    stamps_out++;
    if (!first_stamp_cycle) first_stamp_cycle = cycle;
    last_stamp_cycle = cycle;
  }

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  bool in_valid = false;
  int report_gap = 0;

  void tick() {
    dut->clk = 0;
    dut->eval();
    // Inputs for this cycle
    if (!in_valid && !to_send.empty() && (int)(rng() % 100) < valid_pct) {
      drive_item(to_send.front());
      in_valid = true;
    }
    dut->su_ra_valid = in_valid;
    dut->ra_zs_ready = (int)(rng() % 100) < ready_pct;
    dut->zs_ra_hiz_valid = 0;
    if (!pending_report_stamps.empty() && rng() % 4 != 0) {
      int v = pending_report_stamps.front();
      pending_report_stamps.pop_front();
      int ctx = v >> 8, s = v & 63;
      int blk = 4 * ((s / 8) / 2) + (s % 8) / 2;
      uint32_t lo, hi;
      block_range(ctx, blk, lo, hi);
      dut->zs_ra_hiz_valid = 1;
      dut->zs_ra_hiz_ctx = ctx;
      dut->zs_ra_hiz_blk = blk;
      dut->zs_ra_hiz_narrow = 1;
      dut->zs_ra_hiz_min = lo;
      dut->zs_ra_hiz_max = hi;
      narrow_sent++;
    }
    dut->eval();
    bool in_fire = dut->su_ra_valid && dut->su_ra_ready;
    bool out_fire = dut->ra_zs_valid && dut->ra_zs_ready;
    if (out_fire) take_output();
    rejected_blocks += __builtin_popcount(dut->ra_hiz_rejected);
    dut->clk = 1;
    dut->eval();
    cycle++;
    if (in_fire) {
      expected.push_back(to_send.front());
      to_send.pop_front();
      in_valid = false;
    }
  }

  void drain() {
    int guard = 0;
    while ((!to_send.empty() || !expected.empty() || in_valid || !dut->ra_idle ||
            !pending_report_stamps.empty()) &&
           guard < 200000) {
      tick();
      guard++;
    }
    finish_current();
    if (guard >= 200000) fail("drain timeout");
  }
};

// -----------------------------------------------------------------------------
// Scenarios
// -----------------------------------------------------------------------------
static void reset(Tb& tb) {
  Vqm_raster* d = tb.dut;
  d->rst_n = 0;
  d->ax_abort = 0;
  d->su_ra_valid = 0;
  d->ra_zs_ready = 0;
  d->rs_ra_hiz_valid = 0;
  d->zs_ra_hiz_valid = 0;
  d->ax_st_valid = 0;
  d->ax_cfg_width = tb.width;
  d->ax_cfg_height = tb.height;
  for (int i = 0; i < 4; i++) {
    d->clk = 0;
    d->eval();
    d->clk = 1;
    d->eval();
  }
  d->rst_n = 1;
  for (int i = 0; i < 3; i++) tb.tick();
}

static void init_ctx(Tb& tb, int ctx, uint32_t clear) {
  for (int i = 0; i < 4096; i++) {
    tb.zbuf[ctx][i] = clear;
    tb.sbuf[ctx][i] = 0;
  }
  tb.hiz_init(ctx, clear, clear);
}

// Design review sequences on one block: the second primitive is visible
static void directed(Tb& tb) {
  const uint32_t Z02 = (uint32_t)(0.2 * ZMAXV), Z09 = (uint32_t)(0.9 * ZMAXV),
                 Z05 = (uint32_t)(0.5 * ZMAXV), Z03 = (uint32_t)(0.3 * ZMAXV),
                 Z04 = (uint32_t)(0.4 * ZMAXV);
  // States 0..5 are fixed for these cases
  State always_w;
  always_w.zfunc = CMP_ALWAYS;
  State less;
  less.zfunc = CMP_LESS;
  State greater;
  greater.zfunc = CMP_GREATER;
  State sten_zfail;
  sten_zfail.zfunc = CMP_LESS;
  sten_zfail.sten = true;
  sten_zfail.front.zfail = SOP_INCR_SAT;
  sten_zfail.back.zfail = SOP_INCR_SAT;
  State eq_sten = sten_zfail;
  eq_sten.zfunc = CMP_EQUAL;
  eq_sten.front.func = CMP_EQUAL;
  eq_sten.front.ref = 2;
  tb.states[0] = always_w;
  tb.states[1] = less;
  tb.states[2] = greater;
  tb.states[3] = sten_zfail;
  tb.states[4] = eq_sten;
  for (int i = 0; i < 5; i++) tb.broadcast_state(i);

  struct Case {
    const char* name;
    int s1, s2;
    uint32_t clear, z1, z2;
    bool expect_second;
  } cases[] = {
      {"ALWAYS+write then LESS", 0, 1, Z02, Z09, Z05, true},
      {"LESS then GREATER", 1, 2, Z05, Z03, Z04, true},
      {"stencil depth-fail twice", 3, 3, Z02, Z09, Z09, true},
      {"stencil depth-fail then stencil EQUAL", 3, 4, Z02, Z09, Z02, true},
  };
  for (auto& c : cases) {
    long before = tb.emitted_prims;
    init_ctx(tb, 0, c.clear);
    tb.to_send.push_back(tb.token(KIND_TILE_START, 0, 1, 1));
    Item a, b;
    tb.cover(a, 0, 1, 1, c.s1, c.z1);
    tb.cover(b, 0, 1, 1, c.s2, c.z2);
    tb.to_send.push_back(a);
    tb.to_send.push_back(b);
    tb.to_send.push_back(tb.token(KIND_TILE_END, 0, 1, 1));
    tb.drain();
    long n = tb.emitted_prims - before;
    tb.checks++;
    if (c.expect_second && n != 2) {
      char buf[200];
      snprintf(buf, sizeof buf, "%s: %ld primitives emitted, expected 2", c.name, n);
      tb.fail(buf);
    }
    printf("directed %-40s primitives emitted %ld\n", c.name, n);
  }
}

// HiZ must reject a hidden primitive when nothing else is in the way
static void reject_case(Tb& tb) {
  State less;
  less.zfunc = CMP_LESS;
  tb.states[1] = less;
  tb.broadcast_state(1);
  long rej0 = tb.rejected_blocks;
  init_ctx(tb, 1, (uint32_t)(0.3 * ZMAXV));
  tb.to_send.push_back(tb.token(KIND_TILE_START, 1, 2, 1));
  Item a;
  tb.cover(a, 1, 2, 1, 1, (uint32_t)(0.6 * ZMAXV));
  tb.to_send.push_back(a);
  tb.to_send.push_back(tb.token(KIND_TILE_END, 1, 2, 1));
  tb.drain();
  tb.checks++;
  if (tb.rejected_blocks - rej0 != 16) tb.fail("hidden full-tile primitive not rejected");
  printf("directed %-40s blocks rejected %ld\n", "hidden LESS", tb.rejected_blocks - rej0);
}

static void random_states(Tb& tb) {
  for (int i = 8; i < 256; i++) {
    State st;
    st.ztest = tb.rng() % 8 != 0;
    st.zfunc = (tb.rng() % 3 == 0) ? (int)(tb.rng() % 8) : CMP_LESS + 2 * (int)(tb.rng() % 2);
    st.zwrite = tb.rng() % 4 != 0;
    st.sten = tb.rng() % 3 == 0;
    st.front = random_face(tb.rng, true);
    st.back = random_face(tb.rng, true);
    st.zout = tb.rng() % 16 == 0;
    st.discard = tb.rng() % 8 == 0;
    st.scis = tb.rng() % 4 == 0;
    st.sx0 = tb.rng() % 220;
    st.sy0 = tb.rng() % 170;
    st.sx1 = st.sx0 + tb.rng() % 120;
    st.sy1 = st.sy0 + tb.rng() % 120;
    tb.states[i] = st;
    tb.broadcast_state(i);
  }
}

static void random_traffic(Tb& tb, int batches) {
  for (int b = 0; b < batches; b++) {
    tb.ready_pct = 40 + tb.rng() % 61;
    tb.valid_pct = 40 + tb.rng() % 61;
    int tiles[4][2];
    for (int c = 0; c < 4; c++) {
      tiles[c][0] = tb.rng() % 7;
      tiles[c][1] = tb.rng() % 5;
      init_ctx(tb, c, (tb.rng() % 2) ? ZMAXV : (uint32_t)(tb.rng() % (ZMAXV + 1)));
    }
    for (int c = 0; c < 4; c++) {
      tb.to_send.push_back(tb.token(KIND_TILE_START, c, tiles[c][0], tiles[c][1]));
      int n = 4 + tb.rng() % 20;
      uint32_t zc = (uint32_t)(tb.rng() % (ZMAXV + 1));
      for (int i = 0; i < n; i++) {
        Item it;
        int spread = (tb.rng() % 4 == 0) ? 12000 : 2000 + (int)(tb.rng() % 4000);
        int grad = (tb.rng() % 4 == 0) ? 1 << 26 : 1 << 20;
        if (tb.rng() % 3 == 0) zc = (uint32_t)(tb.rng() % (ZMAXV + 1));
        int state = 8 + tb.rng() % 248;
        if (tb.tri(it, c, tiles[c][0], tiles[c][1], state, spread, zc, grad))
          tb.to_send.push_back(it);
      }
      tb.to_send.push_back(tb.token(KIND_TILE_END, c, tiles[c][0], tiles[c][1]));
    }
    tb.drain();
  }
}

// Full tiles back to back with no stalls
static void throughput(Tb& tb) {
  State always_w;
  always_w.zfunc = CMP_ALWAYS;
  tb.states[5] = always_w;
  tb.broadcast_state(5);
  init_ctx(tb, 2, ZMAXV);
  tb.ready_pct = 100;
  tb.valid_pct = 100;
  tb.to_send.push_back(tb.token(KIND_TILE_START, 2, 3, 2));
  const int prims = 8;
  for (int i = 0; i < prims; i++) {
    Item it;
    tb.cover(it, 2, 3, 2, 5, (uint32_t)(tb.rng() % ZMAXV));
    tb.to_send.push_back(it);
  }
  tb.to_send.push_back(tb.token(KIND_TILE_END, 2, 3, 2));
  tb.first_stamp_cycle = 0;
  long s0 = tb.stamps_out;
  tb.drain();
  long n = tb.stamps_out - s0;
  double rate = (double)n / (double)(tb.last_stamp_cycle - tb.first_stamp_cycle + 1);
  printf("throughput: %ld stamps in %llu cycles, %.3f stamps per clock\n", n,
         (unsigned long long)(tb.last_stamp_cycle - tb.first_stamp_cycle + 1), rate);
  tb.checks++;
  if (n != 64 * prims || rate < 0.95) tb.fail("stamp rate below one per clock");
}

// Abort in mid-traffic, then a clean tile
static void abort_case(Tb& tb) {
  tb.ready_pct = 50;
  tb.valid_pct = 100;
  init_ctx(tb, 3, ZMAXV);
  tb.to_send.push_back(tb.token(KIND_TILE_START, 3, 1, 2));
  for (int i = 0; i < 6; i++) {
    Item it;
    tb.cover(it, 3, 1, 2, 5, (uint32_t)(tb.rng() % ZMAXV));
    tb.to_send.push_back(it);
  }
  for (int i = 0; i < 40; i++) tb.tick();
  tb.dut->ax_abort = 1;
  tb.to_send.clear();
  tb.in_valid = false;
  tb.dut->su_ra_valid = 0;
  for (int i = 0; i < 4; i++) tb.tick();
  tb.checks++;
  if (!tb.dut->ra_idle || tb.dut->ra_zs_valid) tb.fail("not idle after abort");
  tb.dut->ax_abort = 0;
  tb.expected.clear();
  tb.have_current = false;
  tb.pending_report_stamps.clear();
  tb.tick();
}

// Hidden primitives: every block the walk reaches is rejected, and the walk
// reaches a block only when each edge is non-negative at the block's best
// sample corner and the block meets the clip box
static int walked_blocks(const Tb& tb, const Item& it) {
  const State& st = tb.states[it.state];
  auto rel = [](int coord, int tile) { return std::min(std::max(coord - 32 * tile, 0), 32); };
  int xhi = rel(tb.width, it.tx), yhi = rel(tb.height, it.ty), xlo = 0, ylo = 0;
  if (st.scis) {
    xlo = rel(st.sx0, it.tx);
    ylo = rel(st.sy0, it.ty);
    xhi = std::min(xhi, rel(st.sx1, it.tx));
    yhi = std::min(yhi, rel(st.sy1, it.ty));
  }
  int count = 0;
  for (int blk = 0; blk < 16; blk++) {
    int bx = blk % 4, by = blk / 4;
    bool reach = 8 * bx < xhi && xlo < 8 * bx + 8 && 8 * by < yhi && ylo < 8 * by + 8;
    for (int e = 0; e < 3; e++) {
      int64_t u = 2048 * bx + (it.a[e] > 0 ? 2016 : 32);
      int64_t v = 2048 * by + (it.b[e] > 0 ? 2016 : 32);
      if (it.c[e] + (i128)it.a[e] * u + (i128)it.b[e] * v < 0) reach = false;
    }
    count += reach;
  }
  return count;
}

static void block_walk_case(Tb& tb) {
  const uint32_t near = (uint32_t)(0.3 * ZMAXV), far = (uint32_t)(0.6 * ZMAXV);
  State open_less;
  State clipped_less;
  clipped_less.scis = true;
  tb.states[6] = open_less;
  tb.states[7] = clipped_less;
  tb.broadcast_state(6);
  tb.ready_pct = 100;
  tb.valid_pct = 100;

  long expected = 0, rej0 = tb.rejected_blocks;
  for (int round = 0; round < 24; round++) {
    int ctx = round % 4, tx = tb.rng() % 7, ty = tb.rng() % 5;
    State& clip = tb.states[7];
    clip.sx0 = 32 * tx + tb.rng() % 24;
    clip.sy0 = 32 * ty + tb.rng() % 24;
    clip.sx1 = clip.sx0 + 1 + tb.rng() % 32;
    clip.sy1 = clip.sy0 + 1 + tb.rng() % 32;
    tb.broadcast_state(7);
    init_ctx(tb, ctx, near);
    tb.to_send.push_back(tb.token(KIND_TILE_START, ctx, tx, ty));
    for (int i = 0; i < 6; i++) {
      Item it;
      int spread = (i % 2) ? 1500 : 6000;
      if (!tb.tri(it, ctx, tx, ty, 6 + (i % 3 == 2), spread, far, 0)) continue;
      it.zmin = it.zmax = far;
      expected += walked_blocks(tb, it);
      tb.to_send.push_back(it);
    }
    tb.to_send.push_back(tb.token(KIND_TILE_END, ctx, tx, ty));
    tb.drain();
  }
  long got = tb.rejected_blocks - rej0;
  tb.checks++;
  if (got != expected) {
    char buf[200];
    snprintf(buf, sizeof buf, "hidden primitives: %ld blocks rejected, expected %ld", got, expected);
    tb.fail(buf);
  }
  printf("directed %-40s blocks rejected %ld\n", "hidden, block walk", got);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = atoi(argv[i] + 6);
  Tb tb;
  tb.rng.seed(seed);
  tb.dut = new Vqm_raster;
  reset(tb);
  directed(tb);
  reject_case(tb);
  random_states(tb);
  random_traffic(tb, 12);
  throughput(tb);
  abort_case(tb);
  // Reset in mid-traffic, state broadcast again after it
  init_ctx(tb, 0, ZMAXV);
  tb.to_send.push_back(tb.token(KIND_TILE_START, 0, 1, 1));
  for (int i = 0; i < 6; i++) {
    Item it;
    tb.cover(it, 0, 1, 1, 5, (uint32_t)(tb.rng() % ZMAXV));
    tb.to_send.push_back(it);
  }
  for (int i = 0; i < 30; i++) tb.tick();
  tb.dut->rst_n = 0;
  tb.to_send.clear();
  tb.in_valid = false;
  tb.expected.clear();
  tb.have_current = false;
  tb.pending_report_stamps.clear();
  for (int i = 0; i < 3; i++) tb.tick();
  tb.checks++;
  if (tb.dut->su_ra_ready || tb.dut->ra_zs_valid) tb.fail("active during reset");
  tb.dut->rst_n = 1;
  for (int i = 0; i < 256; i++) tb.broadcast_state(i);
  directed(tb);
  random_traffic(tb, 6);
  block_walk_case(tb);
  printf("primitives emitted %ld, stamps %ld, blocks rejected %ld, reports %ld\n",
         tb.emitted_prims, tb.stamps_out, tb.rejected_blocks, tb.narrow_sent);
  tb.dut->final();
  delete tb.dut;
  if (tb.errors) {
    printf("FAIL qm_raster: %d errors in %ld checks\n", tb.errors, tb.checks);
    return 1;
  }
  printf("PASS qm_raster: %ld checks\n", tb.checks);
  return 0;
}
