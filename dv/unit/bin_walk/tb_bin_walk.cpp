// =============================================================================
// tb_bin_walk.cpp : qm_bin_walk tile sets against the binning predicate
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vqm_bin_walk_tb_top.h"
#include "verilated.h"

typedef __int128 i128;
typedef std::vector<uint32_t> Bits;

// -----------------------------------------------------------------------------
// Record layouts
// -----------------------------------------------------------------------------
static const int BE_W = 423;
static const int PR_W = 350;
static const int PR_V0 = 3, PR_SEQ = 219, PR_REF = 260, PR_TX0 = 292;
static const int BW_W = 85;
static const int BE_SEQ = 3, BE_REF = 35, BE_BOX = 67, BE_E0 = 99;
static const int BW_GX = 3, BW_GY = 10, BW_MASK = 17, BW_SEQ = 21, BW_REF = 53;

static const int KIND_TRI = 0;
static const int KIND_FRAME_END = 3;
static const int KIND_CUT_END = 4;
static const int KIND_PRIM_END = 5;
static const int KIND_TRI_LAST = 6;

static void put(Bits &b, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t m = 1u << (bit % 32);
    if (i < 64 && ((v >> i) & 1))
      b[bit / 32] |= m;
    else
      b[bit / 32] &= ~m;
  }
}

static void put_signed(Bits &b, int lsb, int width, int64_t v) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t m = 1u << (bit % 32);
    int64_t s = i < 63 ? (v >> i) : (v >> 63);
    if (s & 1)
      b[bit / 32] |= m;
    else
      b[bit / 32] &= ~m;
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
// Reference: edges of 10.2 and the predicate of 10.4, as tile sets
// -----------------------------------------------------------------------------
struct Edge {
  int64_t a, b, c;  // c biased, at the origin (0, 0)
};

struct Item {
  int kind;
  uint32_t seq, ref;
  int64_t x[3], y[3];
  int box[4];  // tx0, ty0, tx1, ty1
  Edge e[3];
  std::set<int> tiles;
};

static int64_t area_of(const int64_t *x, const int64_t *y) {
  return (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
}

static void make_edges(Item &it) {
  int64_t x[3] = {it.x[0], it.x[1], it.x[2]}, y[3] = {it.y[0], it.y[1], it.y[2]};
  if (area_of(x, y) < 0) {
    std::swap(x[1], x[2]);
    std::swap(y[1], y[2]);
  }
  static const int from[3] = {1, 2, 0}, to[3] = {2, 0, 1};
  for (int k = 0; k < 3; k++) {
    int a = from[k], b = to[k];
    Edge &e = it.e[k];
    e.a = y[a] - y[b];
    e.b = x[b] - x[a];
    bool tl = e.a > 0 || (e.a == 0 && e.b > 0);
    e.c = x[a] * y[b] - x[b] * y[a] - (tl ? 0 : 1);
  }
}

static bool tile_listed(const Item &it, int tx, int ty) {
  for (int k = 0; k < 3; k++) {
    const Edge &e = it.e[k];
    int64_t cx = 8192 * (int64_t)tx + (e.a > 0 ? 8160 : 32);
    int64_t cy = 8192 * (int64_t)ty + (e.b > 0 ? 8160 : 32);
    if ((i128)e.a * cx + (i128)e.b * cy + e.c < 0) return false;
  }
  return true;
}

static void reference(Item &it) {
  for (int ty = it.box[1]; ty <= it.box[3]; ty++)
    for (int tx = it.box[0]; tx <= it.box[2]; tx++)
      if (tile_listed(it, tx, ty)) it.tiles.insert(ty * 256 + tx);
}

static Bits pack(const Item &it) {
  Bits b((BE_W + 31) / 32, 0);
  put(b, 0, 3, it.kind);
  put(b, BE_SEQ, 32, it.seq);
  put(b, BE_REF, 32, it.ref);
  for (int k = 0; k < 4; k++) put(b, BE_BOX + 8 * k, 8, it.box[k]);
  if (it.kind != KIND_TRI) return b;
  // C at the origin of the first 8x8-tile block, as qm_setup sends it
  int64_t ox = 8192 * (int64_t)(it.box[0] & ~7), oy = 8192 * (int64_t)(it.box[1] & ~7);
  for (int k = 0; k < 3; k++) {
    const Edge &e = it.e[k];
    put_signed(b, BE_E0 + 108 * k, 26, e.a);
    put_signed(b, BE_E0 + 108 * k + 26, 26, e.b);
    put_signed(b, BE_E0 + 108 * k + 52, 56, e.a * ox + e.b * oy + e.c);
  }
  return b;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
static std::mt19937_64 rng;
static int64_t rnd(int64_t lo, int64_t hi) {
  return lo + (int64_t)(rng() % (uint64_t)(hi - lo + 1));
}

// Primitive record for qm_setup, vertices in input order
static Bits pack_primitive(const Item &it) {
  Bits b((PR_W + 31) / 32, 0);
  put(b, 0, 3, it.kind);
  for (int k = 0; k < 3; k++) {
    put(b, PR_V0 + 72 * k, 24, (uint64_t)it.x[k]);
    put(b, PR_V0 + 72 * k + 24, 24, (uint64_t)it.y[k]);
    put(b, PR_V0 + 72 * k + 48, 24, (uint64_t)rnd(0, (1 << 24) - 1));
  }
  put(b, PR_SEQ, 32, it.seq);
  put(b, PR_REF, 32, it.ref);
  for (int k = 0; k < 4; k++) put(b, PR_TX0 + 8 * k, 8, it.box[k]);
  return b;
}

static uint32_t seq_next = 1;
static long checks = 0, errors = 0;

static int tile_of(int64_t v) {
  int64_t t = v >= 0 ? v / 8192 : -((-v + 8191) / 8192);
  return (int)std::max<int64_t>(0, std::min<int64_t>(255, t));
}

static bool make_tri(Item &it, int mode, int target_tiles) {
  it = Item();
  it.kind = KIND_TRI;
  it.seq = seq_next++;
  it.ref = (uint32_t)rng();
  int64_t lim = 8192 * (int64_t)target_tiles;
  for (int k = 0; k < 3; k++) {
    switch (mode) {
      case 0:  // anywhere in the guard band
        it.x[k] = rnd(-(1 << 23), (1 << 23) - 1);
        it.y[k] = rnd(-(1 << 23), (1 << 23) - 1);
        break;
      case 1:  // tiny, inside a tile or across a corner
        it.x[k] = (k == 0) ? rnd(0, lim) : it.x[0] + rnd(-3000, 3000);
        it.y[k] = (k == 0) ? rnd(0, lim) : it.y[0] + rnd(-3000, 3000);
        break;
      case 2:  // vertices on tile corners
        it.x[k] = 8192 * rnd(-2, target_tiles + 2);
        it.y[k] = 8192 * rnd(-2, target_tiles + 2);
        break;
      case 3:  // medium
        it.x[k] = (k == 0) ? rnd(-20000, lim) : it.x[0] + rnd(-300000, 300000);
        it.y[k] = (k == 0) ? rnd(-20000, lim) : it.y[0] + rnd(-300000, 300000);
        break;
      default:  // corners close to tile sample extents
        it.x[k] = 8192 * rnd(0, target_tiles) + (rnd(0, 1) ? 32 : 8160) + rnd(-1, 1);
        it.y[k] = 8192 * rnd(0, target_tiles) + (rnd(0, 1) ? 32 : 8160) + rnd(-1, 1);
        break;
    }
    it.x[k] = std::max<int64_t>(-(1 << 23), std::min<int64_t>((1 << 23) - 1, it.x[k]));
    it.y[k] = std::max<int64_t>(-(1 << 23), std::min<int64_t>((1 << 23) - 1, it.y[k]));
  }
  if (area_of(it.x, it.y) == 0) return false;
  int64_t mnx = std::min({it.x[0], it.x[1], it.x[2]}), mxx = std::max({it.x[0], it.x[1], it.x[2]});
  int64_t mny = std::min({it.y[0], it.y[1], it.y[2]}), mxy = std::max({it.y[0], it.y[1], it.y[2]});
  if (mxx < 0 || mxy < 0 || mnx >= lim || mny >= lim) return false;
  it.box[0] = tile_of(mnx);
  it.box[1] = tile_of(mny);
  it.box[2] = std::min(target_tiles - 1, tile_of(mxx));
  it.box[3] = std::min(target_tiles - 1, tile_of(mxy));
  if (rnd(0, 5) == 0) {  // scissor inside the box
    it.box[0] = (int)rnd(it.box[0], it.box[2]);
    it.box[1] = (int)rnd(it.box[1], it.box[3]);
    it.box[2] = (int)rnd(it.box[0], it.box[2]);
    it.box[3] = (int)rnd(it.box[1], it.box[3]);
  }
  make_edges(it);
  reference(it);
  return true;
}

static Item full_target(int variant) {
  Item it;
  it.kind = KIND_TRI;
  it.seq = seq_next++;
  it.ref = (uint32_t)rng();
  int64_t lo = -256, hi = (1 << 23) - 1;
  int64_t xs[3] = {lo, hi, lo}, ys[3] = {lo, lo, hi};
  if (variant == 2) {  // a guard-band triangle that misses the target
    lo = -(1 << 23);
    xs[0] = xs[2] = ys[0] = ys[1] = lo;
  }
  if (variant == 1) {  // a huge triangle whose edge crosses the target
    xs[1] = hi;
    ys[1] = 1 << 20;
    xs[2] = 1 << 19;
    ys[2] = hi;
  }
  for (int k = 0; k < 3; k++) {
    it.x[k] = xs[k];
    it.y[k] = ys[k];
  }
  it.box[0] = 0;
  it.box[1] = 0;
  it.box[2] = 255;
  it.box[3] = 255;
  make_edges(it);
  reference(it);
  return it;
}

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
struct Harness {
  std::unique_ptr<Vqm_bin_walk_tb_top> top;
  bool via_setup = false;
  std::deque<Item> pending;  // sent, not yet closed by PRIM_END or the token
  std::set<int> got;
  long cycle = 0;
  long tiles_out = 0;
  int ready_pct = 100;

  void tick() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    cycle++;
  }

  void fail(const char *what, const Item *it) {
    errors++;
    if (errors < 20) {
      if (it)
        printf("ERROR %s: seq %u box %d %d %d %d v (%ld,%ld) (%ld,%ld) (%ld,%ld)\n", what, it->seq,
               it->box[0], it->box[1], it->box[2], it->box[3], (long)it->x[0], (long)it->y[0],
               (long)it->x[1], (long)it->y[1], (long)it->x[2], (long)it->y[2]);
      else
        printf("ERROR %s\n", what);
    }
  }

  // One cycle with an optional input record; returns true when it was taken
  bool step(const Item *in, bool abort = false) {
    if (via_setup) {
      Bits data = in ? pack_primitive(*in) : Bits((PR_W + 31) / 32, 0);
      for (size_t i = 0; i < data.size(); i++) top->pw_su_data[i] = data[i];
      top->pw_su_valid = in != nullptr;
      top->su_bw_valid = 0;
    } else {
      Bits data = in ? pack(*in) : Bits((BE_W + 31) / 32, 0);
      for (size_t i = 0; i < data.size(); i++) top->su_bw_data[i] = data[i];
      top->su_bw_valid = in != nullptr;
      top->pw_su_valid = 0;
    }
    top->sel_setup = via_setup;
    top->ax_abort = abort;
    top->bw_lw_ready = rnd(0, 99) < ready_pct;
    top->eval();
    bool taken = in && (via_setup ? top->pw_su_ready : top->su_bw_ready);
    bool out = top->bw_lw_valid && top->bw_lw_ready;
    Bits beat(3);
    for (int i = 0; i < 3; i++) beat[i] = top->bw_lw_data[i];
    tick();
    if (out) consume(beat);
    if (abort) {
      pending.clear();
      got.clear();
      return false;
    }
    if (taken) pending.push_back(*in);
    return taken;
  }

  void consume(const Bits &beat) {
    int kind = (int)get(beat, 0, 3);
    if (getenv("BW_TRACE"))
      printf("beat cycle %ld kind %d g (%d,%d) mask %x seq %u\n", cycle, kind, (int)get(beat, BW_GX, 7),
             (int)get(beat, BW_GY, 7), (int)get(beat, BW_MASK, 4), (unsigned)get(beat, BW_SEQ, 32));
    if (pending.empty()) {
      fail("beat with nothing pending", nullptr);
      return;
    }
    Item &it = pending.front();
    checks++;
    if (get(beat, BW_SEQ, 32) != it.seq || get(beat, BW_REF, 32) != it.ref) fail("seq or ref", &it);
    if (kind == KIND_TRI || kind == KIND_TRI_LAST) {
      if (it.kind != KIND_TRI) fail("group beat for a token", &it);
      int gx = (int)get(beat, BW_GX, 7), gy = (int)get(beat, BW_GY, 7);
      int mask = (int)get(beat, BW_MASK, 4);
      if (mask == 0) fail("empty mask", &it);
      for (int t = 0; t < 4; t++)
        if ((mask >> t) & 1) {
          int tile = (2 * gy + (t >> 1)) * 256 + 2 * gx + (t & 1);
          if (!got.insert(tile).second) fail("tile listed twice", &it);
          tiles_out++;
        }
      if (kind == KIND_TRI) return;
    }
    if (kind == KIND_PRIM_END || kind == KIND_TRI_LAST) {
      checks++;
      if (it.kind != KIND_TRI) fail("primitive end for a token", &it);
      if (got != it.tiles) {
        fail("tile set", &it);
        if (errors < 20)
          printf("  got %zu tiles, want %zu\n", got.size(), it.tiles.size());
      }
      got.clear();
      pending.pop_front();
      return;
    }
    if (kind != it.kind) fail("token kind", &it);
    pending.pop_front();
  }

  void drain(long limit) {
    long start = cycle;
    while ((!pending.empty() || !top->bw_idle || !top->su_idle) && cycle - start < limit)
      step(nullptr);
    if (!pending.empty()) fail("drain timeout", &pending.front());
  }
};

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 10);
  rng.seed(seed);

  Harness h;
  h.top.reset(new Vqm_bin_walk_tb_top);
  h.top->sel_setup = 0;
  h.top->pw_su_valid = 0;
  h.top->rst_n = 0;
  h.top->clk = 0;
  h.top->su_bw_valid = 0;
  h.top->ax_abort = 0;
  h.top->bw_lw_ready = 0;
  h.top->eval();
  for (int i = 0; i < 4; i++) h.tick();
  h.top->rst_n = 1;
  h.tick();

  // Walk rate on full-target triangles, no backpressure
  for (int v = 0; v < 3; v++) {
    Item big = full_target(v);
    long start = h.cycle;
    while (!h.step(&big)) {
    }
    h.drain(200000);
    long cycles = h.cycle - start;
    printf("full-target triangle %d: %zu tiles in %ld cycles, %.2f tiles per clock\n", v,
           big.tiles.size(), cycles, (double)big.tiles.size() / (double)cycles);
  }

  // Small-triangle rate, no backpressure
  {
    std::vector<Item> tiny;
    while (tiny.size() < 400) {
      Item it;
      if (make_tri(it, 1, 256)) tiny.push_back(it);
    }
    long start = h.cycle;
    for (const Item &it : tiny)
      while (!h.step(&it)) {
      }
    h.drain(100000);
    printf("tiny triangles: %.2f clocks per triangle\n", (double)(h.cycle - start) / tiny.size());
  }

  // Single-tile triangles, no backpressure
  {
    std::vector<Item> single;
    while (single.size() < 400) {
      Item it;
      if (!make_tri(it, 1, 256)) continue;
      int64_t tx = rnd(0, 255) * 8192, ty = rnd(0, 255) * 8192;
      for (int k = 0; k < 3; k++) {
        it.x[k] = tx + rnd(40, 8150);
        it.y[k] = ty + rnd(40, 8150);
      }
      if (area_of(it.x, it.y) == 0) continue;
      it.box[0] = it.box[2] = (int)(tx / 8192);
      it.box[1] = it.box[3] = (int)(ty / 8192);
      make_edges(it);
      it.tiles.clear();
      reference(it);
      single.push_back(it);
    }
    long start = h.cycle;
    for (const Item &it : single)
      while (!h.step(&it)) {
      }
    h.drain(100000);
    printf("single-tile triangles: %.2f clocks per triangle\n",
           (double)(h.cycle - start) / single.size());
  }

  // Random traffic with backpressure, tokens and an abort
  int abort_at = (int)rnd(300, 600);
  for (int n = 0; n < 3000; n++) {
    h.ready_pct = (n / 500) % 2 ? 40 : 85;
    Item it;
    if (rnd(0, 40) == 0) {
      it = Item();
      it.kind = rnd(0, 1) ? KIND_FRAME_END : KIND_CUT_END;
      it.seq = seq_next++;
      it.ref = (uint32_t)rng();
    } else {
      int target = rnd(0, 3) ? (int)rnd(1, 40) : 256;
      if (!make_tri(it, (int)rnd(0, 4), target)) continue;
    }
    if (n == abort_at) {
      for (int i = 0; i < 3; i++) h.step(nullptr, true);
      h.drain(1000);
    }
    while (!h.step(&it) && h.cycle < 20000000) {
    }
    if (rnd(0, 3) == 0) h.step(nullptr);
  }
  h.drain(2000000);
  printf("tiles listed %ld, cycles %ld\n", h.tiles_out, h.cycle);

  // The same predicate with the edges formed by qm_setup
  h.via_setup = true;
  long tiles_direct = h.tiles_out;
  for (int n = 0; n < 800; n++) {
    h.ready_pct = (n / 200) % 2 ? 40 : 90;
    Item it;
    int target = rnd(0, 3) ? (int)rnd(1, 24) : 256;
    if (!make_tri(it, (int)rnd(0, 4), target)) continue;
    while (!h.step(&it) && h.cycle < 20000000) {
    }
  }
  h.drain(2000000);
  printf("tiles listed behind qm_setup %ld\n", h.tiles_out - tiles_direct);

  h.top->final();
  if (errors) {
    printf("FAIL qm_bin_walk: %ld errors in %ld checks\n", errors, checks);
    return 1;
  }
  printf("PASS qm_bin_walk: %ld checks\n", checks);
  return 0;
}
