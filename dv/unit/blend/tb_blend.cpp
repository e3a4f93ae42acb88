// =============================================================================
// tb_blend.cpp : qm_blend against the reference blend numerics
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vqm_blend.h"
#include "Vqm_blend___024root.h"
#include "blend_model.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Field positions (qm_defs.vh)
// -----------------------------------------------------------------------------
static const int RT_KIND = 0, RT_TAG = 3, RT_CTX = 11, RT_CSLOT = 13, RT_QPOS = 14, RT_STATE = 22;
static const int RT_LATE = 31, RT_MASK = 32, RT_DISCARD = 48, RT_COLOR = 52, RT_DEPTH = 308;
static const int KIND_TRI = 0, KIND_TILE_END = 2;
static const int STE_DISCARD = 138, STE_BLEND_EN = 140, STE_SRCC = 141, STE_DSTC = 145;
static const int STE_OPC = 149, STE_SRCA = 152, STE_DSTA = 156, STE_OPA = 160;
static const int STE_WMASK = 163, STE_CONST = 176;
static const int LATE_LAT = 3;
static const int WRITE_LAT = 10;  // retire handshake to slot write
static const int FMT_RGBA8 = 0, FMT_RGBA16F = 1;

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

// -----------------------------------------------------------------------------
// Testbench state
// -----------------------------------------------------------------------------
struct Quad {
  bool end = false;
  bool late_tested = false;
  int tag = 0;
  int ctx = 0, cslot = 0, qpos = 0, state = 0;
  uint16_t mask = 0;
  uint8_t discard = 0;
  uint16_t late = 0xffff;
  uint32_t depth = 0;
  uint64_t color[4] = {0, 0, 0, 0};
};

static Vqm_blend* dut;
static std::mt19937_64 rng;
static uint64_t cycle_count = 0;
static long checks = 0, errors = 0;

static bm::State states[256];
static uint64_t slot[2][256][16];  // RGBA8 samples in the low 32 bits
static bool fmt16 = true;
static uint64_t clear_color = 0;

static uint64_t rnd(uint64_t n) { return rng() % n; }

static uint16_t rand_f16(bool unit_range) {
  static const uint16_t special[] = {0x0000, 0x8000, 0x3c00, 0x3800, 0xbc00, 0x7c00, 0xfc00,
                                     0x7e00, 0x0001, 0x8001, 0x03ff, 0x0400, 0x7bff, 0xfbff,
                                     0x3bff, 0x3c01, 0x2e66, 0x1400};
  int k = (int)rnd(100);
  if (k < 12) return special[rnd(sizeof(special) / sizeof(special[0]))];
  if (unit_range || k < 70) return (uint16_t)rnd(0x3c01);
  return (uint16_t)rng();
}

static uint64_t rand_color(bool unit_range) {
  uint64_t v = 0;
  for (int ch = 0; ch < 4; ch++) v |= (uint64_t)rand_f16(unit_range) << (16 * ch);
  return v;
}

static void error(const char* what, int a, int b, uint64_t got, uint64_t exp) {
  errors++;
  if (errors < 20)
    printf("ERROR %s at %d/%d: got %016llx expected %016llx (cycle %llu)\n", what, a, b,
           (unsigned long long)got, (unsigned long long)exp, (unsigned long long)cycle_count);
}

// -----------------------------------------------------------------------------
// Inputs are set before the low half and outputs are sampled after it
// -----------------------------------------------------------------------------
static void half_low() {
  dut->clk = 0;
  dut->eval();
}

static void half_high() {
  dut->clk = 1;
  dut->eval();
  cycle_count++;
}

static void idle_inputs() {
  dut->or_rt_valid = 0;
  dut->rs_bl_init_valid = 0;
  dut->rs_bl_rd_valid = 0;
  dut->rs_bl_wr_valid = 0;
  dut->ax_st_valid = 0;
  dut->ax_abort = 0;
}

static void write_states(bool unit_range) {
  for (int i = 0; i < 256; i++) {
    bm::State& st = states[i];
    st.discard = rnd(4) != 0;
    st.blend_en = rnd(8) != 0;
    st.srcc = (i % 16 == 15) ? (int)rnd(15) : i % 16;
    st.dstc = (int)((i / 16) % 16 == 15 ? rnd(15) : (i / 16) % 16);
    st.srca = (int)rnd(16);
    st.dsta = (int)rnd(16);
    st.opc = (i % 5 == 4 && rnd(2)) ? (int)rnd(8) : (int)(i % 5);
    st.opa = (int)rnd(8);
    st.wmask = rnd(3) ? 15 : (int)rnd(16);
    for (int ch = 0; ch < 4; ch++) st.cst[ch] = rand_f16(unit_range);
    for (int w = 0; w < 8; w++) dut->ax_st_data[w] = 0;
    put(dut->ax_st_data, STE_DISCARD, 1, st.discard);
    put(dut->ax_st_data, STE_BLEND_EN, 1, st.blend_en);
    put(dut->ax_st_data, STE_SRCC, 4, st.srcc);
    put(dut->ax_st_data, STE_DSTC, 4, st.dstc);
    put(dut->ax_st_data, STE_OPC, 3, st.opc);
    put(dut->ax_st_data, STE_SRCA, 4, st.srca);
    put(dut->ax_st_data, STE_DSTA, 4, st.dsta);
    put(dut->ax_st_data, STE_OPA, 3, st.opa);
    put(dut->ax_st_data, STE_WMASK, 4, st.wmask);
    for (int ch = 0; ch < 4; ch++) put(dut->ax_st_data, STE_CONST + 16 * ch, 16, st.cst[ch]);
    idle_inputs();
    dut->ax_st_valid = 1;
    dut->ax_st_index = i;
    half_low();
    half_high();
  }
  idle_inputs();
}

// -----------------------------------------------------------------------------
// Reference update of one retired quad
// -----------------------------------------------------------------------------
static long disc_errs_expected = 0;
static long samples_blended = 0;
static long cover[16][8][2];

// -----------------------------------------------------------------------------
// Write observation: one pulse per retired quad, WRITE_LAT cycles after its
// handshake, or after its replay for a parked quad
// -----------------------------------------------------------------------------
struct WriteDue {
  int tag;
  uint64_t handshake;
  bool parked;
  bool fmt16;
  int where;
  uint16_t keep, late;
  bool bad;
  bool late_tested;
  bool end;
};

// A quad entering s1, for the interlock model. A quad from the retire port
// that is late-tested does not have its late result in its mask before s4.
struct Entry {
  uint64_t cycle;
  int where;
  uint16_t keep, late;
  bool bad;
  bool pending;
};

struct WriteWatch {
  std::map<uint64_t, WriteDue> due;  // by cycle of the write
  std::deque<WriteDue> parked;       // in park order
  long quads[2] = {0, 0}, back_to_back[2] = {0, 0}, discarding[2] = {0, 0};
  long late_failed[2] = {0, 0}, late_tested[2] = {0, 0}, replays = 0;
  long passed_empty = 0, passed_killed = 0, passed_quiet_parked = 0, empty_unparked = 0;
  long passed_pending = 0, withdrawn = 0;
  long ends = 0, ends_parked = 0;
  std::map<uint64_t, int> done_due;  // slot of the tile end due in s10, by cycle
  bool passing = false;  // the quad that entered s1 in the last cycle passed one still waiting for its late result
  WriteDue passing_quad;
  std::deque<Entry> entered;  // the last nine cycles
  long lat_min[2] = {1 << 30, 1 << 30}, lat_max[2] = {0, 0};
};
static WriteWatch watch;

static void expect_write(uint64_t cycle, const WriteDue& w) {
  if (watch.due.count(cycle)) error("two writes due", (int)cycle, w.tag, 0, 0);
  watch.due[cycle] = w;
}

// A tile end reaches s10 WRITE_LAT cycles after its handshake or replay
static void expect_done(uint64_t cycle, int cslot) {
  if (watch.done_due.count(cycle)) error("two tile ends due", (int)cycle, cslot, 0, 0);
  watch.done_due[cycle] = cslot;
}

static void check_done(bool valid, int cslot) {
  auto it = watch.done_due.find(cycle_count);
  checks++;
  if (valid && it == watch.done_due.end()) error("unexpected tile end", (int)cycle_count, cslot, 1, 0);
  else if (!valid && it != watch.done_due.end()) error("missing tile end", (int)cycle_count, it->second, 0, 1);
  else if (valid && it->second != cslot) error("tile end slot", (int)cycle_count, 0, cslot, it->second);
  if (it != watch.done_due.end()) watch.done_due.erase(it);
}

static void check_write(bool valid, int tag) {
  auto it = watch.due.find(cycle_count);
  checks++;
  if (valid && it == watch.due.end()) {
    error("unexpected write", (int)cycle_count, tag, 0, 0);
  } else if (!valid && it != watch.due.end()) {
    error("missing write", (int)cycle_count, it->second.tag, 0, 1);
  } else if (valid && it->second.tag != tag) {
    error("write tag", (int)cycle_count, 0, tag, it->second.tag);
  } else if (valid && !it->second.parked) {
    long lat = (long)(cycle_count - it->second.handshake);
    int f = it->second.fmt16;
    watch.lat_min[f] = std::min(watch.lat_min[f], lat);
    watch.lat_max[f] = std::max(watch.lat_max[f], lat);
  }
  if (it != watch.due.end()) watch.due.erase(it);
}

// The interlock parks a quad while an older one at its slot and position with
// a sample left to write is in s1 to s9, or while one is parked whose late
// result is not known or leaves a sample. Samples of discarded pixels leave at
// s1, a discard without permission suppresses the quad from s2, and the late
// test clears samples from s4. A late-tested quad from the retire port in s2
// or s3 is passed, and the quad that passed it is withdrawn into the buffer
// in its s1 cycle when the passed quad writes. A quad with nothing to write
// is never parked.
static uint16_t kept_samples(const Quad& q) {
  uint16_t keep = q.mask;
  for (int p = 0; p < 4; p++)
    if ((q.discard >> p) & 1) keep &= (uint16_t)~(0xf << (4 * p));
  return keep;
}

static bool parked_quiet(const WriteDue& w) {
  return cycle_count >= w.handshake + LATE_LAT + 1 && (w.keep & w.late) == 0;
}

static bool expect_park(const WriteDue& q, bool& passed) {
  bool hit = false, hit_quiet = false;
  for (const WriteDue& w : watch.parked) {
    if (w.where != q.where) continue;
    if (parked_quiet(w)) hit_quiet = true;
    else hit = true;
  }
  bool older = false, older_quiet = false, older_killed = false;
  passed = false;
  for (const Entry& e : watch.entered) {
    int stage = (int)(cycle_count - e.cycle);
    if (e.where != q.where || stage < 1 || stage > 9) continue;
    bool writer = e.keep != 0 && !(stage >= 2 && e.bad);
    bool busy = writer && !(stage >= 4 && (e.keep & e.late) == 0);
    if (busy && e.pending && (stage == 2 || stage == 3)) passed = true;
    else if (busy) older = true;
    else if (e.keep == 0 || e.bad) older_quiet = true;
    else older_killed = true;
  }
  if (q.keep == 0) {
    if (hit || older) watch.empty_unparked++;
    passed = false;
    return false;
  }
  if (!hit && !older && older_quiet) watch.passed_empty++;
  if (!hit && !older && older_killed) watch.passed_killed++;
  if (!hit && !older && hit_quiet) watch.passed_quiet_parked++;
  if (hit || older) passed = false;
  return hit || older;
}

static void enter_s1(const WriteDue& w, bool pending) {
  uint16_t keep = pending ? w.keep : w.keep & w.late;
  watch.entered.push_back({cycle_count, w.where, keep, w.late, w.bad, pending && w.late_tested});
  while (!watch.entered.empty() && watch.entered.front().cycle + 9 < cycle_count)
    watch.entered.pop_front();
}

// A withdrawal is due when a quad passed in s2 or s3 writes after all
static bool expect_withdraw(const WriteDue& q) {
  for (const Entry& e : watch.entered) {
    int stage = (int)(cycle_count - e.cycle);
    if (e.where != q.where || (stage != 3 && stage != 4)) continue;
    if (e.keep != 0 && !e.bad && (e.keep & e.late) != 0) return true;
  }
  return false;
}

static void model_quad(const Quad& q) {
  const bm::State& st = states[q.state];
  if (q.discard && !st.discard) {
    disc_errs_expected++;
    return;
  }
  for (int k = 0; k < 16; k++) {
    int p = k / 4;
    bool on = ((q.mask >> k) & 1) && ((q.late >> k) & 1) && !((q.discard >> p) & 1);
    if (!on) continue;
    uint64_t& d = slot[q.cslot][q.qpos][k];
    if (fmt16) d = bm::blend_f16(st, q.color[p], d);
    else d = bm::blend_u8(st, q.color[p], (uint32_t)d);
    samples_blended++;
    if (st.blend_en) {
      cover[st.srcc][st.opc][fmt16]++;
      cover[st.dstc][st.opc][fmt16]++;
    }
  }
}

// -----------------------------------------------------------------------------
// Slot preparation and read back through the resolve port
// -----------------------------------------------------------------------------
struct SlotJob {
  int cslot;
  int phase;  // 0 init, 1 load words, 2 ready, 3 read back
  int index;
  bool clear;
};

static int words() { return fmt16 ? 256 : 128; }

static uint64_t model_word(int cs, int addr, int bank) {
  if (fmt16) return slot[cs][addr][bank];
  uint64_t lo = slot[cs][2 * addr][bank] & 0xffffffffull;
  uint64_t hi = slot[cs][2 * addr + 1][bank] & 0xffffffffull;
  return lo | (hi << 32);
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
// Reset with nothing in flight: no tile end and no write may leave
static void idle_after_reset() {
  idle_inputs();
  dut->rst_n = 0;
  for (int i = 0; i < 4; i++) {
    half_low();
    half_high();
  }
  dut->rst_n = 1;
  for (int i = 0; i < 2 * WRITE_LAT; i++) {
    half_low();
    checks += 2;
    if (dut->bl_rs_done_valid) error("tile end after reset", i, dut->bl_rs_done_ctx, 1, 0);
    if (dut->bl_obs_write_valid) error("slot write after reset", i, dut->bl_obs_write_tag, 1, 0);
    half_high();
  }
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = atoi(argv[i] + 6);
  rng.seed(seed * 7919 + 17);
  dut = new Vqm_blend;

  idle_inputs();
  dut->rst_n = 0;
  dut->zs_rt_ready = 1;
  dut->zs_bl_late_valid = 0;
  dut->zs_bl_late_pass = 0;
  dut->ax_cfg_format = FMT_RGBA16F;
  dut->ax_cfg_clear_color = 0;
  for (int i = 0; i < 4; i++) {
    half_low();
    half_high();
  }
  dut->rst_n = 1;

  long disc_errs = 0, parked = 0, park_full = 0;

  for (int phase = 0; phase < 4; phase++) {
    fmt16 = (phase % 2) == 0;
    bool unit_range = !fmt16 && rnd(2);
    dut->ax_cfg_format = fmt16 ? FMT_RGBA16F : FMT_RGBA8;
    clear_color = fmt16 ? rand_color(false) : (rng() & 0xffffffffull);
    dut->ax_cfg_clear_color = clear_color;
    write_states(unit_range);

    const int tiles = 40;
    int tile_prepared = -1;  // highest tile whose slot is prepared
    int tile_streaming = 0;
    int tiles_checked = 0;
    std::deque<Quad> stream;
    std::deque<SlotJob> jobs;
    std::deque<int> done_queue;
    std::deque<std::pair<uint64_t, uint16_t>> late_queue;
    int rd_pending_addr = -1, rd_pending_slot = -1;
    bool quiet = false;
    bool burst = false;
    bool held = false;
    bool fired_last = false;
    int next_tag = 0;

    jobs.push_back({0, 0, 0, rnd(2) != 0});
    jobs.push_back({1, 0, 0, rnd(2) != 0});

    long guard = 0;
    while (tiles_checked < tiles && guard++ < 400000) {
      idle_inputs();

      // Build the next tile's stream once its slot is ready
      if (stream.empty() && tile_streaming < tiles && tile_prepared >= tile_streaming) {
        int cs = tile_streaming % 2;
        int n = 30 + (int)rnd(120);
        int hot = (int)rnd(256);
        // One tile in four has two hot positions and kills about half its
        // quads in the late test, so that a parked quad with nothing to write
        // waits behind one at the other hot position and meets later quads
        // at its own
        bool killing = rnd(4) == 0;
        int hot2 = (hot + 1 + (int)rnd(255)) % 256;
        for (int i = 0; i < n; i++) {
          Quad q;
          q.cslot = cs;
          q.ctx = tile_streaming % 4;
          q.qpos = rnd(3) == 0 ? (killing && rnd(2) ? hot2 : hot) : (int)rnd(256);
          q.state = (int)rnd(256);
          q.mask = rnd(3) ? 0xffff : (uint16_t)(rng() | 1);
          q.discard = states[q.state].discard ? (rnd(4) == 0 ? (uint8_t)rnd(16) : 0)
                                              : (rnd(20) == 0 ? (uint8_t)(1 + rnd(15)) : 0);
          q.late_tested = killing ? rnd(4) != 0 : rnd(3) == 0;
          q.late = !q.late_tested ? 0xffff : rnd(killing ? 2 : 4) == 0 ? 0 : (uint16_t)rng();
          q.depth = q.late_tested ? (uint32_t)rnd(1 << 24) : 0;
          q.tag = next_tag;
          next_tag = (next_tag + 1) % 256;
          for (int p = 0; p < 4; p++) q.color[p] = rand_color(unit_range);
          stream.push_back(q);
        }
        Quad e;
        e.end = true;
        e.cslot = cs;
        e.ctx = tile_streaming % 4;
        stream.push_back(e);
        tile_streaming++;
        burst = rnd(3) == 0;
        quiet = !burst && rnd(4) == 0;
      }

      // Retire stream, with gaps and zs backpressure
      bool offer = !stream.empty() && (burst || (quiet ? rnd(16) == 0 : rnd(5) != 0));
      if (held) offer = true;
      if (offer) {
        const Quad& q = stream.front();
        for (int w = 0; w < 13; w++) dut->or_rt_data[w] = 0;
        put(dut->or_rt_data, RT_KIND, 3, q.end ? KIND_TILE_END : KIND_TRI);
        put(dut->or_rt_data, RT_TAG, 8, q.tag);
        put(dut->or_rt_data, RT_LATE, 1, q.late_tested);
        put(dut->or_rt_data, RT_DEPTH, 24, q.depth);
        put(dut->or_rt_data, RT_CTX, 2, q.ctx);
        put(dut->or_rt_data, RT_CSLOT, 1, q.cslot);
        put(dut->or_rt_data, RT_QPOS, 8, q.qpos);
        put(dut->or_rt_data, RT_STATE, 8, q.state);
        put(dut->or_rt_data, RT_MASK, 16, q.mask);
        put(dut->or_rt_data, RT_DISCARD, 4, q.discard);
        for (int p = 0; p < 4; p++) put(dut->or_rt_data, RT_COLOR + 64 * p, 64, q.color[p]);
        dut->or_rt_valid = 1;
      }
      dut->zs_rt_ready = burst || rnd(8) != 0;

      // Late results due this cycle
      dut->zs_bl_late_valid = 0;
      if (!late_queue.empty() && late_queue.front().first == cycle_count) {
        dut->zs_bl_late_valid = 1;
        dut->zs_bl_late_pass = late_queue.front().second;
        late_queue.pop_front();
      }

      // Slot jobs through the resolve port
      if (!jobs.empty()) {
        SlotJob& j = jobs.front();
        if (j.phase == 0) {
          dut->rs_bl_init_valid = 1;
          dut->rs_bl_init_cslot = j.cslot;
          dut->rs_bl_init_clear = j.clear;
          uint64_t init = j.clear ? (fmt16 ? clear_color : clear_color & 0xffffffffull) : 0;
          for (int a = 0; a < 256; a++)
            for (int b = 0; b < 16; b++) slot[j.cslot][a][b] = init;
          j.phase = j.clear ? 2 : 1;
          j.index = 0;
        } else if (j.phase == 1) {
          if (rnd(4) != 0) {
            int addr = j.index;
            dut->rs_bl_wr_valid = 1;
            dut->rs_bl_wr_cslot = j.cslot;
            dut->rs_bl_wr_addr = addr;
            dut->rs_bl_wr_bank = 0xffff;
            dut->rs_bl_wr_half = 3;
            for (int b = 0; b < 16; b++) {
              uint64_t v;
              if (fmt16) {
                v = rand_color(unit_range);
                slot[j.cslot][addr][b] = v;
              } else {
                v = rng();
                slot[j.cslot][2 * addr][b] = v & 0xffffffffull;
                slot[j.cslot][2 * addr + 1][b] = v >> 32;
              }
              put(dut->rs_bl_wr_data, 64 * b, 64, v);
            }
            if (++j.index == words()) j.phase = 2;
          }
        } else if (j.phase == 2) {
          tile_prepared++;
          jobs.pop_front();
        } else if (j.phase == 3) {
          if (j.index < words() && rnd(3) != 0) {
            dut->rs_bl_rd_valid = 1;
            dut->rs_bl_rd_cslot = j.cslot;
            dut->rs_bl_rd_addr = j.index;
            rd_pending_addr = j.index;
            rd_pending_slot = j.cslot;
            j.index++;
          }
        }
      }

      half_low();

      // Sample outputs
      bool fire = dut->or_rt_valid && dut->bl_rt_ready && dut->zs_rt_ready;
      held = dut->or_rt_valid && !fire;
      bool done = dut->bl_rs_done_valid;
      int done_slot = dut->bl_rs_done_cslot;
      bool parked_now = dut->rootp->qm_blend__DOT__park_push;
      bool withdrawn_now = dut->rootp->qm_blend__DOT__withdraw;
      bool withdraw_due = watch.passing && expect_withdraw(watch.passing_quad);
      checks++;
      if (withdrawn_now != withdraw_due)
        error("withdrawal", watch.passing_quad.where, watch.passing_quad.tag, withdrawn_now, withdraw_due);
      check_write(dut->bl_obs_write_valid, dut->bl_obs_write_tag);
      check_done(done, done_slot);
      if (dut->bl_ax_discard_err) disc_errs++;
      if (parked_now && !(fire && stream.front().end)) parked++;
      if (dut->rootp->qm_blend__DOT__park_count_q == 4) park_full++;
      static int last_rd_addr = -1, last_rd_slot = -1;
      if (last_rd_addr >= 0) {
        for (int b = 0; b < 16; b++) {
          uint64_t got = get(dut->bl_rs_rd_data, 64 * b, 64);
          uint64_t exp = model_word(last_rd_slot, last_rd_addr, b);
          checks++;
          if (got != exp) error("slot word", last_rd_addr, b, got, exp);
        }
      }
      last_rd_addr = dut->rs_bl_rd_valid ? rd_pending_addr : -1;
      last_rd_slot = rd_pending_slot;

      // The withdrawn quad leaves s1 for the buffer, ahead of a quad parked
      // in this cycle
      bool passing_next = false;
      WriteDue passing_next_quad;
      if (withdraw_due) {
        watch.due.erase(watch.passing_quad.handshake + WRITE_LAT);
        watch.withdrawn++;
      }
      if (fire && !stream.front().end) {
        const Quad& q = stream.front();
        bool bad = q.discard && !states[q.state].discard;
        WriteDue w = {q.tag, cycle_count, parked_now, fmt16, q.cslot * 256 + q.qpos,
                      kept_samples(q), q.late, bad, q.late_tested, false};
        bool passed = false;
        checks++;
        if (parked_now != expect_park(w, passed))
          error("interlock", q.qpos, q.tag, parked_now, !parked_now);
        if (withdraw_due) {
          WriteDue d = watch.passing_quad;
          d.parked = true;
          watch.parked.push_back(d);
        }
        if (parked_now) {
          watch.parked.push_back(w);
        } else {
          if (passed) {
            passing_next = true;
            passing_next_quad = w;
            watch.passed_pending++;
          }
          enter_s1(w, true);
          expect_write(cycle_count + WRITE_LAT, w);
          watch.quads[fmt16]++;
          if (fired_last) watch.back_to_back[fmt16]++;
          if (q.discard) watch.discarding[fmt16]++;
          if (q.late_tested) watch.late_tested[fmt16]++;
          if (q.late_tested && q.late == 0) watch.late_failed[fmt16]++;
        }
      } else if (fire) {
        // A tile end parks behind a parked quad or a quad passing in s1
        const Quad& q = stream.front();
        bool park_due = !watch.parked.empty() || watch.passing;
        checks++;
        if (parked_now != park_due) error("tile end park", q.ctx, q.cslot, parked_now, park_due);
        if (withdraw_due) {
          WriteDue d = watch.passing_quad;
          d.parked = true;
          watch.parked.push_back(d);
        }
        watch.ends++;
        if (parked_now) {
          WriteDue e = {-1, cycle_count, true, fmt16, -1 - q.cslot, 0, 0, false, false, true};
          watch.parked.push_back(e);
          watch.ends_parked++;
        } else {
          expect_done(cycle_count + WRITE_LAT, q.cslot);
        }
      } else if (withdraw_due) {
        WriteDue d = watch.passing_quad;
        d.parked = true;
        watch.parked.push_back(d);
      }
      if (withdraw_due) {
        for (Entry& e : watch.entered)
          if (e.cycle == watch.passing_quad.handshake) e.keep = 0;
      }

      // A replay leaves the buffer head, and a quad parked in its cycle was
      // checked against the head still in place
      if (dut->rootp->qm_blend__DOT__replay_go) {
        if (watch.parked.empty()) {
          error("replay with nothing parked", 0, 0, 0, 0);
        } else if (watch.parked.front().end) {
          expect_done(cycle_count + WRITE_LAT, -1 - watch.parked.front().where);
          watch.parked.pop_front();
        } else {
          expect_write(cycle_count + WRITE_LAT, watch.parked.front());
          enter_s1(watch.parked.front(), false);
          watch.parked.pop_front();
          watch.replays++;
        }
      }
      watch.passing = passing_next;
      watch.passing_quad = passing_next_quad;
      fired_last = fire;

      half_high();

      if (fire) {
        Quad q = stream.front();
        stream.pop_front();
        if (!q.end) {
          uint16_t pass = q.late;
          late_queue.push_back({cycle_count + LATE_LAT - 1, pass});
          model_quad(q);
        }
      }
      if (done) done_queue.push_back(done_slot);

      // Read back a finished slot, then prepare it for the tile after next
      if (!done_queue.empty() && (jobs.empty() || jobs.front().phase != 3)) {
        int cs = done_queue.front();
        done_queue.pop_front();
        jobs.push_front({cs, 3, 0, false});
      }
      if (!jobs.empty() && jobs.front().phase == 3 && jobs.front().index == words() &&
          last_rd_addr < 0) {
        int cs = jobs.front().cslot;
        jobs.pop_front();
        tiles_checked++;
        jobs.push_back({cs, 0, 0, rnd(2) != 0});
      }
    }
    if (tiles_checked < tiles) {
      printf("ERROR phase %d stalled after %d tiles\n", phase, tiles_checked);
      errors++;
    }
    checks++;
    if (!watch.due.empty() || !watch.parked.empty() || !watch.done_due.empty())
      error("writes outstanding at the end of a phase", phase, 0, watch.due.size() + watch.done_due.size(),
            watch.parked.size());
    // drain
    for (int i = 0; i < 20; i++) {
      idle_inputs();
      half_low();
      half_high();
    }
  }

  // ---------------------------------------------------------------------------
  // Abort with quads in flight
  // ---------------------------------------------------------------------------
  idle_inputs();
  for (int i = 0; i < 2; i++) {
    idle_inputs();
    for (int w = 0; w < 13; w++) dut->or_rt_data[w] = 0;
    put(dut->or_rt_data, RT_QPOS, 8, i);
    put(dut->or_rt_data, RT_MASK, 16, 0xffff);
    dut->or_rt_valid = 1;
    dut->zs_rt_ready = 1;
    half_low();
    half_high();
  }
  idle_inputs();
  dut->ax_abort = 1;
  half_low();
  half_high();
  half_low();
  checks++;
  if (!dut->bl_idle) error("idle after abort", 0, 0, 0, 1);
  half_high();
  idle_inputs();

  checks++;
  if (disc_errs != disc_errs_expected) error("discard errors", 0, 0, disc_errs, disc_errs_expected);

  int covered = 0;
  for (int f = 0; f < 15; f++)
    for (int o = 0; o < 5; o++)
      if (cover[f][o][0] && cover[f][o][1]) covered++;
  printf("blended samples %ld, factor x operation pairs covered in both formats %d of 75\n",
         samples_blended, covered);
  static const char* fmt_name[2] = {"RGBA8", "RGBA16F"};
  for (int f = 1; f >= 0; f--) {
    printf("retire-to-write %s: %ld..%ld cycles over %ld quads not parked (%ld back to back, "
           "%ld with a discard, %ld late-tested, %ld failing every late test)\n",
           fmt_name[f], watch.lat_min[f], watch.lat_max[f], watch.quads[f], watch.back_to_back[f],
           watch.discarding[f], watch.late_tested[f], watch.late_failed[f]);
  }
  printf("parked quads written %d cycles after their replay: %ld\n", WRITE_LAT, watch.replays);
  printf("quads parked at the interlock %ld, cycles with the buffer full %ld\n", parked, park_full);
  printf("quads passing an older one at their position with nothing to write %ld, "
         "with every sample failing the late test %ld, parked with nothing to write %ld\n",
         watch.passed_empty, watch.passed_killed, watch.passed_quiet_parked);
  printf("quads with nothing to write taken at a hazard without parking %ld\n", watch.empty_unparked);
  printf("quads passing one that waits for its late result %ld, withdrawn into the buffer %ld\n",
         watch.passed_pending, watch.withdrawn);
  printf("tile ends %ld, parked behind the buffer %ld\n", watch.ends, watch.ends_parked);
  if (covered < 75) {
    printf("ERROR coverage incomplete\n");
    errors++;
  }
  if (parked == 0 || park_full == 0) {
    printf("ERROR interlock buffer not exercised\n");
    errors++;
  }
  if (watch.passed_empty == 0 || watch.passed_killed == 0) {
    printf("ERROR no quad passed an older one with nothing to write\n");
    errors++;
  }
  if (watch.passed_quiet_parked == 0 || watch.empty_unparked == 0) {
    printf("ERROR no quad passed a parked one with nothing to write, or no quad with nothing to write "
           "met a hazard\n");
    errors++;
  }
  if (watch.ends_parked == 0 || watch.ends_parked == watch.ends) {
    printf("ERROR tile ends not seen both parked and entering s1 from the retire port\n");
    errors++;
  }
  if (watch.passed_pending <= watch.withdrawn || watch.withdrawn == 0) {
    printf("ERROR quads passing one that waits for its late result not seen both kept and withdrawn\n");
    errors++;
  }
  for (int f = 0; f < 2; f++) {
    if (watch.lat_min[f] != WRITE_LAT || watch.lat_max[f] != WRITE_LAT) {
      printf("ERROR %s retire-to-write not %d cycles\n", fmt_name[f], WRITE_LAT);
      errors++;
    }
  }
  if (watch.back_to_back[1] == 0 || watch.discarding[1] == 0 || watch.late_failed[1] == 0) {
    printf("ERROR RGBA16F write timing not exercised with back-to-back, discarding and "
           "late-failing quads\n");
    errors++;
  }
  idle_after_reset();
  delete dut;
  if (errors) {
    printf("FAIL qm_blend: %ld errors in %ld checks\n", errors, checks);
    return 1;
  }
  printf("PASS qm_blend: %ld checks\n", checks);
  return 0;
}
