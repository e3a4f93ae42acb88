// =============================================================================
// tb_prim_wr.cpp : qm_prim_wr against an independent block packer
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vqm_prim_wr.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Bit helpers and record layout
// -----------------------------------------------------------------------------
static const int PR_W = 350;
static const int PR_WORDS = 11;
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

struct Vtx {
  uint32_t x, y, z;  // 24 bits each
  bool operator==(const Vtx &o) const { return x == o.x && y == o.y && z == o.z; }
};

struct Item {
  int kind;
  Vtx v[3];
  uint32_t seq;
  uint32_t state;
  int front;
  uint32_t box;
  Bits rec;
};

static Bits make_rec(const Item &it) {
  Bits r(PR_WORDS, 0);
  put(r, 0, 3, it.kind);
  if (it.kind != KIND_TRI) return r;
  for (int i = 0; i < 3; i++) {
    put(r, 3 + 72 * i, 24, it.v[i].x);
    put(r, 3 + 72 * i + 24, 24, it.v[i].y);
    put(r, 3 + 72 * i + 48, 24, it.v[i].z);
  }
  put(r, 219, 32, it.seq);
  put(r, 251, 8, it.state);
  put(r, 259, 1, it.front);
  put(r, 292, 32, it.box);
  return r;
}

// -----------------------------------------------------------------------------
// Independent packer, interface section 5.1
// -----------------------------------------------------------------------------
struct Block {
  uint64_t addr;
  std::vector<uint8_t> bytes;
};

struct Packer {
  uint64_t base = 0;
  uint32_t blocks = 0;
  uint32_t used = 0;  // blocks opened this epoch
  bool open = false;
  std::vector<Vtx> verts;
  std::vector<uint32_t> words;
  uint32_t index = 0;
  std::deque<Block> closed;  // closed, not yet matched against a write

  void epoch() {
    used = 0;
    open = false;
    verts.clear();
    words.clear();
  }

  void close() {
    if (!open) return;
    Block b;
    b.addr = base + 128ull * index;
    b.bytes.assign(128, 0);
    b.bytes[0] = (uint8_t)words.size();
    b.bytes[1] = (uint8_t)verts.size();
    for (size_t k = 0; k < words.size(); k++)
      for (int j = 0; j < 4; j++) b.bytes[4 + 4 * k + j] = (uint8_t)(words[k] >> (8 * j));
    for (size_t k = 0; k < verts.size(); k++) {
      uint32_t f[3] = {verts[k].x, verts[k].y, verts[k].z};
      for (int c = 0; c < 3; c++)
        for (int j = 0; j < 3; j++) b.bytes[36 + 9 * k + 3 * c + j] = (uint8_t)(f[c] >> (8 * j));
    }
    closed.push_back(b);
    open = false;
    verts.clear();
    words.clear();
  }

  // Local indices against the given vertex list, appending new vertices
  static int place(std::vector<Vtx> &vs, const Vtx &v) {
    for (size_t k = 0; k < vs.size(); k++)
      if (vs[k] == v) return (int)k;
    vs.push_back(v);
    return (int)vs.size() - 1;
  }

  // False when a block is needed and none is left
  bool add(const Item &it, uint32_t &ref) {
    std::vector<Vtx> trial = verts;
    int idx[3];
    for (int i = 0; i < 3; i++) idx[i] = place(trial, it.v[i]);
    if (!open || words.size() == 8 || trial.size() > 10) {
      if (used == blocks) return false;
      close();
      open = true;
      index = used++;
      trial.clear();
      for (int i = 0; i < 3; i++) idx[i] = place(trial, it.v[i]);
    }
    verts = trial;
    uint32_t w = (it.state & 0xFF) | ((uint32_t)it.front << 8) | ((uint32_t)idx[0] << 9) |
                 ((uint32_t)idx[1] << 13) | ((uint32_t)idx[2] << 17);
    ref = (index << 3) | (uint32_t)words.size();
    words.push_back(w);
    return true;
  }
};

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
struct Expect {
  Bits rec;
  int kind;
};

struct Tb {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vqm_prim_wr> top;
  std::mt19937_64 rng;
  Packer pk;
  uint64_t cycle = 0;
  long checks = 0;
  int errors = 0;

  std::deque<Item> input;      // items still to send
  std::deque<Expect> expect;   // outputs still to see
  bool oom_expected = false;

  // Memory model
  std::deque<uint64_t> aw_q;
  std::vector<uint8_t> w_bytes;
  std::deque<std::pair<uint64_t, int>> b_q;  // due cycle
  bool aborting = false;
  bool aw_pend_prev = false;
  bool in_fire = false;

  int gap_pct = 20, stall_pct = 20, aw_stall = 20, w_stall = 20;
  int b_min = 5, b_max = 60;
  long n_tri = 0, n_blocks = 0, n_tokens = 0, n_place = 0, n_tri_seg = 0;

  uint32_t rnd(uint32_t n) { return (uint32_t)(rng() % n); }

  void fail(const char *m) {
    if (errors < 20) printf("ERROR cycle %lu: %s\n", (unsigned long)cycle, m);
    errors++;
  }
  void check(bool ok, const char *m) {
    checks++;
    if (!ok) fail(m);
  }

  void idle_inputs() {
    top->pi_pw_valid = 0;
    top->pw_su_ready = 0;
    top->pw_mw_aw_ready = 0;
    top->pw_mw_w_ready = 0;
    top->pw_mw_b_valid = 0;
    top->pw_mw_b_resp = 0;
    top->ax_job_start = 0;
    top->ax_abort = 0;
    top->ts_bin_release = 0;
  }

  void tick() {
    top->clk = 0;
    top->eval();
    sample();
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    cycle++;
    top->pw_mw_b_valid = 0;
  }

  // ---------------------------------------------------------------------------
  // Drivers, set before the edge
  // ---------------------------------------------------------------------------
  void drive() {
    if (!(top->pi_pw_valid && !in_fire)) {
      top->pi_pw_valid = 0;
      if (!input.empty() && rnd(100) >= (uint32_t)gap_pct) {
        Bits r = make_rec(input.front());
        for (int i = 0; i < PR_WORDS; i++) top->pi_pw_data[i] = r[i];
        top->pi_pw_valid = 1;
      }
    }
    top->pw_su_ready = rnd(100) >= (uint32_t)stall_pct;
    top->pw_mw_aw_ready = rnd(100) >= (uint32_t)aw_stall;
    top->pw_mw_w_ready = rnd(100) >= (uint32_t)w_stall;
    top->pw_mw_b_valid = 0;
    if (!b_q.empty() && b_q.front().first <= cycle) {
      top->pw_mw_b_valid = 1;
      top->pw_mw_b_resp = 0;
    }
  }

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  void sample() {
    if (!top->rst_n) {
      in_fire = false;
      check(!top->pi_pw_ready && !top->pw_su_valid && !top->pw_mw_aw_valid &&
                !top->pw_mw_w_valid,
            "handshake signals in reset");
      return;
    }
    in_fire = top->pi_pw_valid && top->pi_pw_ready;
    if (in_fire) on_input();
    if (top->pw_pi_place) n_place++;
    if (top->pw_mw_b_valid) {
      check(!b_q.empty(), "B response model");
      if (!b_q.empty()) b_q.pop_front();
    }
    if (top->pw_mw_aw_valid && top->pw_mw_aw_ready) {
      check(top->pw_mw_aw_len == 3, "burst length");
      check((top->pw_mw_aw_addr & 127) == 0, "burst alignment");
      aw_q.push_back(top->pw_mw_aw_addr);
    }
    if (aborting && top->pw_mw_aw_valid && !aw_pend_prev) fail("new address issued during abort");
    aw_pend_prev = top->pw_mw_aw_valid && !top->pw_mw_aw_ready;
    if (top->pw_mw_w_valid && top->pw_mw_w_ready) on_w();
    if (top->pw_su_valid && top->pw_su_ready && !aborting) on_out();
  }

  void on_input() {
    if (input.empty()) {
      fail("input taken beyond the stream");
      return;
    }
    Item it = input.front();
    input.pop_front();
    if (aborting) return;
    Expect e;
    e.kind = it.kind;
    e.rec = make_rec(it);
    if (it.kind == KIND_TRI) {
      uint32_t ref;
      if (oom_expected || !pk.add(it, ref)) {
        oom_expected = true;
        return;
      }
      n_tri_seg++;
      put(e.rec, 260, 32, ref);
    } else {
      if (oom_expected) return;
      pk.close();
    }
    expect.push_back(e);
  }

  void on_w() {
    check(!aw_q.empty(), "write data before its address");
    for (int i = 0; i < 8; i++)
      for (int j = 0; j < 4; j++) w_bytes.push_back((uint8_t)(top->pw_mw_w_data[i] >> (8 * j)));
    check(top->pw_mw_w_strb == 0xFFFFFFFFu, "full strobes");
    bool last = top->pw_mw_w_last;
    check(last == (w_bytes.size() == 128), "last beat");
    if (w_bytes.size() < 128 || aw_q.empty()) return;
    uint64_t addr = aw_q.front();
    aw_q.pop_front();
    b_q.push_back({cycle + b_min + rnd(b_max - b_min + 1), 0});
    if (!aborting) {
      if (pk.closed.empty()) {
        fail("unexpected block write");
      } else {
        Block b = pk.closed.front();
        pk.closed.pop_front();
        if (b.addr != addr) {
          char m[120];
          snprintf(m, sizeof m, "block address %010llx, expected %010llx",
                   (unsigned long long)addr, (unsigned long long)b.addr);
          fail(m);
        }
        checks++;
        if (b.bytes != w_bytes) {
          char m[200];
          int k = 0;
          while (k < 128 && b.bytes[k] == w_bytes[k]) k++;
          snprintf(m, sizeof m, "block image at %010llx differs from byte %d (%02x, expected %02x)",
                   (unsigned long long)addr, k, w_bytes[k], b.bytes[k]);
          fail(m);
        }
        n_blocks++;
      }
    }
    w_bytes.clear();
  }

  void on_out() {
    Bits got(PR_WORDS);
    for (int i = 0; i < PR_WORDS; i++) got[i] = top->pw_su_data[i];
    got[PR_WORDS - 1] &= (1u << (PR_W % 32)) - 1;
    if (expect.empty()) {
      fail("unexpected output");
      return;
    }
    Expect e = expect.front();
    expect.pop_front();
    checks++;
    if (got != e.rec) {
      char m[160];
      snprintf(m, sizeof m, "record kind %d seq %u ref %08x, expected kind %d seq %u ref %08x",
               (int)get(got, 0, 3), (unsigned)get(got, 219, 32), (unsigned)get(got, 260, 32),
               e.kind, (unsigned)get(e.rec, 219, 32), (unsigned)get(e.rec, 260, 32));
      fail(m);
    }
    if (e.kind == KIND_TRI) {
      n_tri++;
    } else {
      n_tokens++;
      check(b_q.empty() && aw_q.empty() && w_bytes.empty() && pk.closed.empty(),
            "token passed before its B responses");
    }
  }

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  Vtx rv(int range) {
    Vtx v;
    v.x = rnd(range) & 0xFFFFFF;
    v.y = rnd(range) & 0xFFFFFF;
    v.z = rnd(range) & 0xFFFFFF;
    if (range > 1000) {
      v.x = (uint32_t)rng() & 0xFFFFFF;
      v.y = (uint32_t)rng() & 0xFFFFFF;
      v.z = (uint32_t)rng() & 0xFFFFFF;
    }
    return v;
  }

  uint32_t seq_next = 1;

  Item tri(const Vtx &a, const Vtx &b, const Vtx &c) {
    Item it;
    it.kind = KIND_TRI;
    it.v[0] = a;
    it.v[1] = b;
    it.v[2] = c;
    it.seq = seq_next++;
    it.state = rnd(256);
    it.front = rnd(2);
    it.box = (uint32_t)rng();
    return it;
  }

  // mode 0 strip, 1 fan, 2 small pool, 3 independent, 4 mixed
  void gen(int n, int mode) {
    std::vector<Vtx> pool;
    for (int i = 0; i < 12; i++) pool.push_back(rv(1 << 24));
    Vtx s0 = rv(1 << 24), s1 = rv(1 << 24);
    Vtx hub = rv(1 << 24);
    for (int i = 0; i < n; i++) {
      int m = mode == 4 ? (int)rnd(4) : mode;
      if (m == 4 || rnd(200) == 0) m = 3;
      Item it;
      if (m == 0) {
        Vtx s2 = rv(1 << 24);
        it = (i & 1) ? tri(s1, s0, s2) : tri(s0, s1, s2);
        s0 = s1;
        s1 = s2;
      } else if (m == 1) {
        Vtx s2 = rv(1 << 24);
        it = tri(hub, s1, s2);
        s1 = s2;
      } else if (m == 2) {
        it = tri(pool[rnd(12)], pool[rnd(12)], pool[rnd(12)]);
        if (rnd(8) == 0) {
          // Same x and y, other depth
          it.v[1] = it.v[0];
          it.v[1].z ^= 1;
        }
      } else {
        it = tri(rv(1 << 24), rv(1 << 24), rv(1 << 24));
      }
      input.push_back(it);
    }
  }

  void token(int kind) {
    Item it;
    it.kind = kind;
    input.push_back(it);
  }

  struct Region {
    uint64_t base;
    uint32_t blocks, wm;
  };

  Region reg;

  void config(uint32_t blocks, uint32_t wm) {
    int inst = rnd(4);
    top->ax_cfg_inst = inst;
    for (int k = 0; k < 5; k++) top->ax_cfg_prim_base[k] = (uint32_t)rng();
    for (int k = 0; k < 4; k++) top->ax_cfg_prim_blocks[k] = (uint32_t)rng();
    for (int k = 0; k < 4; k++) top->ax_cfg_prim_wm[k] = (uint32_t)rng();
    reg.base = ((rng() & 0xFFFFFFFFFFull) & ~127ull);
    if (reg.base + 128ull * blocks >= (1ull << 40)) reg.base = 0;
    reg.blocks = blocks;
    reg.wm = wm;
    Bits bb(5, 0), bl(4, 0), bw(4, 0);
    for (int k = 0; k < 5; k++) bb[k] = top->ax_cfg_prim_base[k];
    for (int k = 0; k < 4; k++) bl[k] = top->ax_cfg_prim_blocks[k];
    for (int k = 0; k < 4; k++) bw[k] = top->ax_cfg_prim_wm[k];
    put(bb, 40 * inst, 40, reg.base);
    put(bl, 32 * inst, 32, blocks);
    put(bw, 32 * inst, 32, wm);
    for (int k = 0; k < 5; k++) top->ax_cfg_prim_base[k] = bb[k];
    for (int k = 0; k < 4; k++) top->ax_cfg_prim_blocks[k] = bl[k];
    for (int k = 0; k < 4; k++) top->ax_cfg_prim_wm[k] = bw[k];
    pk.base = reg.base;
    pk.blocks = blocks;
  }

  void job_start() {
    pk.epoch();
    pk.closed.clear();
    oom_expected = false;
    n_place = n_tri_seg = 0;
    // The descriptor is stored well before the start, as qm_axi_regs does
    tick();
    tick();
    top->ax_job_start = 1;
    tick();
    top->ax_job_start = 0;
  }

  void release() {
    pk.epoch();
    top->ts_bin_release = 1;
    drive();
    tick();
    top->ts_bin_release = 0;
  }

  // Runs until every input is taken and every output seen, or until stuck
  bool run(long limit) {
    long idle = 0;
    size_t last_in = input.size(), last_out = expect.size();
    for (long t = 0; t < limit; t++) {
      drive();
      tick();
      if (input.empty() && expect.empty() && pk.closed.empty() && b_q.empty()) return true;
      if (input.size() != last_in || expect.size() != last_out) idle = 0;
      else idle++;
      last_in = input.size();
      last_out = expect.size();
      if (idle > 3000) return false;
    }
    return false;
  }

  void settle(int n) {
    for (int i = 0; i < n; i++) {
      drive();
      tick();
    }
  }

  // Stop, room in thirds of a block and one slot event per triangle
  void check_stop() {
    uint32_t free_blocks = reg.blocks - pk.used;
    int64_t room3 = 3 * ((int64_t)free_blocks - (int64_t)reg.wm);
    int64_t got = (int64_t)((uint64_t)top->pw_pi_room << 28) >> 28;
    check((bool)top->pw_ts_stop_req == (free_blocks < reg.wm), "stop request");
    check(got == room3, "primitive room");
    check(n_place == n_tri_seg, "one slot event per triangle");
  }

  void abort() {
    aborting = true;
    top->ax_abort = 1;
    long t = 0;
    for (; t < 20000; t++) {
      drive();
      top->pi_pw_valid = 0;
      tick();
      if (top->pw_idle && b_q.empty()) break;
    }
    check(top->pw_idle, "idle after abort");
    check(aw_q.empty() && w_bytes.empty(), "abort left a burst open");
    top->ax_abort = 0;
    input.clear();
    expect.clear();
    pk.closed.clear();
    pk.epoch();
    tick();
    aborting = false;
  }

  void reset() {
    idle_inputs();
    top->rst_n = 0;
    top->eval();
    check(!top->pi_pw_ready && !top->pw_su_valid && !top->pw_mw_aw_valid && !top->pw_mw_w_valid,
          "outputs in reset");
    for (int i = 0; i < 3; i++) tick();
    top->rst_n = 1;
    aw_q.clear();
    aw_pend_prev = false;
    w_bytes.clear();
    b_q.clear();
    input.clear();
    expect.clear();
    pk.closed.clear();
    pk.epoch();
    for (int i = 0; i < 3; i++) tick();
  }
};

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  Tb tb;
  tb.ctx.reset(new VerilatedContext);
  tb.ctx->commandArgs(argc, argv);
  tb.top.reset(new Vqm_prim_wr(tb.ctx.get()));
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  tb.rng.seed(seed * 104729 + 3);

  tb.top->clk = 0;
  tb.top->rst_n = 1;
  tb.idle_inputs();
  tb.top->eval();
  tb.reset();

  // Sustained rate on strips and on independent triangles
  const char *names[2] = {"strip", "independent"};
  int modes[2] = {0, 3};
  for (int r = 0; r < 2; r++) {
    tb.gap_pct = tb.stall_pct = tb.aw_stall = tb.w_stall = 0;
    tb.config(100000, 10);
    tb.job_start();
    tb.gen(4000, modes[r]);
    tb.token(KIND_FRAME_END);
    long n_in = (long)tb.input.size();
    uint64_t c0 = tb.cycle;
    long first = -1, last = 0;
    for (long t = 0; t < 40000 && !tb.input.empty(); t++) {
      size_t before = tb.input.size();
      tb.drive();
      tb.tick();
      if (tb.input.size() != before) {
        if (first < 0) first = (long)(tb.cycle - c0);
        last = (long)(tb.cycle - c0);
      }
    }
    tb.check(tb.run(100000), "rate stream finished");
    double rate = (double)(n_in - 2) / (double)(last - first);
    printf("sustained rate, %s: %.3f triangles per clock\n", names[r], rate);
    if (r == 0) tb.check(rate > 0.99, "strip rate below one per clock");
  }

  // Random segments
  int segs = 0, aborts = 0, resets = 0, ooms = 0;
  for (int s = 0; s < 60 && tb.errors == 0; s++) {
    tb.gap_pct = tb.rnd(4) == 0 ? 0 : tb.rnd(50);
    tb.stall_pct = tb.rnd(4) == 0 ? 0 : tb.rnd(50);
    tb.aw_stall = tb.rnd(70);
    tb.w_stall = tb.rnd(70);
    tb.b_min = 1 + tb.rnd(20);
    tb.b_max = tb.b_min + tb.rnd(200);
    int kind = tb.rnd(12);
    uint32_t blocks = (kind == 0) ? 2 + tb.rnd(20) : 200 + tb.rnd(2000);
    tb.config(blocks, tb.rnd(blocks + 2));
    tb.job_start();
    tb.settle(3);
    tb.check_stop();

    int epochs = 1 + tb.rnd(3);
    bool stuck = false;
    for (int e = 0; e < epochs && !stuck; e++) {
      tb.gen(50 + tb.rnd(600), tb.rnd(5));
      tb.token(e == epochs - 1 ? KIND_FRAME_END : KIND_CUT_END);
      if (kind == 1) {
        // Abort in mid-traffic
        tb.settle(tb.rnd(800));
        tb.abort();
        aborts++;
        stuck = true;
        break;
      }
      if (kind == 2) {
        // Reset in mid-traffic, writes outstanding
        tb.settle(tb.rnd(800));
        tb.reset();
        resets++;
        stuck = true;
        break;
      }
      bool ok = tb.run(400000);
      if (tb.oom_expected) {
        tb.settle(50);
        tb.check(tb.top->pw_ts_oom, "out of blocks reported");
        tb.check(tb.expect.empty(), "outputs before the lack of blocks");
        tb.abort();
        ooms++;
        stuck = true;
        break;
      }
      if (!ok)
        printf("stuck: input %zu expect %zu closed %zu b_q %zu aw_q %zu w %zu su_valid %d "
               "in_ready %d aw_valid %d w_valid %d oom %d\n",
               tb.input.size(), tb.expect.size(), tb.pk.closed.size(), tb.b_q.size(),
               tb.aw_q.size(), tb.w_bytes.size(), tb.top->pw_su_valid, tb.top->pi_pw_ready,
               tb.top->pw_mw_aw_valid, tb.top->pw_mw_w_valid, tb.top->pw_ts_oom);
      tb.check(ok, "segment finished");
      tb.check(!tb.top->pw_ts_oom, "spurious out of blocks");
      tb.settle(4);
      tb.check_stop();
      if (e != epochs - 1) {
        tb.release();
        tb.settle(4);
        tb.check_stop();
      }
    }
    tb.check(stuck || tb.top->pw_idle, "idle at frame end");
    segs++;
  }

  printf("segments %d, aborts %d, resets %d, out of blocks %d\n", segs, aborts, resets, ooms);
  printf("out: %ld triangles, %ld tokens, %ld blocks checked\n", tb.n_tri, tb.n_tokens,
         tb.n_blocks);
  if (tb.errors) {
    printf("FAIL qm_prim_wr: %d errors in %ld checks\n", tb.errors, tb.checks);
    return 1;
  }
  printf("PASS qm_prim_wr: %ld checks\n", tb.checks);
  return 0;
}
