// =============================================================================
// tb_resolve.cpp : qm_resolve with blend slots against memory and zs models
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <unordered_map>
#include <vector>

#include "../blend/blend_model.h"
#include "Vqm_resolve_tb.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Field positions (qm_defs.vh)
// -----------------------------------------------------------------------------
static const int RT_KIND = 0, RT_CTX = 11, RT_CSLOT = 13, RT_QPOS = 14, RT_STATE = 22;
static const int RT_MASK = 32, RT_COLOR = 52;
static const int KIND_TRI = 0, KIND_TILE_END = 2;
static const int STE_DISCARD = 138, STE_WMASK = 163;
static const int TC_CTX = 0, TC_TX = 2, TC_TY = 10, TC_FLAGS = 18;
static const int TF_PARTIAL = 1, TF_ZS_LOAD = 3, TF_COLOR_LOAD = 4, TF_STORE_SAMP = 5;
static const int CF_COLOR_LOAD = 1, CF_ZS_LOAD = 2, CF_STORE_COLOR = 4, CF_STORE_SAMP = 8,
                 CF_STORE_ZS = 16;
static const int ZSOP_CLEAR = 0, ZSOP_WRITE = 1, ZSOP_READ = 2;
static const int LATE_LAT = 3;

template <typename W>
static void put(W& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t bit = (v >> i) & 1;
    w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (bit << (b % 32));
  }
}

template <typename W>
static uint64_t get(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

static Vqm_resolve_tb* dut;
static std::mt19937_64 rng;
static uint64_t now = 0;
static long checks = 0, errors = 0;
static uint64_t rnd(uint64_t n) { return rng() % n; }

static void error(const char* fmt, long a, long b, uint64_t got, uint64_t exp) {
  errors++;
  if (errors < 25)
    printf("ERROR %s (%ld, %ld): got %llx expected %llx at cycle %llu\n", fmt, a, b,
           (unsigned long long)got, (unsigned long long)exp, (unsigned long long)now);
}

static void check(bool ok, const char* what, long a = 0, long b = 0, uint64_t got = 0,
                  uint64_t exp = 0) {
  checks++;
  if (!ok) error(what, a, b, got, exp);
}

// -----------------------------------------------------------------------------
// Memory model
// -----------------------------------------------------------------------------
static std::unordered_map<uint64_t, uint8_t> mem;

static uint8_t background(uint64_t a) {
  uint64_t h = a * 0x9e3779b97f4a7c15ull;
  return (uint8_t)(h >> 56);
}
static uint8_t mem_rd(uint64_t a) {
  auto it = mem.find(a);
  return it == mem.end() ? background(a) : it->second;
}
static uint64_t mem_rd_n(uint64_t a, int n) {
  uint64_t v = 0;
  for (int i = 0; i < n; i++) v |= (uint64_t)mem_rd(a + i) << (8 * i);
  return v;
}

// -----------------------------------------------------------------------------
// Job and tiles
// -----------------------------------------------------------------------------
struct Job {
  int width, height;
  bool fmt16;
  int flags;
  uint64_t clear_color;
  uint32_t clear_depth, clear_stencil;
  uint64_t color_addr = 0x01000000, samp_addr = 0x10000000, zs_addr = 0x40000000;
  uint32_t pitch;
  int bpp() const { return fmt16 ? 8 : 4; }
};

struct Tile {
  int tx, ty, flags;
  int ctx = -1, cslot = -1;
  bool cmd_sent = false, ready = false, bound = false, ended = false, done = false;
  int quads_left = 0;
  std::vector<uint64_t> slot;   // [qpos * 16 + k]
  std::vector<uint32_t> zs;     // [stamp * 64 + k], at tile end
  bool zs_load() const;
  bool color_load() const;
};

static Job job;
static std::vector<Tile> tiles;

bool Tile::zs_load() const { return (flags >> TF_ZS_LOAD & 1) || (job.flags & CF_ZS_LOAD); }
bool Tile::color_load() const {
  return (flags >> TF_COLOR_LOAD & 1) || (job.flags & CF_COLOR_LOAD);
}
static bool store_color(const Tile& t) {
  return (job.flags & CF_STORE_COLOR) && !(t.flags >> TF_PARTIAL & 1);
}
static bool store_samp(const Tile& t) {
  return (job.flags & CF_STORE_SAMP) || (t.flags >> TF_STORE_SAMP & 1);
}
static bool store_zs(const Tile& t) {
  return (job.flags & CF_STORE_ZS) || (t.flags >> TF_STORE_SAMP & 1);
}

static uint64_t tile_base(uint64_t base, const Tile& t, int log2) {
  return base + ((uint64_t)(t.ty * 256 + t.tx) << log2);
}

// Element 4 (32 y + x) + s in tile coordinates
static uint64_t samp_elem_addr(const Tile& t, int x, int y, int s) {
  int esize = job.bpp();
  return tile_base(job.samp_addr, t, job.fmt16 ? 15 : 14) + (uint64_t)(4 * (32 * y + x) + s) * esize;
}
static uint64_t zs_elem_addr(const Tile& t, int x, int y, int s) {
  return tile_base(job.zs_addr, t, 14) + (uint64_t)(4 * (32 * y + x) + s) * 4;
}
static int slot_index(int x, int y, int s) {
  int qpos = (y / 2) * 16 + x / 2;
  int p = 2 * (y & 1) + (x & 1);
  return qpos * 16 + 4 * p + s;
}
// Stamp {sy, sx}, sample 16 q + 4 p + s with q = 2 (qy & 1) + (qx & 1)
static int zs_index(int x, int y, int s) {
  int stamp = (y / 4) * 8 + x / 4;
  int q = 2 * ((y / 2) & 1) + ((x / 2) & 1);
  int p = 2 * (y & 1) + (x & 1);
  return stamp * 64 + 16 * q + 4 * p + s;
}

// -----------------------------------------------------------------------------
// Port models
// -----------------------------------------------------------------------------
struct ReadBurst {
  uint64_t addr;
  int beats;
  uint64_t due;
};
struct WriteBurst {
  uint64_t addr;
  int beats, seen;
};
struct ZsRead {
  std::vector<uint32_t> data;
  uint64_t due;
};

static std::deque<ReadBurst> rd_q;
static int rd_beat = 0;
static std::deque<WriteBurst> wr_q;
static std::deque<uint64_t> b_q;
static std::deque<ZsRead> zs_q;
static uint32_t zs_ctx[4][64 * 64];
static std::deque<uint64_t> late_q;
static long aw_count = 0, b_count = 0, aborts = 0, resets = 0;

static int ready_pct = 70;
static int lat_min = 10, lat_max = 80;

// Fixed B delay and cap on writes outstanding
static int b_delay = 0, b_limit = 0;
static long writes_open = 0;

// -----------------------------------------------------------------------------
// Clock
// -----------------------------------------------------------------------------
static void tick_low() {
  dut->clk = 0;
  dut->eval();
}
static void tick_high() {
  dut->clk = 1;
  dut->eval();
  now++;
}

static void write_state0() {
  for (int w = 0; w < 8; w++) dut->ax_st_data[w] = 0;
  put(dut->ax_st_data, STE_DISCARD, 1, 1);
  put(dut->ax_st_data, STE_WMASK, 4, 15);
  dut->ax_st_valid = 1;
  dut->ax_st_index = 0;
  tick_low();
  tick_high();
  dut->ax_st_valid = 0;
}

static uint64_t rand_sample() {
  if (job.fmt16) {
    uint64_t v = 0;
    for (int ch = 0; ch < 4; ch++) {
      uint16_t h = rnd(10) == 0 ? (uint16_t)rng() : (uint16_t)rnd(0x5c00);
      if (rnd(50) == 0) h = rnd(2) ? 0x7c00 : 0xfc00;
      v |= (uint64_t)h << (16 * ch);
    }
    return v;
  }
  return rng() & 0xffffffffull;
}

// -----------------------------------------------------------------------------
// One job
// -----------------------------------------------------------------------------
struct Timing {
  bool on = false;
  uint64_t end0 = 0, last_aw = 0, last_w = 0, last_color_aw = 0;
};

static void reset_pulse() {
  dut->rst_n = 0;
  dut->ax_abort = 0;
  dut->ts_rs_valid = 0;
  dut->or_rt_valid = 0;
  dut->zs_bl_late_valid = 0;
  dut->zs_rs_rdata_valid = 0;
  dut->rs_ml_r_valid = 0;
  dut->rs_ms_b_valid = 0;
  for (int i = 0; i < 3; i++) {
    tick_low();
    tick_high();
  }
  rd_q.clear();
  writes_open = 0;
  rd_beat = 0;
  wr_q.clear();
  b_q.clear();
  zs_q.clear();
  late_q.clear();
  dut->rst_n = 1;
  tick_low();
  tick_high();
  write_state0();
}

// -----------------------------------------------------------------------------
// Store fairness
// -----------------------------------------------------------------------------
enum { KIND_RESOLVE, KIND_SAMP, KIND_ZS, KINDS };

struct Fairness {
  std::vector<int> left[KINDS], count[KINDS];
  std::vector<int> total, last_kind;
  std::vector<long> passed;     // later-tile bursts issued while the tile owed stores
  std::vector<uint64_t> first;  // cycle of the tile's first store burst
  size_t oldest = 0;            // first tile still owing stores
  uint64_t oldest_since = 0;
  long worst_passed = 0;
  uint64_t worst_turn = 0;
  long bursts = 0;
};

static int resolve_bursts(const Tile& t) {
  if (!store_color(t)) return 0;
  int vw = std::min(32, job.width - 32 * t.tx), vh = std::min(32, job.height - 32 * t.ty);
  int beats = (vw * job.bpp() + 31) / 32;
  return vh * ((beats + 3) / 4);
}

static void fair_setup(Fairness& f) {
  for (int k = 0; k < KINDS; k++) f.left[k].assign(tiles.size(), 0);
  f.total.assign(tiles.size(), 0);
  f.last_kind.assign(tiles.size(), 0);
  f.passed.assign(tiles.size(), 0);
  f.first.assign(tiles.size(), 0);
  f.oldest = 0;
  f.oldest_since = 0;
  for (size_t i = 0; i < tiles.size(); i++) {
    const Tile& t = tiles[i];
    f.left[KIND_RESOLVE][i] = resolve_bursts(t);
    f.left[KIND_SAMP][i] = store_samp(t) ? (job.fmt16 ? 256 : 128) : 0;
    f.left[KIND_ZS][i] = store_zs(t) ? 256 : 0;
    for (int k = 0; k < KINDS; k++) f.total[i] += f.left[k][i];
  }
  for (int k = 0; k < KINDS; k++) f.count[k] = f.left[k];
}

static int fair_owed(const Fairness& f, size_t i) {
  int n = 0;
  for (int k = 0; k < KINDS; k++) n += f.left[k][i];
  return n;
}

static void fair_burst(Fairness& f, uint64_t addr) {
  int kind, tx, ty;
  if (addr >= job.zs_addr) {
    kind = KIND_ZS;
    uint64_t t = (addr - job.zs_addr) >> 14;
    tx = (int)(t % 256);
    ty = (int)(t / 256);
  } else if (addr >= job.samp_addr) {
    kind = KIND_SAMP;
    uint64_t t = (addr - job.samp_addr) >> (job.fmt16 ? 15 : 14);
    tx = (int)(t % 256);
    ty = (int)(t / 256);
  } else {
    kind = KIND_RESOLVE;
    uint64_t off = addr - job.color_addr;
    tx = (int)((off % job.pitch) / job.bpp() / 32);
    ty = (int)(off / job.pitch / 32);
  }
  int ntx = (job.width + 31) / 32;
  size_t idx = (size_t)(ty * ntx + tx);
  if (idx >= tiles.size() || f.left[kind][idx] == 0) {
    check(false, "store burst not expected", kind, (long)idx);
    return;
  }

  // Window of one tile, and tile order within each kind
  for (size_t j = 0; j < idx; j++) {
    if (j + 2 <= idx) check(fair_owed(f, j) == 0, "store passes a tile two places earlier", (long)idx, (long)j);
    check(f.left[kind][j] == 0, "store kind out of tile order", kind, (long)idx);
    if (fair_owed(f, j) > 0) f.passed[j]++;
  }

  if (fair_owed(f, idx) == f.total[idx]) f.first[idx] = now;
  f.left[kind][idx]--;
  f.last_kind[idx] = kind;
  f.bursts++;

  // A tile's turn starts when it is the oldest tile owing stores and has
  // issued its first one
  while (f.oldest < tiles.size() && fair_owed(f, f.oldest) == 0) {
    size_t j = f.oldest;
    if (f.total[j] > 0) {
      uint64_t turn = std::max(f.oldest_since, f.first[j]);
      f.worst_turn = std::max(f.worst_turn, now - turn);
      f.worst_passed = std::max(f.worst_passed, f.passed[j]);
      // Only the next tile's bursts of the two other kinds can come first
      if (j + 1 < tiles.size()) {
        int limit = f.total[j + 1] - f.count[f.last_kind[j]][j + 1];
        check(f.passed[j] <= limit, "later bursts ahead of a tile", (long)j, f.passed[j], limit);
      }
    }
    f.oldest++;
    f.oldest_since = now;
  }
}

static bool run_job(int quads_max, Timing* timing, long abort_at, long reset_at = -1,
                    Fairness* fair = nullptr) {
  // Configuration
  dut->ax_cfg_width = job.width;
  dut->ax_cfg_height = job.height;
  dut->ax_cfg_format = job.fmt16;
  dut->ax_cfg_flags = job.flags;
  dut->ax_cfg_clear_color = job.clear_color;
  dut->ax_cfg_clear_depth = job.clear_depth;
  dut->ax_cfg_clear_stencil = job.clear_stencil;
  dut->ax_cfg_color_addr = job.color_addr;
  dut->ax_cfg_color_pitch = job.pitch;
  dut->ax_cfg_samp_addr = job.samp_addr;
  dut->ax_cfg_zs_addr = job.zs_addr;

  int ntx = (job.width + 31) / 32, nty = (job.height + 31) / 32;
  tiles.clear();
  for (int ty = 0; ty < nty; ty++)
    for (int tx = 0; tx < ntx; tx++) {
      Tile t;
      t.tx = tx;
      t.ty = ty;
      t.flags = 0;
      if (fair) {
        // The first tile's D24S8 store is queued behind later resolves and samples
        if (tiles.empty() || rnd(3) == 0) t.flags |= 1 << TF_STORE_SAMP;
        if (!tiles.empty() && rnd(6) == 0) t.flags |= 1 << TF_PARTIAL;
      } else {
        if (!timing && rnd(4) == 0) t.flags |= 1 << TF_STORE_SAMP;
        if (!timing && rnd(6) == 0) t.flags |= 1 << TF_PARTIAL;
      }
      t.quads_left = timing ? 256 : (int)rnd(quads_max + 1);
      tiles.push_back(t);
    }

  if (fair) fair_setup(*fair);

  bool ctx_busy[4] = {false, false, false, false};
  size_t next_cmd = 0;
  bool cmd_held = false;
  int cmd_tile = -1;
  bool rt_held = false;
  bool zs_rd_held = false;
  bool r_held = false;
  int timing_phase = 0;
  std::deque<int> stream_tiles;
  long guard = 0;
  bool aborting = false;

  auto all_done = [&]() {
    for (auto& t : tiles)
      if (!t.done) return false;
    return true;
  };

  while (true) {
    if (++guard > 3000000) {
      printf("ERROR job stalled\n");
      errors++;
      return false;
    }
    if (abort_at >= 0 && (long)guard == abort_at) aborting = true;
    if (reset_at >= 0 && (long)guard == reset_at) {
      // Reset in mid-traffic: the memory models lose their transactions too
      reset_pulse();
      check(dut->rs_idle && dut->rs_ts_stores_idle, "idle after reset");
      resets++;
      return true;
    }
    dut->ax_abort = aborting;

    // Tile commands in tile order, one context each
    if (!aborting && !cmd_held && next_cmd < tiles.size()) {
      int ctx = -1;
      for (int c = 0; c < 4; c++)
        if (!ctx_busy[c]) {
          ctx = c;
          break;
        }
      if (ctx >= 0 && rnd(3) != 0) {
        Tile& t = tiles[next_cmd];
        t.ctx = ctx;
        ctx_busy[ctx] = true;
        uint32_t d = 0;
        d |= ctx << TC_CTX;
        d |= t.tx << TC_TX;
        d |= t.ty << TC_TY;
        int f = t.flags;
        if (rnd(4) == 0) f |= 1 << TF_ZS_LOAD;
        if (rnd(4) == 0) f |= 1 << TF_COLOR_LOAD;
        if (timing) f &= ~((1 << TF_ZS_LOAD) | (1 << TF_COLOR_LOAD));
        t.flags = f;
        d |= (uint32_t)f << TC_FLAGS;
        dut->ts_rs_data = d;
        cmd_held = true;
        cmd_tile = (int)next_cmd;
        next_cmd++;
      }
    }
    dut->ts_rs_valid = cmd_held && !aborting;

    // Retire quads of bound tiles in tile order, then the tile end
    if (!rt_held && !aborting) {
      dut->or_rt_valid = 0;
      int pick = -1;
      if (timing) {
        // Both tiles filled first, then their ends back to back
        if (timing_phase < 2) {
          Tile& t = tiles[timing_phase];
          if (t.bound) pick = timing_phase;
        } else if (timing_phase < 4) {
          pick = timing_phase - 2;
        }
      } else {
        for (size_t i = 0; i < tiles.size(); i++)
          if (!tiles[i].ended) {
            if (tiles[i].bound) pick = (int)i;
            break;
          }
      }
      if (pick >= 0 && (timing || rnd(4) != 0)) {
        Tile& t = tiles[pick];
        for (int w = 0; w < 13; w++) dut->or_rt_data[w] = 0;
        put(dut->or_rt_data, RT_CTX, 2, t.ctx);
        put(dut->or_rt_data, RT_CSLOT, 1, t.cslot);
        bool end = timing ? timing_phase >= 2 : t.quads_left == 0;
        if (end) {
          put(dut->or_rt_data, RT_KIND, 3, KIND_TILE_END);
        } else {
          int qpos = timing ? 256 - t.quads_left : (int)rnd(256);
          uint16_t mask = rnd(3) ? 0xffff : (uint16_t)(rng() | 1);
          put(dut->or_rt_data, RT_KIND, 3, KIND_TRI);
          put(dut->or_rt_data, RT_QPOS, 8, qpos);
          put(dut->or_rt_data, RT_STATE, 8, 0);
          put(dut->or_rt_data, RT_MASK, 16, mask);
          for (int p = 0; p < 4; p++) {
            uint64_t c = 0;
            for (int ch = 0; ch < 4; ch++) {
              uint16_t h = rnd(8) == 0 ? (uint16_t)rng() : (uint16_t)rnd(0x3c01);
              c |= (uint64_t)h << (16 * ch);
            }
            put(dut->or_rt_data, RT_COLOR + 64 * p, 64, c);
          }
        }
        dut->or_rt_valid = 1;
        rt_held = true;
      }
    }
    if (aborting) dut->or_rt_valid = 0;
    dut->zs_rt_ready = 1;
    dut->zs_bl_late_valid = !late_q.empty() && late_q.front() == now;
    dut->zs_bl_late_pass = 0xffff;
    if (dut->zs_bl_late_valid) late_q.pop_front();

    // zs command and read data
    dut->rs_zs_cmd_ready = rnd(100) < 80;
    if (!zs_rd_held) {
      dut->zs_rs_rdata_valid = 0;
      if (!zs_q.empty() && zs_q.front().due <= now && rnd(4) != 0) {
        for (int k = 0; k < 64; k++) put(dut->zs_rs_rdata_data, 32 * k, 32, zs_q.front().data[k]);
        dut->zs_rs_rdata_valid = 1;
        zs_rd_held = true;
      }
    }

    // Tile load port
    dut->rs_ml_ar_ready = rnd(100) < ready_pct;
    if (!r_held) {
      dut->rs_ml_r_valid = 0;
      if (!rd_q.empty() && rd_q.front().due <= now && rnd(100) < 85) {
        ReadBurst& rb = rd_q.front();
        uint64_t a = rb.addr + 32 * rd_beat;
        for (int i = 0; i < 32; i++) put(dut->rs_ml_r_data, 8 * i, 8, mem_rd(a + i));
        dut->rs_ml_r_last = rd_beat == rb.beats - 1;
        dut->rs_ml_r_resp = 0;
        dut->rs_ml_r_valid = 1;
        r_held = true;
      }
    }

    // Tile store port
    dut->rs_ms_aw_ready = (timing ? 1 : rnd(100) < ready_pct) && (!b_limit || writes_open < b_limit);
    dut->rs_ms_w_ready = timing ? 1 : rnd(100) < ready_pct;
    dut->rs_ms_b_valid = 0;
    dut->rs_ms_b_resp = 0;
    if (!b_q.empty() && b_q.front() <= now) {
      dut->rs_ms_b_valid = 1;
      b_q.pop_front();
      b_count++;
      writes_open--;
    }

    tick_low();

    // -------------------------------------------------------------------------
    // Sample outputs
    // -------------------------------------------------------------------------
    if (dut->ts_rs_valid && dut->ts_rs_ready) {
      cmd_held = false;
      tiles[cmd_tile].cmd_sent = true;
    }

    if (dut->rs_ra_hiz_valid && !aborting) {
      int c = dut->rs_ra_hiz_ctx;
      for (auto& t : tiles)
        if (t.cmd_sent && !t.ready && t.ctx == c) {
          uint32_t lo = t.zs_load() ? 0 : job.clear_depth;
          uint32_t hi = t.zs_load() ? 0xffffff : job.clear_depth;
          check(dut->rs_ra_hiz_min == lo && dut->rs_ra_hiz_max == hi, "hiz range", c, 0,
                dut->rs_ra_hiz_min, lo);
          break;
        }
    }

    if (dut->rs_ts_ctx_ready && !aborting) {
      int c = dut->rs_ts_ctx_ready_ctx;
      int found = -1;
      for (size_t i = 0; i < tiles.size(); i++)
        if (tiles[i].cmd_sent && !tiles[i].ready) {
          found = (int)i;
          break;
        }
      check(found >= 0 && tiles[found].ctx == c, "ctx ready order", found, c);
      if (found >= 0) tiles[found].ready = true;
    }

    if (dut->rs_or_bind_valid && !aborting) {
      int c = dut->rs_or_bind_ctx, s = dut->rs_or_bind_cslot;
      int found = -1;
      for (size_t i = 0; i < tiles.size(); i++)
        if (tiles[i].ready && !tiles[i].bound) {
          found = (int)i;
          break;
        }
      check(found >= 0 && tiles[found].ctx == c, "bind order", found, c);
      for (auto& o : tiles)
        if (o.bound && !o.done && o.cslot == s && !o.ended) check(false, "slot still held", s, 0);
      if (found >= 0) {
        Tile& t = tiles[found];
        t.bound = true;
        t.cslot = s;
        t.slot.assign(256 * 16, 0);
        for (int y = 0; y < 32; y++)
          for (int x = 0; x < 32; x++)
            for (int smp = 0; smp < 4; smp++) {
              uint64_t v = t.color_load() ? mem_rd_n(samp_elem_addr(t, x, y, smp), job.bpp())
                                          : (job.fmt16 ? job.clear_color
                                                       : job.clear_color & 0xffffffffull);
              t.slot[slot_index(x, y, smp)] = v;
            }
      }
    }

    if (dut->rs_zs_cmd_valid && dut->rs_zs_cmd_ready && !aborting) {
      int c = dut->rs_zs_cmd_ctx, st = dut->rs_zs_cmd_stamp, op = dut->rs_zs_cmd_op;
      if (op == ZSOP_CLEAR) {
        for (int k = 0; k < 64 * 64; k++)
          zs_ctx[c][k] = job.clear_depth | (job.clear_stencil << 24);
        check(get(dut->rs_zs_cmd_wdata, 0, 32) == (job.clear_depth | (job.clear_stencil << 24)),
              "zs clear value", c, 0);
      } else if (op == ZSOP_WRITE) {
        for (auto& t : tiles)
          if (t.cmd_sent && !t.ready && t.ctx == c) {
            for (int y = 4 * (st / 8); y < 4 * (st / 8) + 4; y++)
              for (int x = 4 * (st % 8); x < 4 * (st % 8) + 4; x++)
                for (int s = 0; s < 4; s++) {
                  int k = zs_index(x, y, s) - st * 64;
                  uint32_t got = (uint32_t)get(dut->rs_zs_cmd_wdata, 32 * k, 32);
                  uint32_t exp = (uint32_t)mem_rd_n(zs_elem_addr(t, x, y, s), 4);
                  check(got == exp, "zs load stamp", st, k, got, exp);
                }
            break;
          }
        for (int k = 0; k < 64; k++) zs_ctx[c][st * 64 + k] = (uint32_t)get(dut->rs_zs_cmd_wdata, 32 * k, 32);
      } else {
        ZsRead r;
        r.data.assign(zs_ctx[c] + st * 64, zs_ctx[c] + st * 64 + 64);
        r.due = now + 2 + rnd(6);
        zs_q.push_back(r);
      }
    }
    if (dut->zs_rs_rdata_valid && dut->zs_rs_rdata_ready) {
      zs_q.pop_front();
      zs_rd_held = false;
    }

    if (dut->or_rt_valid && dut->bl_rt_ready && dut->zs_rt_ready) {
      rt_held = false;
      int cs = (int)get(dut->or_rt_data, RT_CSLOT, 1);
      int kind = (int)get(dut->or_rt_data, RT_KIND, 3);
      if (kind == KIND_TRI) late_q.push_back(now + LATE_LAT);
      Tile* tp = nullptr;
      for (auto& t : tiles)
        if (t.bound && !t.ended && t.cslot == cs) {
          tp = &t;
          break;
        }
      if (tp && kind == KIND_TILE_END) {
        tp->ended = true;
        // Depth the shader would have written, visible to the D24S8 store
        for (int i = 0; i < 200; i++) {
          int k = (int)rnd(64 * 64);
          zs_ctx[tp->ctx][k] = (uint32_t)rng();
        }
        tp->zs.assign(zs_ctx[tp->ctx], zs_ctx[tp->ctx] + 64 * 64);
        if (timing && timing_phase == 2) timing->end0 = now;
        if (timing) timing_phase++;
      } else if (tp) {
        int qpos = (int)get(dut->or_rt_data, RT_QPOS, 8);
        uint16_t mask = (uint16_t)get(dut->or_rt_data, RT_MASK, 16);
        for (int k = 0; k < 16; k++)
          if (mask >> k & 1) {
            uint64_t c = get(dut->or_rt_data, RT_COLOR + 64 * (k / 4), 64);
            if (!job.fmt16) {
              uint64_t u = 0;
              for (int ch = 0; ch < 4; ch++) u |= (uint64_t)bm::f16_to_u8((uint16_t)(c >> (16 * ch))) << (8 * ch);
              c = u;
            }
            tp->slot[qpos * 16 + k] = c;
          }
        tp->quads_left--;
        if (timing && tp->quads_left == 0) timing_phase++;
      }
    }

    if (dut->rs_ts_ctx_free) {
      int c = dut->rs_ts_ctx_free_ctx;
      check(ctx_busy[c], "free of an idle context", c);
      ctx_busy[c] = false;
    }

    if (dut->rs_ml_ar_valid && dut->rs_ml_ar_ready) {
      ReadBurst rb;
      rb.addr = dut->rs_ml_ar_addr;
      rb.beats = dut->rs_ml_ar_len + 1;
      rb.due = now + lat_min + rnd(lat_max - lat_min + 1);
      check((rb.addr & 127) + 32 * rb.beats <= 128 && (rb.addr & 31) == 0, "load burst bounds",
            (long)rb.addr, rb.beats);
      if (!rd_q.empty()) rb.due = std::max(rb.due, rd_q.back().due);
      rd_q.push_back(rb);
    }
    if (dut->rs_ml_r_valid && dut->rs_ml_r_ready) {
      r_held = false;
      if (++rd_beat == rd_q.front().beats) {
        rd_beat = 0;
        rd_q.pop_front();
      }
    }

    if (dut->rs_ms_aw_valid && dut->rs_ms_aw_ready) {
      WriteBurst wb;
      wb.addr = dut->rs_ms_aw_addr;
      wb.beats = dut->rs_ms_aw_len + 1;
      wb.seen = 0;
      check((wb.addr & 127) + 32 * wb.beats <= 128 && (wb.addr & 31) == 0, "store burst bounds",
            (long)wb.addr, wb.beats);
      wr_q.push_back(wb);
      aw_count++;
      writes_open++;
      if (fair && !aborting) fair_burst(*fair, wb.addr);
      if (timing) {
        timing->last_aw = now;
        if (wb.addr >= job.color_addr && wb.addr < job.color_addr + (uint64_t)job.pitch * job.height)
          timing->last_color_aw = now;
      }
    }
    if (dut->rs_ms_w_valid && dut->rs_ms_w_ready) {
      if (wr_q.empty()) {
        check(false, "W beat before its AW");
      } else {
        WriteBurst& wb = wr_q.front();
        uint64_t a = wb.addr + 32 * wb.seen;
        uint32_t strb = dut->rs_ms_w_strb;
        for (int i = 0; i < 32; i++)
          if (strb >> i & 1) {
            uint64_t ba = a + i;
            if (ba >= job.color_addr && ba < job.color_addr + (uint64_t)job.pitch * 8192 &&
                !aborting) {
              uint64_t off = ba - job.color_addr;
              check(off / job.pitch < (uint64_t)job.height &&
                        off % job.pitch < (uint64_t)job.width * job.bpp(),
                    "byte outside the target", (long)(off / job.pitch), (long)(off % job.pitch));
            }
            mem[ba] = (uint8_t)get(dut->rs_ms_w_data, 8 * i, 8);
          }
        wb.seen++;
        bool last = wb.seen == wb.beats;
        check(dut->rs_ms_w_last == last, "W last", wb.seen, wb.beats);
        if (last) {
          uint64_t due = b_delay ? now + b_delay : now + 3 + rnd(30);
          if (!b_q.empty()) due = std::max(due, b_q.back() + 1);
          b_q.push_back(due);
          wr_q.pop_front();
        }
      }
      if (timing) timing->last_w = now;
    }

    if (dut->bl_rs_done_valid && !aborting) {
      // the slot of the oldest ended tile
      for (auto& t : tiles)
        if (t.ended && !t.done) {
          t.done = true;
          break;
        }
    }

    tick_high();

    if (aborting) {
      if (dut->rs_idle && dut->bl_idle && rd_q.empty() && b_q.empty() && wr_q.empty()) {
        dut->ax_abort = 0;
        dut->rs_ms_b_valid = 0;
        dut->rs_ml_r_valid = 0;
        dut->zs_rs_rdata_valid = 0;
        dut->zs_bl_late_valid = 0;
        zs_q.clear();
        zs_rd_held = false;
        late_q.clear();
        for (int i = 0; i < 4; i++) {
          tick_low();
          tick_high();
        }
        check(dut->rs_idle && dut->rs_ts_stores_idle, "idle after abort");
        aborts++;
        return true;
      }
      continue;
    }
    if (all_done() && dut->rs_ts_stores_idle && b_q.empty() && next_cmd == tiles.size()) break;
  }

  if (fair)
    for (size_t i = 0; i < tiles.size(); i++) check(fair_owed(*fair, i) == 0, "store bursts missing", (long)i, fair_owed(*fair, i));

  // ---------------------------------------------------------------------------
  // Compare surfaces
  // ---------------------------------------------------------------------------
  for (auto& t : tiles) {
    for (int y = 0; y < 32; y++)
      for (int x = 0; x < 32; x++) {
        int px = 32 * t.tx + x, py = 32 * t.ty + y;
        if (store_color(t) && px < job.width && py < job.height) {
          uint64_t exp;
          if (job.fmt16) {
            uint64_t smp[4];
            for (int s = 0; s < 4; s++) smp[s] = t.slot[slot_index(x, y, s)];
            exp = bm::resolve_f16(smp);
          } else {
            uint32_t smp[4];
            for (int s = 0; s < 4; s++) smp[s] = (uint32_t)t.slot[slot_index(x, y, s)];
            exp = bm::resolve_u8(smp);
          }
          uint64_t a = job.color_addr + (uint64_t)py * job.pitch + (uint64_t)px * job.bpp();
          uint64_t got = mem_rd_n(a, job.bpp());
          check(got == exp, "resolved pixel", px, py, got, exp);
        }
        for (int s = 0; s < 4; s++) {
          if (store_samp(t)) {
            uint64_t got = mem_rd_n(samp_elem_addr(t, x, y, s), job.bpp());
            uint64_t exp = t.slot[slot_index(x, y, s)];
            check(got == exp, "stored sample", px, py * 4 + s, got, exp);
          }
          if (store_zs(t)) {
            uint64_t got = mem_rd_n(zs_elem_addr(t, x, y, s), 4);
            uint64_t exp = t.zs[zs_index(x, y, s)];
            check(got == exp, "stored D24S8", px, py * 4 + s, got, exp);
          }
        }
      }
  }
  return true;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
static void random_job(bool allow16) {
  job.fmt16 = allow16 && rnd(2);
  job.width = 1 + (int)rnd(100);
  job.height = 1 + (int)rnd(80);
  job.pitch = ((job.width * job.bpp() + 255) / 256) * 256 + 256 * (int)rnd(2);
  job.flags = CF_STORE_COLOR;
  if (rnd(3) == 0) job.flags |= CF_STORE_SAMP;
  if (rnd(3) == 0) job.flags |= CF_STORE_ZS;
  if (rnd(5) == 0) job.flags |= CF_COLOR_LOAD;
  if (rnd(5) == 0) job.flags |= CF_ZS_LOAD;
  job.clear_color = rand_sample();
  job.clear_depth = (uint32_t)rnd(1 << 24);
  job.clear_stencil = (uint32_t)rnd(256);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = atoi(argv[i] + 6);
  rng.seed(seed * 104729 + 3);
  dut = new Vqm_resolve_tb;

  dut->rst_n = 0;
  dut->ax_abort = 0;
  dut->ts_rs_valid = 0;
  dut->or_rt_valid = 0;
  dut->ax_st_valid = 0;
  dut->zs_bl_late_valid = 0;
  dut->zs_rt_ready = 1;
  dut->rs_zs_cmd_ready = 0;
  dut->zs_rs_rdata_valid = 0;
  dut->rs_ml_ar_ready = 0;
  dut->rs_ml_r_valid = 0;
  dut->rs_ms_aw_ready = 0;
  dut->rs_ms_w_ready = 0;
  dut->rs_ms_b_valid = 0;
  for (int i = 0; i < 4; i++) {
    tick_low();
    tick_high();
  }
  dut->rst_n = 1;
  write_state0();

  // Random jobs, each followed by a reload of the same surfaces
  for (int j = 0; j < 6; j++) {
    random_job(true);
    run_job(120, nullptr, -1);
    job.flags = CF_STORE_COLOR | CF_COLOR_LOAD | CF_ZS_LOAD | (rnd(2) ? CF_STORE_ZS : 0);
    run_job(40, nullptr, -1);
  }

  // Abort, then reset, in mid-store, each followed by a clean job
  for (int k = 0; k < 6; k++) {
    random_job(true);
    job.width = 64 + (int)rnd(64);
    job.height = 33 + (int)rnd(64);
    job.pitch = ((job.width * job.bpp() + 255) / 256) * 256;
    job.flags |= CF_STORE_SAMP | CF_STORE_ZS;
    long at = 1500 + (long)rnd(4000);
    if (k < 3)
      run_job(60, nullptr, at);
    else
      run_job(60, nullptr, -1, at);
    random_job(true);
    run_job(60, nullptr, -1);
  }
  check(aborts == 3, "abort in mid-traffic exercised", aborts, 3);
  check(resets == 3, "reset in mid-traffic exercised", resets, 3);

  // Two RGBA8 tiles ending together, store port always ready
  ready_pct = 100;
  job.fmt16 = false;
  job.width = 64;
  job.height = 32;
  job.pitch = 256;
  job.flags = CF_STORE_COLOR;
  job.clear_color = 0x11223344;
  Timing tm;
  tm.on = true;
  run_job(0, &tm, -1);
  long last_aw = (long)(tm.last_aw - tm.end0), last_w = (long)(tm.last_w - tm.end0);
  printf("two RGBA8 tiles back to back: last AW %ld cycles, last W %ld cycles after the first "
         "tile end retired\n", last_aw, last_w);
  check(last_aw <= 290, "back-to-back store time", last_aw, 290);

  // The same with sample and D24S8 stores: the second resolve does not wait
  // for the first tile's copies
  job.flags = CF_STORE_COLOR | CF_STORE_SAMP | CF_STORE_ZS;
  Timing tma;
  tma.on = true;
  run_job(0, &tma, -1);
  long color_all = (long)(tma.last_color_aw - tma.end0), store_all = (long)(tma.last_aw - tma.end0);
  printf("two RGBA8 tiles back to back with all stores: last resolved AW %ld cycles, last AW of any "
         "kind %ld cycles\n", color_all, store_all);
  check(color_all <= 290, "back-to-back resolve time with copies", color_all, 290);

  job.flags = CF_STORE_COLOR;
  job.fmt16 = true;
  job.pitch = 512;
  Timing tm16;
  tm16.on = true;
  run_job(0, &tm16, -1);
  printf("two RGBA16F tiles back to back: last AW %ld cycles, last W %ld cycles\n",
         (long)(tm16.last_aw - tm16.end0), (long)(tm16.last_w - tm16.end0));

  // Slow write responses with stores of every kind queued over many tiles
  b_delay = 360;
  b_limit = 15;
  for (int f16 = 0; f16 < 2; f16++) {
    job.fmt16 = f16;
    job.width = f16 ? 128 : 256;
    job.height = 64;
    job.pitch = job.width * job.bpp();
    job.flags = CF_STORE_COLOR | CF_STORE_SAMP;
    job.clear_color = rand_sample();
    Fairness fair;
    uint64_t start = now;
    run_job(30, nullptr, -1, -1, &fair);
    printf("B delay 360, %s, %zu tiles, %ld store bursts in %llu cycles: at most %ld bursts of the "
           "next tile ahead of a tile's last store, longest turn %llu cycles\n",
           f16 ? "RGBA16F" : "RGBA8", tiles.size(), fair.bursts, (unsigned long long)(now - start),
           fair.worst_passed, (unsigned long long)fair.worst_turn);
  }
  b_delay = 0;
  b_limit = 0;

  delete dut;
  if (errors) {
    printf("FAIL qm_resolve: %ld errors in %ld checks\n", errors, checks);
    return 1;
  }
  printf("PASS qm_resolve: %ld checks\n", checks);
  return 0;
}
