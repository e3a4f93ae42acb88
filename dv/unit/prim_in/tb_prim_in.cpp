// =============================================================================
// tb_prim_in.cpp : qm_prim_in against a C++ reference
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vqm_prim_in.h"
#include "Vqm_prim_in___024root.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Record layout
// -----------------------------------------------------------------------------
static const int PR_W = 350;
static const int PR_WORDS = (PR_W + 31) / 32;
static const int KIND_TRI = 0;
static const int KIND_FRAME_END = 3;
static const int KIND_CUT_END = 4;

typedef std::vector<uint32_t> Bits;

static void put(Bits &b, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t m = 1u << (bit % 32);
    if ((v >> i) & 1) b[bit / 32] |= m;
    else b[bit / 32] &= ~m;
  }
}

static uint64_t get(const Bits &b, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((b[bit / 32] >> (bit % 32)) & 1) v |= (uint64_t)1 << i;
  }
  return v;
}

// -----------------------------------------------------------------------------
// Stimulus and reference
// -----------------------------------------------------------------------------
struct Vert {
  int32_t x, y;
  uint32_t z;
};

struct Beat {
  bool marker;
  bool last;
  Vert v[3];
  uint32_t seq;
  uint32_t state;
};

struct StateEntry {
  int cull;
  int frontcw;
  int scis;
  int sx0, sy0, sx1, sy1;
};

struct Expect {
  int kind;
  Bits rec;
  uint32_t seq;
  uint32_t need = 0;
};

static int64_t floor_div256(int64_t v) {
  return (v >= 0) ? v / 256 : -((-v + 255) / 256);
}

static uint32_t pack24(int32_t v) { return (uint32_t)v & 0xFFFFFF; }

struct Ref {
  StateEntry st[256];
  int width = 1, height = 1, st_count = 1;

  // List need: tiles of the vertex box, each vertex clamped to the target
  uint32_t need(const Beat &b) const {
    int64_t lo[2] = {255, 255}, hi[2] = {0, 0};
    int64_t last[2] = {(width - 1) >> 5, (height - 1) >> 5};
    for (int i = 0; i < 3; i++) {
      int64_t c[2] = {b.v[i].x, b.v[i].y};
      for (int a = 0; a < 2; a++) {
        int64_t t = c[a] < 0 ? 0 : std::min<int64_t>(c[a] >> 13, last[a]);
        lo[a] = std::min(lo[a], t);
        hi[a] = std::max(hi[a], t);
      }
    }
    return (uint32_t)((hi[0] - lo[0] + 1) * (hi[1] - lo[1] + 1));
  }

  // True when the triangle survives, with its record filled in
  bool tri(const Beat &b, Bits &rec) {
    const StateEntry &e = st[b.state];
    int64_t x0 = b.v[0].x, y0 = b.v[0].y;
    int64_t x1 = b.v[1].x, y1 = b.v[1].y;
    int64_t x2 = b.v[2].x, y2 = b.v[2].y;
    int64_t area = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0);
    if (area == 0) return false;
    bool front = e.frontcw ? (area > 0) : (area < 0);
    if (front && (e.cull & 2)) return false;
    if (!front && (e.cull & 1)) return false;
    int64_t xmin = std::min(x0, std::min(x1, x2)), xmax = std::max(x0, std::max(x1, x2));
    int64_t ymin = std::min(y0, std::min(y1, y2)), ymax = std::max(y0, std::max(y1, y2));
    int64_t bx0 = floor_div256(xmin), bx1 = floor_div256(xmax);
    int64_t by0 = floor_div256(ymin), by1 = floor_div256(ymax);
    int64_t lx = 0, hx = width - 1, ly = 0, hy = height - 1;
    if (e.scis) {
      lx = std::max<int64_t>(lx, e.sx0);
      ly = std::max<int64_t>(ly, e.sy0);
      hx = std::min<int64_t>(hx, e.sx1 - 1);
      hy = std::min<int64_t>(hy, e.sy1 - 1);
    }
    bx0 = std::max(bx0, lx);
    by0 = std::max(by0, ly);
    bx1 = std::min(bx1, hx);
    by1 = std::min(by1, hy);
    if (bx0 > bx1 || by0 > by1) return false;
    rec.assign(PR_WORDS, 0);
    put(rec, 0, 3, KIND_TRI);
    for (int i = 0; i < 3; i++) {
      put(rec, 3 + 72 * i, 24, pack24(b.v[i].x));
      put(rec, 3 + 72 * i + 24, 24, pack24(b.v[i].y));
      put(rec, 3 + 72 * i + 48, 24, b.v[i].z);
    }
    put(rec, 219, 32, b.seq);
    put(rec, 251, 8, b.state);
    put(rec, 259, 1, front);
    put(rec, 292, 8, bx0 >> 5);
    put(rec, 300, 8, by0 >> 5);
    put(rec, 308, 8, bx1 >> 5);
    put(rec, 316, 8, by1 >> 5);
    return true;
  }
};

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
struct Tb {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vqm_prim_in> top;
  std::mt19937_64 rng;
  Ref ref;
  uint64_t cycle = 0;
  long checks = 0;
  int errors = 0;

  // Frame under test
  std::vector<Beat> beats;
  size_t sent = 0;     // beats handed over at the port
  size_t popped = 0;   // beats taken from the head
  bool have_prev = false;
  uint32_t prev_seq = 0;
  uint32_t ref_cutp = 0, ref_marker = 0;
  bool ref_ended = false;
  std::deque<Expect> expect;
  std::deque<int> expect_drop;

  // Phase control model
  uint32_t limit = 0xFFFFFFFFu;
  bool freeze = false, cut_valid = false, resume = false;
  uint32_t cut = 0;
  long cut_at = -1;   // beat index that must raise CUT_END, -1 when none
  bool cut_seen = false;
  bool aborting = false;

  // Coverage counts
  long n_out[8] = {0};
  long n_culled = 0, n_drop = 0, n_marker = 0, n_blocked = 0;

  // Knobs
  int gap_pct = 20, stall_pct = 20;

  // Reserve model: qm_prim_wr places and qm_list_wr ends each triangle output
  // after a delay, in order. The rooms are constant over a frame.
  uint64_t room_l = 1ull << 34, room_p = 1ull << 34;
  std::deque<uint64_t> place_due, done_due;
  std::deque<uint32_t> kept_need;
  uint64_t model_need = 0, model_place = 0;
  long n_gated = 0, quiet_resv = 0;

  void reserve_clear() {
    place_due.clear();
    done_due.clear();
    kept_need.clear();
    model_need = model_place = 0;
    quiet_resv = 0;
  }

  void drive_reserve() {
    top->pw_pi_room = room_p;
    top->lw_pi_room = room_l;
    top->pw_pi_place = 0;
    top->lw_pi_done = 0;
    if (!top->rst_n || aborting || top->ax_job_start) return;
    if (!place_due.empty() && place_due.front() <= cycle) {
      place_due.pop_front();
      top->pw_pi_place = 1;
      model_place--;
      quiet_resv = 0;
    }
    if (!done_due.empty() && done_due.front() <= cycle) {
      done_due.pop_front();
      top->lw_pi_done = 1;
      model_need -= kept_need.front();
      kept_need.pop_front();
      quiet_resv = 0;
    }
  }

  uint32_t rnd(uint32_t n) { return (uint32_t)(rng() % n); }

  void fail(const char *msg) {
    if (errors < 20) printf("ERROR cycle %lu: %s\n", (unsigned long)cycle, msg);
    errors++;
  }

  void check(bool ok, const char *msg) {
    checks++;
    if (!ok) fail(msg);
  }

  void idle_inputs() {
    top->s_tri_tvalid = 0;
    top->ax_st_valid = 0;
    top->ax_job_start = 0;
    top->ax_abort = 0;
    top->ax_abort_drain = 0;
    top->ts_pi_limit = 0xFFFFFFFFu;
    top->ts_pi_freeze = 0;
    top->ts_pi_cut_valid = 0;
    top->ts_pi_cut = 0;
    top->ts_pi_resume = 0;
    top->pi_pw_ready = 0;
    top->pw_pi_place = 0;
    top->lw_pi_done = 0;
    top->pw_pi_room = room_p;
    top->lw_pi_room = room_l;
  }

  // One clock: inputs are set by the caller before tick
  void tick() {
    drive_reserve();
    top->clk = 0;
    top->eval();
    sample();
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    cycle++;
    post();
  }

  // ---------------------------------------------------------------------------
  // Monitors before the edge
  // ---------------------------------------------------------------------------
  bool pop_now = false;
  bool port_fire = false;

  void sample() {
    if (!top->rst_n) {
      port_fire = false;
      check(!top->s_tri_tready, "tready high in reset");
      check(!top->pi_pw_valid, "valid high in reset");
      return;
    }
    bool port = top->s_tri_tvalid && top->s_tri_tready;
    port_fire = port;
    if (port && !aborting) sent++;
    if (port && aborting && sent < beats.size()) sent++;

    pop_now = top->rootp->qm_prim_in__DOT__head_pop || port;
    if (top->rootp->qm_prim_in__DOT__head_pop && !aborting) on_pop();

    if (top->pi_pw_valid && top->pi_pw_ready && !aborting) on_out();
    if (top->pi_ax_drop && !aborting) on_drop();
    if (top->rootp->qm_prim_in__DOT__need_q > room_l || top->rootp->qm_prim_in__DOT__place_cnt_q > room_p) n_gated++;
  }

  void on_pop() {
    if (popped >= beats.size()) {
      fail("pop beyond the frame");
      return;
    }
    const Beat &b = beats[popped];
    check(popped < sent, "pop of a beat not yet sent");
    bool cut_mode = cut_valid && !cut_seen;
    if (cut_mode) check(b.seq < cut, "beat at or above the cut taken");
    if (cut_at >= 0) check((long)popped != cut_at, "cut beat taken");
    bool seq_bad = have_prev && b.seq <= prev_seq;
    bool state_bad = !b.marker && (int)b.state >= ref.st_count;
    if (!seq_bad && !state_bad) {
      have_prev = true;
      prev_seq = b.seq;
    }
    if (seq_bad) {
      expect_drop.push_back(1);
    } else if (state_bad) {
      expect_drop.push_back(2);
    } else if (b.marker) {
      check(cut_mode || !freeze, "marker taken while frozen");
      n_marker++;
      ref_marker = b.seq;
    } else {
      check(cut_mode || (!freeze && b.seq < limit), "triangle taken outside the window");
      if (!cut_mode) {
        check(top->rootp->qm_prim_in__DOT__need_q <= room_l, "triangle taken beyond the list room");
        check(top->rootp->qm_prim_in__DOT__place_cnt_q <= room_p, "triangle taken beyond the primitive room");
      }
      ref_cutp = b.seq + 1;
      quiet_resv = 0;
      Expect e;
      uint32_t need = ref.need(b);
      if (ref.tri(b, e.rec)) {
        e.kind = KIND_TRI;
        e.seq = b.seq;
        e.need = need;
        uint32_t tiles = (get(e.rec, 308, 8) - get(e.rec, 292, 8) + 1) *
                         (get(e.rec, 316, 8) - get(e.rec, 300, 8) + 1);
        check(tiles <= need, "tile box wider than the list need");
        expect.push_back(e);
        model_need += need;
        model_place++;
        kept_need.push_back(need);
      } else {
        n_culled++;
      }
    }
    popped++;
    if (b.last) {
      ref_ended = true;
      cut_at = -1;
      push_token(KIND_FRAME_END);
    } else if (cut_at >= 0 && (long)popped == cut_at) {
      push_token(KIND_CUT_END);
    }
  }

  void push_token(int kind) {
    Expect e;
    e.kind = kind;
    e.seq = 0;
    e.rec.assign(PR_WORDS, 0);
    put(e.rec, 0, 3, kind);
    expect.push_back(e);
  }

  void on_out() {
    Bits got(PR_WORDS);
    for (int i = 0; i < PR_WORDS; i++) got[i] = top->pi_pw_data[i];
    if (PR_W % 32) got[PR_WORDS - 1] &= (1u << (PR_W % 32)) - 1;
    if (expect.empty()) {
      char m[128];
      snprintf(m, sizeof m, "unexpected output kind %d seq %u", (int)get(got, 0, 3),
               (unsigned)get(got, 219, 32));
      fail(m);
      return;
    }
    Expect e = expect.front();
    expect.pop_front();
    checks++;
    if (got != e.rec) {
      char m[200];
      snprintf(m, sizeof m,
               "record mismatch: kind %d/%d seq %u/%u front %d/%d box %08x/%08x",
               (int)get(got, 0, 3), e.kind, (unsigned)get(got, 219, 32), e.seq,
               (int)get(got, 259, 1), (int)get(e.rec, 259, 1), (unsigned)get(got, 292, 32),
               (unsigned)get(e.rec, 292, 32));
      fail(m);
    }
    if (e.kind == KIND_CUT_END) cut_seen = true;
    if (e.kind == KIND_TRI) {
      place_due.push_back(std::max(place_due.empty() ? 0 : place_due.back(), cycle + 1 + rnd(4)));
      done_due.push_back(std::max(done_due.empty() ? 0 : done_due.back(),
                                  place_due.back() + 2 + rnd(30)));
      quiet_resv = 0;
    }
    n_out[e.kind & 7]++;
  }

  void on_drop() {
    int cause = top->pi_ax_drop_cause;
    if (expect_drop.empty()) {
      fail("unexpected drop");
      return;
    }
    check(cause == expect_drop.front(), "drop cause");
    n_drop++;
    expect_drop.pop_front();
  }

  // ---------------------------------------------------------------------------
  // Monitors after the edge
  // ---------------------------------------------------------------------------
  int quiet = 0;
  uint32_t prev_winp = 0;

  void post() {
    if (!top->rst_n || aborting) {
      prev_winp = 0;
      return;
    }
    if (top->ax_job_start) prev_winp = 0;
    if (top->pi_ts_winp < prev_winp) {
      char m[96];
      snprintf(m, sizeof m, "winp fell from %u to %u", prev_winp, (unsigned)top->pi_ts_winp);
      fail(m);
    }
    prev_winp = top->pi_ts_winp;
    if (top->pi_ts_winp < top->pi_ts_cutp) {
      char m[96];
      snprintf(m, sizeof m, "winp %u below cutp %u", (unsigned)top->pi_ts_winp, (unsigned)top->pi_ts_cutp);
      fail(m);
    }
    size_t held = top->rootp->qm_prim_in__DOT__ibuf_cnt_q + top->rootp->qm_prim_in__DOT__x_valid_q +
                  top->rootp->qm_prim_in__DOT__h_valid_q;
    if (sent > popped + held && errors < 3) {
      char m[160];
      snprintf(m, sizeof m, "beat lost: sent %zu popped %zu ibuf %d", sent, popped,
               (int)top->rootp->qm_prim_in__DOT__ibuf_cnt_q);
      fail(m);
    }
    check(top->pi_ts_cutp == ref_cutp, "cutp");
    if (++quiet_resv > 12) {
      check(top->rootp->qm_prim_in__DOT__need_q == model_need, "list need at rest");
      check(top->rootp->qm_prim_in__DOT__place_cnt_q == model_place, "triangles without a slot at rest");
    }
    check((bool)top->pi_ts_ended == ref_ended, "ended");
    quiet = pop_now ? 0 : quiet + 1;
    if (sent > popped && !beats[popped].marker && beats[popped].seq >= limit && quiet > 2)
      n_blocked++;
    if (quiet >= 6) {
      uint32_t w = std::max(ref_cutp, ref_marker);
      if (sent > popped && popped < beats.size() && !beats[popped].marker &&
          (int)beats[popped].state < ref.st_count)
        w = std::max(w, beats[popped].seq);
      if (top->pi_ts_winp != w) {
        char m[160];
        snprintf(m, sizeof m,
                 "winp at rest %u, expected %u (cutp %u marker %u sent %zu popped %zu ibuf %d "
                 "freeze %d cut %d/%u limit %u ended %d)",
                 (unsigned)top->pi_ts_winp, w, ref_cutp, ref_marker, sent, popped,
                 (int)top->rootp->qm_prim_in__DOT__ibuf_cnt_q, freeze, cut_valid, cut, limit,
                 ref_ended);
        fail(m);
      }
      checks++;
    }
  }

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  void drive_beat() {
    if (top->s_tri_tvalid && !port_fire) return;
    top->s_tri_tvalid = 0;
    if (sent < beats.size() && rnd(100) >= (uint32_t)gap_pct) {
      const Beat &b = beats[sent];
      Bits d(8, 0);
      for (int i = 0; i < 3; i++) {
        put(d, 72 * i, 24, pack24(b.v[i].x));
        put(d, 72 * i + 24, 24, pack24(b.v[i].y));
        put(d, 72 * i + 48, 24, b.v[i].z);
      }
      put(d, 216, 32, b.seq);
      put(d, 248, 8, b.state);
      if (b.marker) {
        // Bits other than the sequence number of a marker are ignored
        for (int i = 0; i < 6; i++) d[i] = (uint32_t)rng();
        put(d, 248, 8, rnd(256));
      }
      for (int i = 0; i < 8; i++) top->s_tri_tdata[i] = d[i];
      top->s_tri_tuser = b.marker;
      top->s_tri_tlast = b.last;
      top->s_tri_tvalid = 1;
    }
  }

  void reset(int n) {
    idle_inputs();
    beats.clear();
    sent = popped = 0;
    ref_cutp = ref_marker = 0;
    ref_ended = false;
    expect.clear();
    expect_drop.clear();
    reserve_clear();
    top->rst_n = 0;
    for (int i = 0; i < n; i++) tick();
    top->rst_n = 1;
    for (int i = 0; i < 3; i++) tick();
  }

  void load_states() {
    ref.width = 1 + rnd(8192);
    ref.height = 1 + rnd(8192);
    if (rnd(3) == 0) {
      ref.width = 8192;
      ref.height = 8192;
    }
    ref.st_count = rnd(4) ? 256 : 1 + rnd(256);
    for (int i = 0; i < 256; i++) {
      StateEntry &e = ref.st[i];
      e.cull = rnd(4);
      e.frontcw = rnd(2);
      e.scis = rnd(3) == 0;
      e.sx0 = rnd(3) ? rnd(ref.width + 64) : rnd(16384);
      e.sy0 = rnd(3) ? rnd(ref.height + 64) : rnd(16384);
      e.sx1 = e.sx0 + rnd(3000);
      e.sy1 = e.sy0 + rnd(3000);
      if (e.sx1 > 16383) e.sx1 = 16383;
      if (e.sy1 > 16383) e.sy1 = 16383;
      if (rnd(10) == 0) e.sx1 = rnd(16384);
      Bits d(8, 0);
      put(d, 0, 2, e.cull);
      put(d, 2, 1, e.frontcw);
      put(d, 3, 1, e.scis);
      put(d, 4, 14, e.sx0);
      put(d, 18, 14, e.sy0);
      put(d, 32, 14, e.sx1);
      put(d, 46, 14, e.sy1);
      for (int k = 2; k < 8; k++) d[k] = (uint32_t)rng();
      d[1] |= (uint32_t)rng() & 0xF0000000u;
      top->ax_st_valid = 1;
      top->ax_st_index = i;
      for (int k = 0; k < 8; k++) top->ax_st_data[k] = d[k];
      tick();
    }
    top->ax_st_valid = 0;
    top->ax_cfg_width = ref.width & 0x3FFF;
    top->ax_cfg_height = ref.height & 0x3FFF;
    top->ax_cfg_st_count = ref.st_count;
  }

  Vert rvert(int mode, const Vert &near) {
    Vert v;
    switch (mode) {
      case 0:  // anywhere in the guard band
        v.x = (int32_t)(rng() & 0xFFFFFF) - 0x800000;
        v.y = (int32_t)(rng() & 0xFFFFFF) - 0x800000;
        break;
      case 1:  // small triangle around a point of the target
        v.x = near.x + (int32_t)rnd(4096) - 2048;
        v.y = near.y + (int32_t)rnd(4096) - 2048;
        break;
      case 2:  // on tile corners
        v.x = ((int32_t)rnd(300) - 20) * 8192;
        v.y = ((int32_t)rnd(300) - 20) * 8192;
        break;
      default:  // near the target edges
        v.x = ((rnd(2) ? ref.width : 0) * 256) + (int32_t)rnd(8192) - 4096;
        v.y = ((rnd(2) ? ref.height : 0) * 256) + (int32_t)rnd(8192) - 4096;
        break;
    }
    v.x = std::max(-0x800000, std::min(0x7FFFFF, v.x));
    v.y = std::max(-0x800000, std::min(0x7FFFFF, v.y));
    v.z = (uint32_t)rng() & 0xFFFFFF;
    return v;
  }

  void make_frame(int n, int err_pct, int marker_pct) {
    beats.clear();
    uint32_t seq = rnd(1000) + (rnd(8) == 0 ? 0xFFF00000u : 0);
    for (int i = 0; i < n; i++) {
      Beat b;
      b.marker = (int)rnd(100) < marker_pct;
      b.last = (i == n - 1);
      int mode = rnd(4);
      Vert c;
      c.x = rnd(ref.width) * 256;
      c.y = rnd(ref.height) * 256;
      for (int k = 0; k < 3; k++) b.v[k] = rvert(mode, c);
      if (rnd(20) == 0) b.v[2] = b.v[rnd(2)];
      if (rnd(20) == 0) {
        b.v[2].x = 2 * b.v[1].x - b.v[0].x;
        b.v[2].y = 2 * b.v[1].y - b.v[0].y;
        if (b.v[2].x < -0x800000 || b.v[2].x > 0x7FFFFF) b.v[2].x = b.v[1].x;
        if (b.v[2].y < -0x800000 || b.v[2].y > 0x7FFFFF) b.v[2].y = b.v[1].y;
      }
      b.state = rnd(ref.st_count);
      if ((int)rnd(100) < err_pct) b.state = rnd(256);
      uint32_t step = 1 + rnd(3);
      if (rnd(30) == 0) step = 50 + rnd(500);
      seq += step;
      b.seq = seq;
      if ((int)rnd(100) < err_pct) b.seq = seq - rnd(4) - 1 - step;
      beats.push_back(b);
    }
  }

  void start_frame() {
    sent = popped = 0;
    have_prev = false;
    prev_seq = 0;
    ref_cutp = ref_marker = 0;
    ref_ended = false;
    expect.clear();
    expect_drop.clear();
    limit = 0xFFFFFFFFu;
    freeze = cut_valid = resume = false;
    cut_at = -1;
    cut_seen = false;
    reserve_clear();
    top->ax_job_start = 1;
    tick();
    top->ax_job_start = 0;
  }

  void apply_controls() {
    top->ts_pi_limit = limit;
    top->ts_pi_freeze = freeze;
    top->ts_pi_cut_valid = cut_valid;
    top->ts_pi_cut = cut;
    top->ts_pi_resume = resume;
  }

  // Runs a frame to its FRAME_END with window, stop, cut and resume traffic
  bool run_frame(bool window, bool cuts, long abort_at) {
    uint32_t other = 0;
    uint32_t win = 1 + rnd(40);
    int mode = 0;  // 0 binning, 1 freeze, 2 cut, 3 rendering
    long wait = 0;
    long idle = 0;
    bool done = false;
    size_t last_pop = 0;
    for (long t = 0; t < 400000; t++) {
      resume = false;
      if (abort_at >= 0 && (long)sent >= abort_at && !aborting) return do_abort();

      // Window from a slower imaginary instance
      if (window) {
        if (rnd(8) == 0) other += rnd(6);
        uint32_t low = std::min<uint32_t>(other, top->pi_ts_winp);
        if (ref_ended) low = other;
        limit = (low > 0xFFFFFFFFu - win) ? 0xFFFFFFFFu : low + win;
        if (rnd(200) == 0) other = top->pi_ts_winp;
      }

      switch (mode) {
        case 0:
          if (cuts && rnd(300) == 0 && !ref_ended) {
            freeze = true;
            mode = 1;
            wait = 0;
          }
          break;
        case 1:
          wait++;
          if (top->pi_ts_frozen && wait > 2) {
            uint32_t s = top->pi_ts_cutp;
            int pick = rnd(4);
            if (pick == 1) s += rnd(4);
            if (pick == 2) s += rnd(200);
            if (pick == 3 && popped < beats.size()) s = std::max(s, beats[popped].seq + rnd(3));
            cut = s;
            cut_valid = true;
            cut_seen = false;
            cut_at = -1;
            if (!ref_ended) {
              for (size_t i = popped; i < beats.size(); i++) {
                if (beats[i].seq >= cut) {
                  cut_at = (long)i;
                  break;
                }
                if (beats[i].last) break;
              }
              if (cut_at == (long)popped) push_token(KIND_CUT_END);
            }
            mode = 2;
            wait = 0;
          } else if (wait > 64) {
            fail("frozen not reported");
            return false;
          }
          break;
        case 2:
          if ((cut_seen || ref_ended) && expect.empty()) {
            mode = 3;
            wait = 20 + rnd(40);
          }
          break;
        case 3:
          if (--wait <= 0) {
            freeze = false;
            cut_valid = false;
            resume = true;
            cut_at = -1;
            if (ref_ended) push_token(KIND_FRAME_END);
            mode = 0;
          }
          break;
      }

      apply_controls();
      top->pi_pw_ready = rnd(100) >= (uint32_t)stall_pct;
      drive_beat();
      tick();

      if (popped != last_pop) {
        last_pop = popped;
        idle = 0;
      } else {
        idle++;
      }
      if (ref_ended && popped == beats.size() && expect.empty() && expect_drop.empty() &&
          mode == 0 && top->pi_idle) {
        done = true;
        break;
      }
      if (idle > 20000) {
        fail("no progress");
        return false;
      }
    }
    if (!done) fail("frame did not finish");
    return done;
  }

  bool do_abort() {
    aborting = true;
    reserve_clear();
    top->ax_abort = 1;
    top->ts_pi_freeze = 0;
    top->ts_pi_cut_valid = 0;
    bool tlast_taken = false;
    for (size_t i = 0; i < sent; i++)
      if (beats[i].last) tlast_taken = true;
    long t = 0;
    for (; t < 20000; t++) {
      top->pi_pw_ready = rnd(2);
      if (!tlast_taken && sent < beats.size()) {
        drive_beat();
      } else {
        top->s_tri_tvalid = 0;
      }
      bool port = top->s_tri_tvalid;
      tick();
      if (port && sent > 0 && beats[sent - 1].last) tlast_taken = true;
      if (top->pi_idle && tlast_taken) break;
    }
    check(top->pi_idle && sent == beats.size(), "abort drains to TLAST");
    top->ax_abort = 0;
    top->s_tri_tvalid = 0;
    beats.clear();
    sent = popped = 0;
    ref_cutp = ref_marker = 0;
    ref_ended = false;
    expect.clear();
    expect_drop.clear();
    freeze = cut_valid = false;
    tick();
    aborting = false;
    return true;
  }
};

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  Tb tb;
  tb.ctx.reset(new VerilatedContext);
  tb.ctx->commandArgs(argc, argv);
  tb.top.reset(new Vqm_prim_in(tb.ctx.get()));
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  tb.rng.seed(seed * 7919 + 17);

  tb.top->clk = 0;
  tb.top->rst_n = 1;
  tb.idle_inputs();
  tb.top->eval();
  tb.reset(4);

  // Sustained rate: no gaps, no backpressure, no window
  tb.load_states();
  for (int i = 0; i < 256; i++) {
    tb.ref.st[i].cull = 0;
    tb.ref.st[i].scis = 0;
  }
  // Face culling and scissors off for the rate stream
  for (int i = 0; i < 256; i++) {
    tb.top->ax_st_valid = 1;
    tb.top->ax_st_index = i;
    for (int k = 0; k < 8; k++) tb.top->ax_st_data[k] = 0;
    tb.top->ax_st_data[0] = tb.ref.st[i].frontcw << 2;
    tb.tick();
  }
  tb.top->ax_st_valid = 0;
  tb.gap_pct = 0;
  tb.stall_pct = 0;
  tb.make_frame(4000, 0, 0);
  tb.start_frame();
  uint64_t first = 0, lastc = 0;
  {
    size_t n0 = 0;
    for (long t = 0; t < 20000 && !(tb.ref_ended && tb.expect.empty()); t++) {
      tb.apply_controls();
      tb.top->pi_pw_ready = 1;
      tb.drive_beat();
      tb.tick();
      if (tb.sent == 1 && n0 == 0) first = tb.cycle;
      if (tb.sent != n0) lastc = tb.cycle;
      n0 = tb.sent;
    }
  }
  double rate = (double)(tb.beats.size() - 1) / (double)(lastc - first);
  printf("sustained rate: %.3f triangles per clock (%zu beats)\n", rate, tb.beats.size());
  tb.check(rate > 0.99, "sustained rate below one per clock");

  // Random frames
  int frames = 0, aborts = 0, resets = 0;
  for (int f = 0; f < 40 && tb.errors == 0; f++) {
    tb.gap_pct = tb.rnd(4) == 0 ? 0 : tb.rnd(60);
    tb.stall_pct = tb.rnd(4) == 0 ? 0 : tb.rnd(60);
    tb.load_states();
    int n = 100 + tb.rnd(700);
    tb.make_frame(n, tb.rnd(3) ? 2 : 0, tb.rnd(10));
    tb.start_frame();
    int kind = tb.rnd(10);
    if (kind == 0) {
      // Reset in mid-traffic
      long at = tb.rnd(n);
      for (long t = 0; t < 100000 && (long)tb.sent < at; t++) {
        tb.apply_controls();
        tb.top->pi_pw_ready = tb.rnd(2);
        tb.drive_beat();
        tb.tick();
      }
      tb.top->rst_n = 0;
      tb.top->eval();
      tb.check(!tb.top->s_tri_tready && !tb.top->pi_pw_valid, "outputs low in reset");
      tb.reset(3);
      resets++;
      continue;
    }
    long abort_at = (kind == 1) ? (long)tb.rnd(n + 1) : -1;
    if (abort_at >= 0) aborts++;
    tb.run_frame(tb.rnd(2), tb.rnd(3) != 0, abort_at);
    frames++;
  }

  // Small rooms: outside a cut a triangle is taken only while the counts of
  // the triangles taken before it fit the rooms
  int gated_frames = 0;
  for (int f = 0; f < 12 && tb.errors == 0; f++) {
    tb.gap_pct = tb.rnd(3) == 0 ? 0 : tb.rnd(40);
    tb.stall_pct = tb.rnd(3) == 0 ? 0 : tb.rnd(40);
    tb.load_states();
    tb.room_l = tb.rnd(4) == 0 ? 0 : tb.rnd(f < 6 ? 40 : 4000);
    tb.room_p = tb.rnd(4) == 0 ? 0 : tb.rnd(12);
    tb.make_frame(100 + tb.rnd(300), 0, tb.rnd(5));
    tb.start_frame();
    long before = tb.n_gated;
    tb.run_frame(tb.rnd(2), tb.rnd(2), -1);
    if (tb.n_gated > before) gated_frames++;
  }
  tb.check(gated_frames > 0, "no frame held back by the rooms");
  tb.room_l = tb.room_p = 1ull << 34;

  // Stop after the end of input, then an abort with nothing left to drop
  if (tb.errors == 0) {
    tb.gap_pct = 0;
    tb.stall_pct = 0;
    tb.make_frame(20, 0, 0);
    tb.start_frame();
    tb.run_frame(false, false, -1);
    tb.freeze = true;
    tb.apply_controls();
    tb.tick();
    tb.tick();
    tb.check(tb.top->pi_ts_frozen, "frozen at once after the end of input");
    tb.cut = tb.top->pi_ts_cutp;
    tb.cut_valid = true;
    for (int i = 0; i < 20; i++) {
      tb.apply_controls();
      tb.tick();
    }
    tb.check(tb.expect.empty(), "no token for a cut after the end of input");
    tb.freeze = tb.cut_valid = false;
    tb.resume = true;
    tb.push_token(KIND_FRAME_END);
    tb.apply_controls();
    tb.tick();
    tb.resume = false;
    tb.top->pi_pw_ready = 1;
    for (int i = 0; i < 30; i++) {
      tb.apply_controls();
      tb.tick();
    }
    tb.check(tb.expect.empty(), "FRAME_END repeated on resume");
    tb.aborting = true;
    tb.top->ax_abort = 1;
    tb.tick();
    tb.tick();
    tb.check(tb.top->pi_idle && !tb.top->s_tri_tready, "abort after the end of input");
    tb.top->ax_abort = 0;
    tb.tick();
    tb.aborting = false;
  }

  printf("frames %d, aborts %d, resets %d, %d frames and %ld cycles held by the rooms\n", frames,
         aborts, resets, gated_frames, tb.n_gated);
  printf("out: %ld triangles, %ld FRAME_END, %ld CUT_END; %ld culled, %ld dropped, %ld markers, "
         "%ld cycles blocked by the window\n",
         tb.n_out[KIND_TRI], tb.n_out[KIND_FRAME_END], tb.n_out[KIND_CUT_END], tb.n_culled,
         tb.n_drop, tb.n_marker, tb.n_blocked);
  if (tb.errors) {
    printf("FAIL qm_prim_in: %d errors in %ld checks\n", tb.errors, tb.checks);
    return 1;
  }
  printf("PASS qm_prim_in: %ld checks\n", tb.checks);
  return 0;
}
