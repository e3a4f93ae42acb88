// =============================================================================
// zs_tb.cpp : qm_zs unit test against a sequential depth and stencil model
// =============================================================================
#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vqm_zs.h"
#include "zs_ref.h"

using namespace zsref;

static const int ST_STATE = 53, ST_FRONT = 61, ST_STAMP = 70, ST_MASK = 76, ST_DEPTH = 140;
static const int ZQ_QPOS = 70, ZQ_MASK = 78, ZQ_LATE = 94;
static const int RT_KIND = 0, RT_TAG = 3, RT_CTX = 11, RT_QPOS = 14, RT_STATE = 22, RT_FRONT = 30,
                 RT_LATE = 31, RT_MASK = 32, RT_DISCARD = 48, RT_DEPTH = 308;
static const int KIND_TRI = 0, KIND_TILE_START = 1, KIND_TILE_END = 2;
static const int LATE_LAT = 3;
static const uint32_t ZMAXV = (1u << 24) - 1;
enum { ZSOP_CLEAR = 0, ZSOP_WRITE = 1, ZSOP_READ = 2 };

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

// One quad of an input stamp
struct Quad {
  int index = 0;  // input order
  int ctx = 0, qpos = 0, state = 0;
  bool front = false;
  uint16_t cov = 0, pass = 0;
  bool must_late = false;
  uint32_t sdepth[4] = {0, 0, 0, 0};
  int discard = 0;
  bool emitted = false, late = false;
  int tag = -1;
  uint64_t ret_cycle = 0;
};

struct Input {
  int kind = KIND_TRI;
  int ctx = 0, stamp = 0, state = 0, flags = 0;
  bool front = false;
  uint32_t seq = 0;
  uint64_t mask = 0;
  uint32_t depth[64];
};

struct Tb {
  Vqm_zs* dut;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  long checks = 0;
  int errors = 0;
  State states[256];
  uint32_t clear_word = 0;
  uint32_t mem[4][64][64];  // model: context, stamp, sample in mask order

  std::deque<Input> to_send;
  bool in_valid = false;
  int input_index = 0, last_out_index = -1;
  std::map<std::pair<uint32_t, int>, Quad> quads;  // (seq, quad in stamp)
  std::vector<std::pair<uint32_t, int>> tag_owner;
  std::vector<int> free_tags;
  std::map<int, std::deque<std::pair<uint32_t, int>>> position_chain;  // (ctx, qpos)
  std::map<uint64_t, uint16_t> late_expect;
  struct Report {
    int ctx, blk;
    uint32_t lo, hi;
  };
  std::deque<Report> reports;
  std::deque<int> kinds_sent;

  // Resolve command stream
  struct Cmd {
    int op, ctx, stamp;
    uint32_t data[64];
  };
  std::deque<Cmd> cmds;
  std::deque<std::vector<uint32_t>> read_expect;
  bool cmd_valid = false;

  int valid_pct = 90, or_ready_pct = 90, bl_ready_pct = 90, rdata_ready_pct = 80;
  long quads_out = 0, late_out = 0, retired = 0, narrows = 0, conflicts = 0, stamps_in = 0;
  long held_banks = 0, ready_probes = 0;
  uint64_t rt_fire_cycle = 0;

  void fail(const char* msg) {
    if (errors < 20) printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, msg);
    errors++;
  }

  // ---------------------------------------------------------------------------
  // Sequential model
  // ---------------------------------------------------------------------------
  void model_stamp(const Input& in, int index) {
    const State& st = states[in.state];
    int sx = in.stamp % 8, sy = in.stamp / 8;
    for (int q = 0; q < 4; q++) {
      uint16_t cov = (in.mask >> (16 * q)) & 0xffff;
      if (!cov) continue;
      Quad qd;
      qd.index = index;
      qd.ctx = in.ctx;
      qd.qpos = ((2 * sy + q / 2) << 4) | (2 * sx + q % 2);
      qd.state = in.state;
      qd.front = in.front;
      qd.cov = cov;
      qd.must_late = st.discard || st.zout;
      for (int p = 0; p < 4; p++) {
        qd.sdepth[p] = (rng() % 4) ? in.depth[16 * q + 4 * p] : (uint32_t)(rng() % (ZMAXV + 1));
      }
      qd.discard = (st.discard || rng() % 16 == 0) ? (int)(rng() % 16) : 0;
      uint16_t pass = 0;
      for (int i = 0; i < 16; i++) {
        if (!(cov >> i & 1)) continue;
        if (st.discard && (qd.discard >> (i / 4) & 1)) continue;
        uint32_t z = st.zout ? qd.sdepth[i / 4] : in.depth[16 * q + i];
        uint32_t& w = mem[in.ctx][in.stamp][16 * q + i];
        uint32_t dz = w & ZMAXV;
        uint8_t ds = w >> 24;
        if (test_sample(st, in.front, z, dz, ds)) pass |= 1 << i;
        w = ((uint32_t)ds << 24) | dz;
      }
      qd.pass = pass;
      quads[{in.seq, q}] = qd;
    }
    int blk = 4 * (sy / 2) + sx / 2;
    Report r{in.ctx, blk, ZMAXV, 0};
    for (int s = 0; s < 64; s++) {
      if (4 * ((s / 8) / 2) + (s % 8) / 2 != blk) continue;
      for (int i = 0; i < 64; i++) {
        uint32_t z = mem[in.ctx][s][i] & ZMAXV;
        r.lo = std::min(r.lo, z);
        r.hi = std::max(r.hi, z);
      }
    }
    reports.push_back(r);
  }

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  void drive_input(const Input& in) {
    for (int i = 0; i < 53; i++) dut->ra_zs_data[i] = 0;
    wset(dut->ra_zs_data, 0, 3, in.kind);
    wset(dut->ra_zs_data, 3, 2, in.ctx);
    wset(dut->ra_zs_data, 21, 32, in.seq);
    wset(dut->ra_zs_data, ST_STATE, 8, in.state);
    wset(dut->ra_zs_data, ST_FRONT, 1, in.front);
    wset(dut->ra_zs_data, 62, 8, in.flags);
    wset(dut->ra_zs_data, ST_STAMP, 6, in.stamp);
    wset(dut->ra_zs_data, ST_MASK, 64, in.mask);
    for (int i = 0; i < 64; i++) wset(dut->ra_zs_data, ST_DEPTH + 24 * i, 24, in.depth[i]);
  }

  void drive_cmd(const Cmd& c) {
    dut->rs_zs_cmd_op = c.op;
    dut->rs_zs_cmd_ctx = c.ctx;
    dut->rs_zs_cmd_stamp = c.stamp;
    for (int i = 0; i < 64; i++) dut->rs_zs_cmd_wdata[i] = c.data[i];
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

  // Retire candidate: returned and first of its position
  bool rt_valid = false;
  std::pair<uint32_t, int> rt_key;

  void pick_retire() {
    if (rt_valid) return;
    std::vector<std::pair<uint32_t, int>> cand;
    for (auto& kv : position_chain) {
      if (kv.second.empty()) continue;
      Quad& q = quads[kv.second.front()];
      if (q.ret_cycle <= cycle) cand.push_back(kv.second.front());
    }
    if (cand.empty()) return;
    rt_key = cand[rng() % cand.size()];
    Quad& q = quads[rt_key];
    for (int i = 0; i < 13; i++) dut->or_rt_data[i] = (uint32_t)rng();
    wset(dut->or_rt_data, RT_KIND, 3, KIND_TRI);
    wset(dut->or_rt_data, RT_TAG, 8, q.tag);
    wset(dut->or_rt_data, RT_CTX, 2, q.ctx);
    wset(dut->or_rt_data, RT_QPOS, 8, q.qpos);
    wset(dut->or_rt_data, RT_STATE, 8, q.state);
    wset(dut->or_rt_data, RT_FRONT, 1, q.front);
    wset(dut->or_rt_data, RT_LATE, 1, q.late);
    wset(dut->or_rt_data, RT_MASK, 16, q.late ? q.cov : q.pass);
    wset(dut->or_rt_data, RT_DISCARD, 4, q.discard);
    for (int p = 0; p < 4; p++) wset(dut->or_rt_data, RT_DEPTH + 24 * p, 24, q.sdepth[p]);
    rt_valid = true;
  }

  // ---------------------------------------------------------------------------
  // Checks on outputs
  // ---------------------------------------------------------------------------
  void take_quad() {
    char buf[200];
    int kind = (int)wget(dut->zs_or_data, 0, 3);
    if (kind != KIND_TRI) {
      checks++;
      if (kinds_sent.empty() || kinds_sent.front() != kind) fail("token out of order");
      if (!kinds_sent.empty()) kinds_sent.pop_front();
      return;
    }
    uint32_t seq = (uint32_t)wget(dut->zs_or_data, 21, 32);
    int qpos = (int)wget(dut->zs_or_data, ZQ_QPOS, 8);
    int q = 2 * ((qpos >> 4) & 1) + (qpos & 1);
    uint16_t mask = (uint16_t)wget(dut->zs_or_data, ZQ_MASK, 16);
    bool late = wget(dut->zs_or_data, ZQ_LATE, 1);
    auto it = quads.find({seq, q});
    checks++;
    if (it == quads.end()) {
      snprintf(buf, sizeof buf, "unknown quad seq %u qpos %02x", seq, qpos);
      fail(buf);
      return;
    }
    Quad& qd = it->second;
    if (qd.emitted || qd.qpos != qpos) fail("quad repeated or misplaced");
    if (qd.index < last_out_index) fail("quad out of input order");
    last_out_index = qd.index;
    qd.emitted = true;
    qd.late = late;
    int pkey = (qd.ctx << 8) | qpos;
    bool pending_late = false;
    for (auto& k : position_chain[pkey])
      if (quads[k].late) pending_late = true;
    if (qd.must_late && !late) fail("discarding or depth-writing quad tested early");
    if (!late && pending_late) fail("early quad behind a pending late quad");
    if (late && mask != qd.cov) fail("late quad mask is not its coverage");
    if (!late && mask != qd.pass) {
      snprintf(buf, sizeof buf, "seq %u qpos %02x early mask %04x expected %04x", seq, qpos, mask,
               qd.pass);
      fail(buf);
    }
    int tag = free_tags.back();
    free_tags.pop_back();
    qd.tag = tag;
    tag_owner[tag] = {seq, q};
    qd.ret_cycle = cycle + 3 + rng() % 40;
    position_chain[pkey].push_back({seq, q});
    quads_out++;
    if (late) late_out++;
  }

  void retire_fired() {
    Quad& q = quads[rt_key];
    int pkey = (q.ctx << 8) | q.qpos;
    position_chain[pkey].pop_front();
    late_expect[cycle + LATE_LAT] = q.late ? q.pass : 0xffff;
    free_tags.push_back(q.tag);
    retired++;
    rt_valid = false;
  }

  void check_late_out() {
    auto it = late_expect.find(cycle);
    bool want = it != late_expect.end();
    checks++;
    if (want != (bool)dut->zs_bl_late_valid) {
      fail("late result not exactly QM_LATE_LAT after retire");
    } else if (want && dut->zs_bl_late_pass != it->second) {
      char buf[200];
      snprintf(buf, sizeof buf, "late pass %04x expected %04x", dut->zs_bl_late_pass, it->second);
      fail(buf);
    }
    if (want) late_expect.erase(it);
  }

  void check_report() {
    if (!dut->zs_ra_hiz_valid) return;
    checks++;
    if (reports.empty()) {
      fail("HiZ report without a stamp");
      return;
    }
    Report r = reports.front();
    reports.pop_front();
    if ((int)dut->zs_ra_hiz_ctx != r.ctx || (int)dut->zs_ra_hiz_blk != r.blk)
      fail("HiZ report for the wrong block");
    if (dut->zs_ra_hiz_narrow) {
      narrows++;
      if (dut->zs_ra_hiz_min > r.lo || dut->zs_ra_hiz_max < r.hi) {
        char buf[200];
        snprintf(buf, sizeof buf, "HiZ narrowing [%06x,%06x] misses [%06x,%06x]",
                 dut->zs_ra_hiz_min, dut->zs_ra_hiz_max, r.lo, r.hi);
        fail(buf);
      }
    }
  }

  void take_rdata() {
    checks++;
    if (read_expect.empty()) {
      fail("read data without a read");
      return;
    }
    std::vector<uint32_t> e = read_expect.front();
    read_expect.pop_front();
    for (int i = 0; i < 64; i++) {
      if (dut->zs_rs_rdata_data[i] != e[i]) {
        char buf[200];
        snprintf(buf, sizeof buf, "read sample %d %08x expected %08x", i, dut->zs_rs_rdata_data[i],
                 e[i]);
        fail(buf);
        break;
      }
    }
  }

  void cmd_fired() {
    Cmd& c = cmds.front();
    if (c.op == ZSOP_CLEAR) {
      for (int s = 0; s < 64; s++)
        for (int i = 0; i < 64; i++) mem[c.ctx][s][i] = clear_word;
    } else if (c.op == ZSOP_WRITE) {
      for (int i = 0; i < 64; i++) mem[c.ctx][c.stamp][i] = c.data[i];
    } else {
      read_expect.push_back(std::vector<uint32_t>(mem[c.ctx][c.stamp], mem[c.ctx][c.stamp] + 64));
    }
    cmds.pop_front();
    cmd_valid = false;
  }

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  void tick() {
    dut->clk = 0;
    dut->eval();
    if (!in_valid && !to_send.empty() && (int)(rng() % 100) < valid_pct) {
      drive_input(to_send.front());
      in_valid = true;
    }
    dut->ra_zs_valid = in_valid;
    if (!cmd_valid && !cmds.empty() && rng() % 2) {
      drive_cmd(cmds.front());
      cmd_valid = true;
    }
    dut->rs_zs_cmd_valid = cmd_valid;
    dut->zs_or_ready = (int)(rng() % 100) < or_ready_pct && !free_tags.empty();
    dut->or_zs_tag = free_tags.empty() ? 0 : free_tags.back();
    pick_retire();
    dut->or_rt_valid = rt_valid;
    dut->bl_rt_ready = (int)(rng() % 100) < bl_ready_pct;
    dut->zs_rs_rdata_ready = (int)(rng() % 100) < rdata_ready_pct;
    dut->eval();
    probe_readies();

    bool in_fire = dut->ra_zs_valid && dut->ra_zs_ready;
    bool or_fire = dut->zs_or_valid && dut->zs_or_ready;
    bool rt_fire = dut->or_rt_valid && dut->zs_rt_ready && dut->bl_rt_ready;
    bool cmd_fire = dut->rs_zs_cmd_valid && dut->rs_zs_cmd_ready;
    bool rd_fire = dut->zs_rs_rdata_valid && dut->zs_rs_rdata_ready;
    if (dut->ra_zs_valid && !dut->ra_zs_ready && rt_fire) conflicts++;
    if (dut->ra_zs_valid && !dut->ra_zs_ready && dut->or_rt_valid && !dut->bl_rt_ready) held_banks++;
    check_late_out();
    check_report();
    if (or_fire) take_quad();
    if (rd_fire) take_rdata();
    if (rt_fire) retire_fired();
    if (cmd_fire) cmd_fired();
    if (in_fire) {
      Input& in = to_send.front();
      if (in.kind == KIND_TRI) {
        model_stamp(in, input_index);
        stamps_in++;
      } else {
        kinds_sent.push_back(in.kind);
      }
      input_index++;
      to_send.pop_front();
      in_valid = false;
    }
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  // No ready input reaches an input ready in the same cycle: flip each ready
  // input and compare the three input readies
  void probe_readies() {
    uint8_t* inputs[3] = {&dut->bl_rt_ready, &dut->zs_or_ready, &dut->zs_rs_rdata_ready};
    const char* names[3] = {"bl_rt_ready", "zs_or_ready", "zs_rs_rdata_ready"};
    int before[3] = {dut->ra_zs_ready, dut->zs_rt_ready, dut->rs_zs_cmd_ready};
    for (int k = 0; k < 3; k++) {
      *inputs[k] ^= 1;
      dut->eval();
      int after[3] = {dut->ra_zs_ready, dut->zs_rt_ready, dut->rs_zs_cmd_ready};
      *inputs[k] ^= 1;
      dut->eval();
      checks++;
      ready_probes++;
      if (after[0] != before[0] || after[1] != before[1] || after[2] != before[2]) {
        char buf[96];
        snprintf(buf, sizeof buf, "%s reaches an input ready", names[k]);
        fail(buf);
      }
    }
  }

  bool busy() {
    if (!to_send.empty() || in_valid || !cmds.empty() || cmd_valid || rt_valid) return true;
    if (!read_expect.empty() || !late_expect.empty()) return true;
    for (auto& kv : position_chain)
      if (!kv.second.empty()) return true;
    return !dut->zs_idle;
  }

  void drain() {
    int guard = 0;
    while (busy() && guard < 400000) {
      tick();
      guard++;
    }
    for (int i = 0; i < 12; i++) tick();
    if (guard >= 400000) fail("drain timeout");
  }

  // Every quad that passed, or had to go late, must have left
  void check_quads() {
    for (auto& kv : quads) {
      Quad& q = kv.second;
      checks++;
      if (!q.emitted && (q.must_late || q.pass)) {
        char buf[200];
        snprintf(buf, sizeof buf, "quad seq %u qpos %02x never sent", kv.first.first, q.qpos);
        fail(buf);
        break;
      }
    }
    quads.clear();
  }

  void read_all() {
    for (int c = 0; c < 4; c++)
      for (int s = 0; s < 64; s++) {
        Cmd cmd;
        cmd.op = ZSOP_READ;
        cmd.ctx = c;
        cmd.stamp = s;
        cmds.push_back(cmd);
      }
    drain();
  }
};

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
static uint32_t seq_next = 1;

static void stamp_input(Tb& tb, Input& in, int ctx, int stamp, int state, int quad_mode) {
  in.kind = KIND_TRI;
  in.ctx = ctx;
  in.stamp = stamp;
  in.state = state;
  in.front = tb.rng() % 2;
  in.seq = seq_next++;
  in.flags = tb.rng() % 256;
  do {
    in.mask = tb.rng() & tb.rng();
    if (quad_mode >= 0) in.mask &= 0xffffULL << (16 * quad_mode);
  } while (!in.mask);
  uint32_t base = (uint32_t)(tb.rng() % 16) << 20;
  for (int i = 0; i < 64; i++)
    in.depth[i] = (tb.rng() % 4) ? base + (uint32_t)(tb.rng() % 4) : (uint32_t)(tb.rng() % 16) << 20;
}

static void random_states(Tb& tb, int late_pct) {
  for (int i = 0; i < 64; i++) {
    State st;
    st.ztest = tb.rng() % 8 != 0;
    st.zfunc = tb.rng() % 8;
    st.zwrite = tb.rng() % 4 != 0;
    st.sten = tb.rng() % 2;
    st.front = random_face(tb.rng, false);
    st.back = random_face(tb.rng, false);
    bool late = (int)(tb.rng() % 100) < late_pct;
    st.discard = late && tb.rng() % 2;
    st.zout = late && !st.discard ? true : (late && tb.rng() % 2);
    tb.states[i] = st;
    tb.broadcast_state(i);
  }
}

static void reset(Tb& tb) {
  Vqm_zs* d = tb.dut;
  d->rst_n = 0;
  d->ax_abort = 0;
  d->ra_zs_valid = 0;
  d->zs_or_ready = 0;
  d->or_rt_valid = 0;
  d->bl_rt_ready = 0;
  d->rs_zs_cmd_valid = 0;
  d->zs_rs_rdata_ready = 0;
  d->ax_st_valid = 0;
  d->ax_cfg_clear_depth = tb.clear_word & ZMAXV;
  d->ax_cfg_clear_stencil = tb.clear_word >> 24;
  for (int i = 0; i < 4; i++) {
    d->clk = 0;
    d->eval();
    d->clk = 1;
    d->eval();
  }
  d->rst_n = 1;
  for (int i = 0; i < 2; i++) tb.tick();
}

static void clear_all(Tb& tb) {
  for (int c = 0; c < 4; c++) {
    Tb::Cmd cmd;
    cmd.op = ZSOP_CLEAR;
    cmd.ctx = c;
    cmd.stamp = 0;
    tb.cmds.push_back(cmd);
  }
  // Loads of a few stamps
  for (int n = 0; n < 24; n++) {
    Tb::Cmd cmd;
    cmd.op = ZSOP_WRITE;
    cmd.ctx = tb.rng() % 4;
    cmd.stamp = tb.rng() % 64;
    for (int i = 0; i < 64; i++)
      cmd.data[i] = ((uint32_t)(tb.rng() % 256) << 24) | ((uint32_t)(tb.rng() % 16) << 20);
    tb.cmds.push_back(cmd);
  }
  tb.drain();
}

// Random stamps over few addresses, so neighbours hit forwarding
static void traffic(Tb& tb, int stamps, int addresses, int bank, bool single_quad) {
  std::vector<int> addr;
  for (int i = 0; i < addresses; i++) {
    int s = tb.rng() % 64;
    if (bank >= 0) s = (s & ~9) | ((bank & 2) ? 8 : 0) | (bank & 1);
    addr.push_back(s);
  }
  for (int n = 0; n < stamps; n++) {
    if (tb.rng() % 40 == 0) {
      Input t;
      t.kind = (tb.rng() % 2) ? KIND_TILE_START : KIND_TILE_END;
      t.ctx = tb.rng() % 3;
      t.seq = seq_next;
      tb.to_send.push_back(t);
    }
    Input in;
    stamp_input(tb, in, tb.rng() % 3, addr[tb.rng() % addr.size()], tb.rng() % 64,
                single_quad ? (int)(tb.rng() % 4) : -1);
    tb.to_send.push_back(in);
  }
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = atoi(argv[i] + 6);
  Tb tb;
  tb.rng.seed(seed);
  tb.clear_word = ((uint32_t)(tb.rng() % 256) << 24) | (uint32_t)(tb.rng() % (ZMAXV + 1));
  tb.dut = new Vqm_zs;
  tb.tag_owner.resize(256);
  for (int i = 255; i >= 0; i--) tb.free_tags.push_back(i);
  reset(tb);

  // Clear, load, read back a cleared stamp
  clear_all(tb);
  tb.read_all();
  printf("clear, write and read commands: %ld checks\n", tb.checks);

  // Mixed early and late traffic over few addresses
  random_states(tb, 30);
  traffic(tb, 3000, 6, -1, false);
  tb.drain();
  tb.check_quads();
  printf("mixed traffic: quads %ld, late %ld, retired %ld, narrowing reports %ld\n", tb.quads_out,
         tb.late_out, tb.retired, tb.narrows);

  // One position hammered, back-to-back quads at one address
  traffic(tb, 1500, 1, -1, false);
  tb.drain();
  tb.check_quads();

  // Early and late traffic on one bank, with a resolve stream on context 3
  random_states(tb, 40);
  long c0 = tb.conflicts, h0 = tb.held_banks;
  traffic(tb, 3000, 8, 0, false);
  for (int n = 0; n < 40; n++) {
    Tb::Cmd cmd;
    cmd.op = (tb.rng() % 2) ? ZSOP_READ : ZSOP_WRITE;
    cmd.ctx = 3;
    cmd.stamp = tb.rng() % 64;
    for (int i = 0; i < 64; i++) cmd.data[i] = (uint32_t)tb.rng();
    tb.cmds.push_back(cmd);
  }
  tb.drain();
  tb.check_quads();
  printf("one bank: input stall cycles beside a retire %ld, beside a retire qm_blend held %ld\n",
         tb.conflicts - c0, tb.held_banks - h0);

  // Early-only stamp rate with one quad per stamp and no backpressure
  for (int i = 0; i < 64; i++) {
    tb.states[i].discard = tb.states[i].zout = false;
    tb.broadcast_state(i);
  }
  tb.drain();
  tb.valid_pct = 100;
  tb.or_ready_pct = 100;
  tb.bl_ready_pct = 100;
  traffic(tb, 2000, 64, -1, true);
  uint64_t t0 = tb.cycle;
  long s0 = tb.stamps_in;
  while (!tb.to_send.empty()) tb.tick();
  double rate = (double)(tb.stamps_in - s0) / (double)(tb.cycle - t0);
  tb.drain();
  tb.check_quads();
  printf("early test rate: %.3f stamps per clock\n", rate);
  tb.checks++;
  if (rate < 0.9) tb.fail("early test below one stamp per clock");

  // Abort in mid-traffic, then a clean run
  tb.valid_pct = 90;
  tb.or_ready_pct = 70;
  random_states(tb, 30);
  traffic(tb, 400, 8, -1, false);
  for (int i = 0; i < 150; i++) tb.tick();
  tb.dut->ax_abort = 1;
  tb.to_send.clear();
  tb.cmds.clear();
  tb.quads.clear();
  tb.position_chain.clear();
  tb.late_expect.clear();
  tb.reports.clear();
  tb.read_expect.clear();
  tb.kinds_sent.clear();
  tb.in_valid = false;
  tb.rt_valid = false;
  tb.cmd_valid = false;
  tb.last_out_index = -1;
  for (int i = 0; i < 6; i++) tb.tick();
  tb.checks++;
  if (!tb.dut->zs_idle) tb.fail("not idle during abort");
  tb.dut->ax_abort = 0;
  tb.quads.clear();
  tb.free_tags.clear();
  for (int i = 255; i >= 0; i--) tb.free_tags.push_back(i);
  tb.tick();
  clear_all(tb);
  traffic(tb, 1000, 6, -1, false);
  tb.drain();
  tb.check_quads();
  printf("abort in mid-traffic, then %ld checks\n", tb.checks);

  // Reset in mid-traffic, then an access in the first cycle after it
  traffic(tb, 400, 8, -1, false);
  for (int i = 0; i < 120; i++) tb.tick();
  tb.dut->rst_n = 0;
  tb.to_send.clear();
  tb.cmds.clear();
  tb.quads.clear();
  tb.position_chain.clear();
  tb.late_expect.clear();
  tb.reports.clear();
  tb.read_expect.clear();
  tb.kinds_sent.clear();
  tb.in_valid = false;
  tb.rt_valid = false;
  tb.cmd_valid = false;
  tb.last_out_index = -1;
  for (int i = 0; i < 3; i++) tb.tick();
  tb.checks++;
  if (tb.dut->ra_zs_ready || tb.dut->zs_rt_ready || tb.dut->rs_zs_cmd_ready)
    tb.fail("ready during reset");
  tb.dut->rst_n = 1;
  tb.free_tags.clear();
  for (int i = 255; i >= 0; i--) tb.free_tags.push_back(i);
  for (int i = 0; i < 64; i++) tb.broadcast_state(i);
  clear_all(tb);
  traffic(tb, 1000, 6, -1, false);
  tb.drain();
  tb.check_quads();
  printf("reset in mid-traffic, then %ld checks\n", tb.checks);

  tb.read_all();
  tb.dut->final();
  delete tb.dut;
  if (tb.errors) {
    printf("FAIL qm_zs: %d errors in %ld checks\n", tb.errors, tb.checks);
    return 1;
  }
  printf("ready independence probes: %ld\n", tb.ready_probes);
  printf("PASS qm_zs: %ld checks\n", tb.checks);
  return 0;
}
