// =============================================================================
// tb_tile_sched.cpp : render fetch, merge and tile order test
// =============================================================================

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vqm_tile_sched.h"

// -----------------------------------------------------------------------------
// Bit access on Verilator wide signals
// -----------------------------------------------------------------------------
static uint64_t get_bits(const uint32_t *w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((w[b / 32] >> (b % 32)) & 1u) v |= (1ull << i);
  }
  return v;
}

static void set_bits(uint32_t *w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((v >> i) & 1ull) w[b / 32] |= (1u << (b % 32));
    else w[b / 32] &= ~(1u << (b % 32));
  }
}

// Field positions from the shared definitions
enum {
  KIND_TRI = 0, KIND_TILE_START = 1, KIND_TILE_END = 2,
  PR_KIND = 0, PR_V0 = 3, PR_V1 = 75, PR_V2 = 147, PR_SEQ = 219, PR_STATE = 251,
  PR_FRONT = 259, PR_REF = 260, PR_CTX = 324, PR_TX = 326, PR_TY = 334, PR_FLAGS = 342,
  TC_CTX = 0, TC_TX = 2, TC_TY = 10, TC_FLAGS = 18,
  TF_LAST = 1, TF_PARTIAL = 2, TF_NO_RASTER = 4, TF_ZS_LOAD = 8, TF_COLOR_LOAD = 16,
  TF_STORE_SAMP = 32,
  SB_W = 79
};

static std::mt19937_64 rng;
static size_t max_blocks = 0;  // longest list chain written
static size_t max_reads = 0;   // most reads outstanding on the fetch port
static bool g_trace = false;  // read and output trace of the full-target case, TS_TRACE set
static uint64_t urand(uint64_t lo, uint64_t hi) {
  return lo + rng() % (hi - lo + 1);
}

// -----------------------------------------------------------------------------
// DRAM model: 32-byte beats, zero where never written
// -----------------------------------------------------------------------------
struct Memory {
  std::unordered_map<uint64_t, std::array<uint8_t, 32>> beats;
  void write(uint64_t addr, const uint8_t *p, size_t n) {
    for (size_t i = 0; i < n; i++) {
      uint64_t a = addr + i;
      auto &b = beats[a >> 5];
      b[a & 31] = p[i];
    }
  }
  std::array<uint8_t, 32> read(uint64_t addr) {
    auto it = beats.find(addr >> 5);
    if (it == beats.end()) {
      std::array<uint8_t, 32> z{};
      return z;
    }
    return it->second;
  }
};

// -----------------------------------------------------------------------------
// Scene: triangles of every binner in one epoch, memory formats written
// from the Interface Specification, section 5
// -----------------------------------------------------------------------------
struct Vertex {
  uint32_t x, y, z;
  bool operator==(const Vertex &o) const { return x == o.x && y == o.y && z == o.z; }
};

struct Tri {
  uint32_t seq;
  int binner;
  uint32_t state;
  bool front;
  Vertex v[3];
  std::vector<int> tiles;  // tile index 256 ty + tx
  uint32_t ref;
};

struct Config {
  int insts;
  int inst;
  int width, height;
  int flags;
  uint64_t prim_base[4], rec_base[4], bmp_base[4];
  uint64_t list_area;
};

static int tiles_w(const Config &c) { return (c.width + 31) / 32; }
static int tiles_h(const Config &c) { return (c.height + 31) / 32; }

static int owner_of(const Config &c, int tx, int ty) {
  if (c.insts == 4) return (tx & 1) + 2 * (ty & 1);
  if (c.insts == 2) return (tx + ty) & 1;
  return 0;
}

static int order_of(const Config &c, int tx, int ty) {
  if (c.insts == 4) return 128 * (ty >> 1) + (tx >> 1);
  if (c.insts == 2) return 128 * ty + tx / 2;
  return 256 * ty + tx;
}

// Tiles of owner k in its order, inside the target
static std::vector<int> owned_tiles(const Config &c, int k) {
  std::vector<std::pair<int, int>> v;
  for (int ty = 0; ty < tiles_h(c); ty++)
    for (int tx = 0; tx < tiles_w(c); tx++)
      if (owner_of(c, tx, ty) == k) v.push_back({order_of(c, tx, ty), 256 * ty + tx});
  std::sort(v.begin(), v.end());
  std::vector<int> r;
  for (auto &p : v) r.push_back(p.second);
  return r;
}

static void put_varint(std::vector<uint8_t> &o, uint32_t v) {
  do {
    uint8_t b = v & 0x7f;
    v >>= 7;
    if (v) b |= 0x80;
    o.push_back(b);
  } while (v);
}

static void put_le(uint8_t *p, uint64_t v, int n) {
  for (int i = 0; i < n; i++) p[i] = (v >> (8 * i)) & 0xff;
}

struct Epoch {
  std::vector<Tri> tris;
  std::set<int> touched[4];  // per binner
};

// Writes primitive blocks, lists, records and bitmaps of one epoch.
static void encode_epoch(const Config &c, Epoch &ep, Memory &mem, uint64_t &list_next) {
  for (int b = 0; b < c.insts; b++) {
    // Primitive blocks
    std::vector<Tri *> mine;
    for (auto &t : ep.tris)
      if (t.binner == b) mine.push_back(&t);
    uint32_t block = 0;
    std::vector<Vertex> verts;
    std::vector<uint32_t> words;
    auto flush = [&]() {
      if (words.empty()) return;
      uint8_t blk[128] = {0};
      blk[0] = words.size();
      blk[1] = verts.size();
      for (size_t i = 0; i < words.size(); i++) put_le(blk + 4 + 4 * i, words[i], 4);
      for (size_t i = 0; i < verts.size(); i++) {
        put_le(blk + 36 + 9 * i, verts[i].x, 3);
        put_le(blk + 39 + 9 * i, verts[i].y, 3);
        put_le(blk + 42 + 9 * i, verts[i].z, 3);
      }
      mem.write(c.prim_base[b] + 128ull * block, blk, 128);
      block++;
      verts.clear();
      words.clear();
    };
    for (Tri *t : mine) {
      int need = 0;
      std::vector<Vertex> extra;
      for (int k = 0; k < 3; k++) {
        bool have = std::find(verts.begin(), verts.end(), t->v[k]) != verts.end() ||
                    std::find(extra.begin(), extra.end(), t->v[k]) != extra.end();
        if (!have) {
          extra.push_back(t->v[k]);
          need++;
        }
      }
      if (words.size() == 8 || verts.size() + need > 10) flush();
      for (int k = 0; k < 3; k++)
        if (std::find(verts.begin(), verts.end(), t->v[k]) == verts.end())
          verts.push_back(t->v[k]);
      uint32_t idx[3];
      for (int k = 0; k < 3; k++)
        idx[k] = std::find(verts.begin(), verts.end(), t->v[k]) - verts.begin();
      uint32_t w = (t->state & 0xff) | (t->front ? 1u << 8 : 0) | (idx[0] << 9) |
                   (idx[1] << 13) | (idx[2] << 17);
      t->ref = (block << 3) | words.size();
      words.push_back(w);
    }
    flush();

    // Lists and records
    std::map<int, std::vector<Tri *>> lists;
    for (Tri *t : mine)
      for (int tile : t->tiles) lists[tile].push_back(t);
    for (auto &kv : lists) {
      int tile = kv.first;
      ep.touched[b].insert(tile);
      std::vector<uint32_t> blocks;
      std::vector<std::vector<uint8_t>> data;
      blocks.push_back((list_next += 128 * urand(1, 3)) >> 7);
      data.push_back({});
      uint32_t prev_seq = 0xffffffffu, prev_ref = 0;
      for (Tri *t : kv.second) {
        std::vector<uint8_t> e;
        put_varint(e, t->seq - prev_seq);
        put_varint(e, t->ref - prev_ref);
        prev_seq = t->seq;
        prev_ref = t->ref;
        if (data.back().size() + e.size() > 124) {
          blocks.push_back((list_next += 128 * urand(1, 3)) >> 7);
          data.push_back({});
        }
        data.back().insert(data.back().end(), e.begin(), e.end());
      }
      max_blocks = std::max(max_blocks, blocks.size());
      if (g_trace) {
        printf("T lst %d %lx %zu", tile, (unsigned long)(uint64_t(blocks[0]) << 7), blocks.size());
        for (Tri *t : kv.second)
          printf(" %lx", (unsigned long)(c.prim_base[b] + 128ull * (t->ref >> 3)));
        printf("\n");
      }
      for (size_t i = 0; i < blocks.size(); i++) {
        uint8_t blk[128];
        // Stale bytes past the end of the last block must never be read.
        for (int j = 0; j < 128; j++) blk[j] = (i + 1 == blocks.size()) ? 0xA5 : 0;
        std::copy(data[i].begin(), data[i].end(), blk);
        if (i + 1 < blocks.size()) put_le(blk + 124, blocks[i + 1], 4);
        mem.write(uint64_t(blocks[i]) << 7, blk, 128);
      }
      uint8_t rec[32] = {0};
      put_le(rec + 0, blocks.front(), 4);
      put_le(rec + 4, blocks.back(), 4);
      put_le(rec + 8, data.back().size(), 2);
      put_le(rec + 12, prev_seq, 4);
      put_le(rec + 16, prev_ref, 4);
      put_le(rec + 20, kv.second.size(), 4);
      mem.write(c.rec_base[b] + 32ull * tile, rec, 32);
    }

    // Touched bitmap arranged by owner
    std::vector<uint8_t> bmp(8192, 0);
    for (int tile : ep.touched[b]) {
      int tx = tile & 255, ty = tile >> 8;
      int k = owner_of(c, tx, ty);
      int o = order_of(c, tx, ty);
      bmp[k * (8192 / c.insts) + o / 8] |= 1 << (o % 8);
    }
    mem.write(c.bmp_base[b], bmp.data(), bmp.size());
  }
}

static Vertex rand_vertex() {
  return Vertex{uint32_t(rng() & 0xffffff), uint32_t(rng() & 0xffffff), uint32_t(rng() & 0xffffff)};
}

static Epoch make_epoch(const Config &c, uint32_t &seq, int ntri, int hot_tile, bool mesh) {
  Epoch ep;
  int walk = 0;  // mesh order: runs of triangles per tile, tiles in row order
  Vertex last[2] = {rand_vertex(), rand_vertex()};
  for (int i = 0; i < ntri; i++) {
    Tri t;
    seq += (urand(0, 9) == 0) ? urand(100, 300000) : urand(1, 4);
    t.seq = seq;
    t.binner = urand(0, c.insts - 1);
    t.state = urand(0, 255);
    t.front = urand(0, 1);
    // Strip-like reuse so vertices are shared inside blocks
    t.v[0] = last[0];
    t.v[1] = last[1];
    t.v[2] = rand_vertex();
    if (urand(0, 3) == 0) t.v[0] = rand_vertex();
    last[0] = t.v[1];
    last[1] = t.v[2];
    int tw = tiles_w(c), th = tiles_h(c);
    int x0 = urand(0, tw - 1), y0 = urand(0, th - 1);
    if (mesh) {
      x0 = (walk / 12) % tw;
      y0 = (walk / 12 / tw) % th;
      walk++;
      if (urand(0, 1)) t.binner = (walk / 40) % c.insts;
    }
    int x1 = std::min(tw - 1, int(x0 + urand(0, 2))), y1 = std::min(th - 1, int(y0 + urand(0, 2)));
    for (int y = y0; y <= y1; y++)
      for (int x = x0; x <= x1; x++) t.tiles.push_back(256 * y + x);
    if (hot_tile >= 0 && urand(0, 2) == 0 &&
        std::find(t.tiles.begin(), t.tiles.end(), hot_tile) == t.tiles.end())
      t.tiles.push_back(hot_tile);
    ep.tris.push_back(t);
  }
  return ep;
}

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
struct Read {
  uint64_t addr;
  int beats;
  uint64_t due;
};

struct Expect {
  int tile;
  int flags;
  std::vector<const Tri *> tris;
};

static Vqm_tile_sched *dut;
static uint64_t cycle_no = 0;
static long checks = 0;
static int errors = 0;

#define CHECK(cond, ...)                                          \
  do {                                                            \
    checks++;                                                     \
    if (!(cond)) {                                                \
      errors++;                                                   \
      if (errors < 20) {                                          \
        printf("ERROR cycle %lu: ", (unsigned long)cycle_no);     \
        printf(__VA_ARGS__);                                      \
        printf("\n");                                             \
      }                                                           \
    }                                                             \
  } while (0)

static void set_cfg(const Config &c) {
  dut->ax_cfg_width = c.width;
  dut->ax_cfg_height = c.height;
  dut->ax_cfg_flags = c.flags;
  dut->ax_cfg_insts = c.insts;
  dut->ax_cfg_inst = c.inst;
  dut->ax_cfg_window = 1000;
  for (int b = 0; b < 4; b++) {
    set_bits(dut->ax_cfg_prim_base.data(), 40 * b, 40, c.prim_base[b]);
    set_bits(dut->ax_cfg_rec_base.data(), 40 * b, 40, c.rec_base[b]);
    set_bits(dut->ax_cfg_bmp_base.data(), 40 * b, 40, c.bmp_base[b]);
  }
}

// One job of several epochs, all but the last a partial render
struct GapStats {
  std::vector<uint64_t> gaps;
  uint64_t worst_in_phase = 0;  // boundaries inside one render phase
};

static void run_job(const Config &c, int epochs, int ntri, Memory &mem, int speed,
                    GapStats &gs, int abort_after, int abort_bitmaps) {
  int commands = 0;
  int bitmap_reads = 0;
  bool aborting = false;
  int abort_held = 0;
  bool slow_su = (speed == 1);
  bool fast = (speed == 2);
  bool prev_had_tris = false;
  bool first_tri_of_tile = false;
  uint64_t starve = 0;       // cycles the raster model waited since the last triangle
  bool left_render = false;  // a binning phase came after the last triangle
  uint64_t raster_busy = 0;  // raster model: busy until this cycle
  uint32_t seq = urand(0, 1000);
  uint64_t list_next = c.list_area;
  std::set<int> stored;
  std::vector<int> mine = owned_tiles(c, c.inst);
  bool trace = getenv("TS_TRACE") && c.width == 8192;
  g_trace = trace;

  set_cfg(c);
  std::deque<Read> reads;
  int beat_in_burst = 0;
  std::deque<std::pair<uint64_t, int>> ready_pulses;  // due, ctx
  std::deque<std::pair<uint64_t, int>> free_pulses;
  std::vector<uint64_t> store_due;
  std::map<int, int> cmd_ctx;  // ctx by tile for open commands
  std::deque<Expect> exp_cmds, exp_su;
  Expect cur_su;
  bool in_tile = false;
  size_t tri_pos = 0;
  int ctx_of_tile = -1;

  int epoch = 0;
  int bin_step = 0;
  uint64_t bin_wait = 0;
  bool done = false;
  bool release_seen = false;
  Epoch ep;
  uint64_t timeout = cycle_no + 3000000;

  dut->ax_job_start = 1;
  auto tick = [&]() {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    cycle_no++;
  };

  while (!done) {
    if (cycle_no > timeout) {
      CHECK(false, "timeout in epoch %d step %d phase %d cmds left %zu su left %zu reads %zu", epoch,
            bin_step, (int)dut->ts_ax_phase, exp_cmds.size(), exp_su.size(), reads.size());
      return;
    }

    // ---------------- binning stub: stop, freeze, cut and flush -------------
    bool last_epoch = (epoch == epochs - 1);
    dut->lw_ts_flushed = 0;
    int ph = dut->ts_ax_phase;
    if (ph == 1 && bin_step == 0) {
      bin_step = 1;
      bin_wait = cycle_no + urand(5, 60);
    }
    if (bin_step == 1 && cycle_no >= bin_wait) {
      if (last_epoch) {
        dut->pi_ts_ended = 1;
        bin_step = 3;
        bin_wait = cycle_no + urand(1, 30);
      } else {
        dut->lw_ts_stop_req = 1;
        bin_step = 2;
      }
    }
    if (bin_step == 2 && dut->ts_pi_cut_valid) {
      bin_step = 3;
      bin_wait = cycle_no + urand(1, 30);
    }
    if (bin_step == 3 && cycle_no >= bin_wait) {
      bool mesh = fast && ntri > 1000;
      ep = make_epoch(c, seq, ntri, (mine.empty() || mesh) ? -1 : mine[urand(0, mine.size() - 1)],
                      mesh);
      encode_epoch(c, ep, mem, list_next);
      // expected tiles of this render phase
      bool partial = !last_epoch;
      std::vector<Expect> untouched, touched;
      for (int tile : mine) {
        bool t = false;
        for (int b = 0; b < c.insts; b++) t |= ep.touched[b].count(tile) > 0;
        bool st = stored.count(tile) > 0;
        Expect e;
        e.tile = tile;
        e.flags = (partial ? TF_PARTIAL | TF_STORE_SAMP : 0) | (t ? 0 : TF_NO_RASTER) |
                  ((st || (c.flags & 2)) ? TF_ZS_LOAD : 0) |
                  ((st || (c.flags & 1)) ? TF_COLOR_LOAD : 0);
        if (t) {
          for (auto &tr : ep.tris)
            if (std::find(tr.tiles.begin(), tr.tiles.end(), tile) != tr.tiles.end())
              e.tris.push_back(&tr);
          std::sort(e.tris.begin(), e.tris.end(),
                    [](const Tri *a, const Tri *b) { return a->seq < b->seq; });
          touched.push_back(e);
          if (partial) stored.insert(tile);
        } else if (!partial) {
          untouched.push_back(e);
        }
      }
      std::vector<Expect> all = untouched;
      all.insert(all.end(), touched.begin(), touched.end());
      if (!all.empty()) all.back().flags |= TF_LAST;
      for (auto &e : all) {
        exp_cmds.push_back(e);
        exp_su.push_back(e);
      }
      dut->lw_ts_flushed = 1;
      bin_step = 4;
    }
    dut->pi_ts_frozen = dut->ts_pi_freeze;
    if (dut->ts_bin_release) {
      dut->lw_ts_stop_req = 0;
      release_seen = true;
    }
    if (dut->ts_pi_resume) {
      CHECK(release_seen, "resume without release");
      release_seen = false;
      epoch++;
      bin_step = 0;
    }
    dut->pi_ts_cutp = seq + 1;
    dut->pi_ts_winp = seq + 1;

    // ---------------- sideband: every active instance mirrors this one -----
    for (int i = 0; i < 4; i++) {
      uint32_t tmp[3] = {dut->sb_out[0], dut->sb_out[1], dut->sb_out[2]};
      for (int k = 0; k < SB_W; k++) {
        int bit = (i < c.insts) ? ((tmp[k / 32] >> (k % 32)) & 1) : 0;
        set_bits(dut->sb_in.data(), i * SB_W + k, 1, bit);
      }
    }

    // ---------------- drive inputs for the next edge -----------------------
    dut->ts_mf_ar_ready = urand(0, 3) != 0;
    bool give = !reads.empty() && cycle_no >= reads.front().due && urand(0, 4) != 0;
    dut->ts_mf_r_valid = give;
    if (give) {
      auto d = mem.read(reads.front().addr + 32 * beat_in_burst);
      for (int i = 0; i < 8; i++)
        dut->ts_mf_r_data[i] = d[4 * i] | (d[4 * i + 1] << 8) | (d[4 * i + 2] << 16) |
                               (uint32_t(d[4 * i + 3]) << 24);
      dut->ts_mf_r_last = (beat_in_burst + 1 == reads.front().beats);
      dut->ts_mf_r_resp = 0;
    }
    dut->ts_rs_ready = fast || urand(0, 2) != 0;
    dut->ts_su_ready = fast ? (cycle_no >= raster_busy)
                            : (slow_su ? (urand(0, 3) == 0) : (urand(0, 5) != 0));
    if (fast && dut->ts_su_ready && !dut->ts_su_valid) starve++;
    if (dut->ts_ax_phase != 3) left_render = true;
    dut->rs_ts_ctx_ready = 0;
    if (!ready_pulses.empty() && cycle_no >= ready_pulses.front().first) {
      dut->rs_ts_ctx_ready = 1;
      dut->rs_ts_ctx_ready_ctx = ready_pulses.front().second;
      ready_pulses.pop_front();
    }
    dut->rs_ts_ctx_free = 0;
    if (!free_pulses.empty() && cycle_no >= free_pulses.front().first) {
      dut->rs_ts_ctx_free = 1;
      dut->rs_ts_ctx_free_ctx = free_pulses.front().second;
      store_due.push_back(cycle_no + (fast ? urand(0, 3) : urand(0, 80)));
      free_pulses.pop_front();
    }
    store_due.erase(std::remove_if(store_due.begin(), store_due.end(),
                                   [](uint64_t d) { return d <= cycle_no; }),
                    store_due.end());
    dut->rs_ts_stores_idle = store_due.empty() && free_pulses.empty();

    dut->eval();

    // ---------------- fetch port -------------------------------------------
    bool ar_fire = dut->ts_mf_ar_valid && dut->ts_mf_ar_ready;
    if (ar_fire) {
      uint64_t a = dut->ts_mf_ar_addr;
      int len = dut->ts_mf_ar_len;
      if (trace) printf("T ar %lu %lx\n", (unsigned long)cycle_no, (unsigned long)a);
      CHECK((a & 31) == 0 && ((a & 127) + 32 * (len + 1)) <= 128, "bad burst %lx len %d",
            (unsigned long)a, len);
      // a record is read only for an owned tile that the binner touched
      for (int b = 0; b < 4; b++) {
        if (a >= c.rec_base[b] && a < c.rec_base[b] + 32ull * 65536) {
          int tile = (a - c.rec_base[b]) / 32;
          CHECK(b < c.insts && ep.touched[b].count(tile) &&
                    owner_of(c, tile & 255, tile >> 8) == c.inst,
                "record read of binner %d tile %d,%d", b, tile & 255, tile >> 8);
          CHECK(len == 0, "record read of %d beats", len + 1);
        }
      }
      for (int b = 0; b < 4; b++)
        if (a >= c.bmp_base[b] && a < c.bmp_base[b] + 0x10000ull) bitmap_reads++;
      uint64_t due = cycle_no + urand(20, 250);
      if (!reads.empty()) due = std::max(due, reads.back().due);
      reads.push_back({a, len + 1, due});
    }
    bool r_fire = dut->ts_mf_r_valid && dut->ts_mf_r_ready;
    if (r_fire) {
      if (++beat_in_burst == reads.front().beats) {
        if (trace)
          printf("T r %lu %lx\n", (unsigned long)cycle_no, (unsigned long)reads.front().addr);
        reads.pop_front();
        beat_in_burst = 0;
      }
    }

    // Reads from the AR handshake to the beat with last, interface section 4.1
    CHECK(reads.size() <= 64, "%zu reads outstanding", reads.size());
    max_reads = std::max(max_reads, reads.size());

    // ---------------- resolve stub -----------------------------------------
    bool rs_fire = dut->ts_rs_valid && dut->ts_rs_ready;
    if (rs_fire && !aborting) {
      uint32_t d = dut->ts_rs_data;
      int ctx = d & 3, tx = (d >> TC_TX) & 255, ty = (d >> TC_TY) & 255, fl = (d >> TC_FLAGS) & 255;
      CHECK(!exp_cmds.empty(), "unexpected tile command %d,%d", tx, ty);
      if (!exp_cmds.empty()) {
        Expect &e = exp_cmds.front();
        CHECK(e.tile == 256 * ty + tx, "command tile %d,%d expected %d,%d", tx, ty, e.tile & 255,
              e.tile >> 8);
        CHECK(e.flags == fl, "command flags %02x expected %02x tile %d,%d", fl, e.flags, tx, ty);
        exp_cmds.pop_front();
      }
      cmd_ctx[256 * ty + tx] = ctx;
      commands++;
      ready_pulses.push_back({cycle_no + (fast ? urand(1, 3) : urand(1, 40)), ctx});
    }
    bool su_fire = dut->ts_su_valid && dut->ts_su_ready;
    if (su_fire && !aborting) {
      const uint32_t *w = dut->ts_su_data.data();
      int kind = get_bits(w, PR_KIND, 3);
      int ctx = get_bits(w, PR_CTX, 2);
      int tx = get_bits(w, PR_TX, 8), ty = get_bits(w, PR_TY, 8);
      if (trace) printf("T su %lu %d %d %d\n", (unsigned long)cycle_no, kind, tx, ty);
      CHECK(dut->ts_su_render, "ts_su data outside render");
      if (kind == KIND_TILE_START) {
        CHECK(!in_tile, "tile start inside tile");
        CHECK(!exp_su.empty(), "unexpected tile start %d,%d", tx, ty);
        if (!exp_su.empty()) {
          cur_su = exp_su.front();
          exp_su.pop_front();
        }
        CHECK(cur_su.tile == 256 * ty + tx, "tile start %d,%d expected %d,%d", tx, ty,
              cur_su.tile & 255, cur_su.tile >> 8);
        CHECK((int)get_bits(w, PR_FLAGS, 8) == cur_su.flags, "tile start flags");
        CHECK(cmd_ctx.count(256 * ty + tx) && cmd_ctx[256 * ty + tx] == ctx, "tile start ctx");
        in_tile = true;
        tri_pos = 0;
        first_tri_of_tile = true;
        ctx_of_tile = ctx;
      } else if (kind == KIND_TRI) {
        CHECK(in_tile, "triangle outside tile");
        CHECK(ctx == ctx_of_tile, "triangle ctx");
        CHECK(tri_pos < cur_su.tris.size(), "extra triangle in tile %d,%d", tx, ty);
        if (tri_pos < cur_su.tris.size()) {
          const Tri *t = cur_su.tris[tri_pos];
          CHECK(get_bits(w, PR_SEQ, 32) == t->seq, "seq %lu expected %u tile %d,%d pos %zu",
                (unsigned long)get_bits(w, PR_SEQ, 32), t->seq, tx, ty, tri_pos);
          CHECK(get_bits(w, PR_STATE, 8) == t->state, "state");
          CHECK(get_bits(w, PR_FRONT, 1) == (uint64_t)t->front, "front");
          CHECK(get_bits(w, PR_REF, 32) == t->ref, "ref");
          for (int k = 0; k < 3; k++) {
            int l = PR_V0 + 72 * k;
            CHECK(get_bits(w, l, 24) == t->v[k].x && get_bits(w, l + 24, 24) == t->v[k].y &&
                      get_bits(w, l + 48, 24) == t->v[k].z,
                  "vertex %d of seq %u", k, t->seq);
          }
          CHECK(tx == (cur_su.tile & 255) && ty == (cur_su.tile >> 8), "triangle tile");
        }
        if (first_tri_of_tile && prev_had_tris) {
          gs.gaps.push_back(starve);
          if (!left_render) gs.worst_in_phase = std::max(gs.worst_in_phase, starve);
          if (getenv("TS_GAPS") && starve > 16)
            printf("gap %lu before tile %d,%d%s\n", (unsigned long)starve, tx, ty,
                   left_render ? " after a binning phase" : "");
        }
        first_tri_of_tile = false;
        starve = 0;
        left_render = false;
        if (fast) raster_busy = cycle_no + urand(2, 8);
        tri_pos++;
      } else if (kind == KIND_TILE_END) {
        CHECK(in_tile, "tile end outside tile");
        CHECK(tri_pos == cur_su.tris.size(), "tile %d,%d had %zu triangles, expected %zu", tx,
              ty, tri_pos, cur_su.tris.size());
        in_tile = false;
        free_pulses.push_back({cycle_no + (fast ? urand(1, 4) : urand(5, 120)), ctx});
        prev_had_tris = tri_pos > 0;
        cmd_ctx.erase(256 * ty + tx);
      } else {
        CHECK(false, "bad kind %d", kind);
      }
    }

    if (abort_after < 0 && commands >= -abort_after) {
      // Reset in mid-render: the interconnect is reset with the instance, so
      // outstanding reads are dropped.
      dut->rst_n = 0;
      dut->ts_mf_r_valid = 0;
      for (int i = 0; i < 3; i++) tick();
      dut->rst_n = 1;
      dut->ax_job_start = 0;
      dut->lw_ts_stop_req = 0;
      dut->lw_ts_flushed = 0;
      dut->rs_ts_ctx_ready = 0;
      dut->rs_ts_ctx_free = 0;
      dut->eval();
      CHECK(dut->ts_idle && !dut->ts_su_valid && !dut->ts_rs_valid && !dut->ts_mf_ar_valid,
            "outputs after reset");
      return;
    }
    bool abort_now = (abort_after > 0 && commands >= abort_after) ||
                     (abort_bitmaps > 0 && bitmap_reads >= abort_bitmaps);
    if (abort_now && !aborting) {
      // Abort in mid-render: the stubs drop their work, reads drain.
      aborting = true;
      dut->ax_abort = 1;
      ready_pulses.clear();
      free_pulses.clear();
      store_due.clear();
    }
    if (aborting) {
      dut->ts_su_ready = 1;
      dut->ts_rs_ready = 1;
      dut->rs_ts_ctx_ready = 0;
      dut->rs_ts_ctx_free = 0;
      dut->rs_ts_stores_idle = 1;
      dut->lw_ts_flushed = 0;
      dut->eval();
      // ax_abort is held for at least two cycles, even when nothing is left to drain
      abort_held++;
      if (abort_held > 2 && dut->ts_idle && reads.empty()) {
        dut->ax_abort = 0;
        done = true;
      }
    }
    if (dut->ts_ax_done) {
      CHECK(epoch == epochs - 1, "job done in epoch %d of %d", epoch, epochs);
      CHECK(exp_cmds.empty() && exp_su.empty(), "tiles left at job end");
      done = true;
    }
    tick();
    dut->ax_job_start = 0;
  }
  dut->pi_ts_ended = 0;

  // Nothing is requested after the job ends, done or aborted
  bool late_read = false;
  for (int i = 0; i < 20; i++) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    cycle_no++;
    late_read |= dut->ts_mf_ar_valid;
  }
  CHECK(!late_read, "read requested after the job %s", aborting ? "aborted" : "ended");
  CHECK(dut->ts_idle, "not idle after job");
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  int seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = atoi(a.c_str() + 6);
  }
  rng.seed(seed * 7919 + 13);
  dut = new Vqm_tile_sched;
  dut->clk = 0;
  dut->rst_n = 0;
  dut->ax_job_start = 0;
  dut->ax_abort = 0;
  dut->ax_abort_shown = 0;
  dut->ax_owe = 0;
  dut->ax_tag = 0;
  dut->pi_ts_cutp = 0;
  dut->pi_ts_winp = 0;
  dut->pi_ts_frozen = 0;
  dut->pi_ts_ended = 0;
  dut->lw_ts_stop_req = 0;
  dut->pw_ts_stop_req = 0;
  dut->lw_ts_oom = 0;
  dut->pw_ts_oom = 0;
  dut->lw_ts_flushed = 0;
  dut->ts_su_ready = 0;
  dut->ts_rs_ready = 0;
  dut->rs_ts_ctx_ready = 0;
  dut->rs_ts_ctx_ready_ctx = 0;
  dut->rs_ts_ctx_free = 0;
  dut->rs_ts_ctx_free_ctx = 0;
  dut->rs_ts_stores_idle = 1;
  dut->ts_mf_ar_ready = 0;
  dut->ts_mf_r_valid = 0;
  dut->ts_mf_r_last = 0;
  dut->ts_mf_r_resp = 0;
  for (int i = 0; i < 10; i++) dut->sb_in[i] = 0;
  dut->eval();
  for (int i = 0; i < 5; i++) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();
  CHECK(!dut->ts_ax_abort && !dut->ts_ax_oom && !dut->ts_ax_done && !dut->ts_bin_release &&
            dut->ts_ax_phase == 0,
        "outputs after reset");

  Memory mem;
  struct Case {
    int insts, inst, w, h, flags, epochs, ntri;
    int speed;
    int abort_after;
    int abort_bitmaps;
  };
  std::vector<Case> cases = {
      {1, 0, 200, 150, 0, 1, 120, 0, 0},      // one instance, final render only
      {1, 0, 160, 96, 0, 3, 90, 0, 0},        // two partial renders, stored bits
      {2, 1, 230, 170, 0x3, 2, 150, 1, 0},    // two instances, descriptor loads
      {4, 2, 300, 200, 0, 2, 200, 0, 9},      // abort in mid-render
      {4, 1, 300, 200, 0, 2, 200, 0, 0, 3},   // abort in the bitmap load
      {2, 1, 300, 200, 0, 2, 200, 0, -7},     // reset in mid-render
      {4, 2, 300, 200, 0, 3, 200, 0, 0},      // four instances, odd-row owner
      {4, 1, 33, 65, 0x1, 2, 40, 0, 0},       // four instances, tiny target
      {2, 0, 500, 40, 0x2, 2, 160, 0, 0},     // two instances, wide and flat
      {4, 0, 512, 512, 0, 1, 2500, 2, 0},     // dense lists, tile gap
      {1, 0, 8192, 8192, 0, 3, 60, 2, 0},     // full target, stored bits at every word
      {1, 0, 64, 64, 0, 2, 700, 0, 0},        // long chains of list blocks
      {4, 1, 64, 64, 0, 2, 900, 1, 0},        // long chains from four binners
      {2, 0, 160, 96, 0, 5, 60, 0, 0},        // four partial renders
      {4, 3, 128, 128, 0x3, 6, 80, 1, 0},     // five partial renders, descriptor loads
  };
  GapStats gs;
  for (auto &cs : cases) {
    Config c;
    c.insts = cs.insts;
    c.inst = cs.inst;
    c.width = cs.w;
    c.height = cs.h;
    c.flags = cs.flags;
    for (int b = 0; b < 4; b++) {
      c.prim_base[b] = 0x1000000000ull + 0x1000000ull * b;
      c.rec_base[b] = 0x2000000000ull + 0x400000ull * b;
      c.bmp_base[b] = 0x3000000000ull + 0x10000ull * b;
    }
    c.list_area = 0x4000000000ull;
    // stale records everywhere, so a read of an untouched tile shows up
    for (int b = 0; b < 4; b++)
      for (int t = 0; t < 65536; t += 97) {
        uint8_t junk[32];
        for (auto &j : junk) j = rng();
        mem.write(c.rec_base[b] + 32ull * t, junk, 32);
      }
    uint64_t c0 = cycle_no;
    run_job(c, cs.epochs, cs.ntri, mem, cs.speed, gs, cs.abort_after, cs.abort_bitmaps);
    printf("case insts %d inst %d %dx%d epochs %d: %lu cycles, %s\n", cs.insts, cs.inst, cs.w,
           cs.h, cs.epochs, (unsigned long)(cycle_no - c0), errors ? "errors" : "ok");
    if (cs.speed == 2 && !gs.gaps.empty()) {
      std::vector<uint64_t> g = gs.gaps;
      std::sort(g.begin(), g.end());
      size_t within = std::count_if(g.begin(), g.end(), [](uint64_t v) { return v <= 16; });
      size_t p99 = std::min(g.size() - 1, (g.size() * 99 + 99) / 100 - 1);
      printf("  starved cycles between tiles: median %lu, p99 %lu, max %lu, %zu of %zu within 16\n",
             (unsigned long)g[g.size() / 2], (unsigned long)g[p99], (unsigned long)g.back(), within,
             g.size());
      printf("  worst inside one render phase: %lu\n", (unsigned long)gs.worst_in_phase);
    }
    gs.gaps.clear();
    gs.worst_in_phase = 0;
    if (errors) break;
  }
  if (!errors) CHECK(max_reads == 64, "at most %zu reads outstanding, the fetch may hold 64", max_reads);
  dut->final();
  delete dut;
  if (errors) {
    printf("FAIL qm_tile_sched: %d errors in %ld checks\n", errors, checks);
    return 1;
  }
  printf("longest list: %zu blocks\n", max_blocks);
  printf("most reads outstanding: %zu of 64\n", max_reads);
  printf("PASS qm_tile_sched: %ld checks\n", checks);
  return 0;
}
