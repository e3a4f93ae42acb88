// =============================================================================
// tb_ts_phase.cpp : sideband protocol of four phase controllers
// =============================================================================

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vts_phase_tb.h"

static std::mt19937_64 rng;
static uint64_t urand(uint64_t lo, uint64_t hi) { return lo + rng() % (hi - lo + 1); }

static Vts_phase_tb *dut;
static uint64_t cycle_no = 0;
static long checks = 0;
static int errors = 0;

#define CHECK(cond, ...)                                      \
  do {                                                        \
    checks++;                                                 \
    if (!(cond)) {                                            \
      errors++;                                               \
      if (errors < 20) {                                      \
        printf("ERROR cycle %lu: ", (unsigned long)cycle_no); \
        printf(__VA_ARGS__);                                  \
        printf("\n");                                         \
      }                                                       \
    }                                                         \
  } while (0)

enum { PH_IDLE = 0, PH_BIN = 1, PH_BIN_BAR = 2, PH_RENDER = 3, PH_REND_BAR = 4 };

static uint32_t get32(const uint32_t *w, int i) { return w[i]; }
static void set32(uint32_t *w, int i, uint32_t v) { w[i] = v; }
static int bit(uint32_t v, int i) { return (v >> i) & 1; }

// -----------------------------------------------------------------------------
// Geometry and binning stub of one instance
// -----------------------------------------------------------------------------
struct Item {
  uint32_t seq;
  bool marker;
};

enum Mode { M_OFF, M_BIN, M_FLUSH, M_WAIT };

struct Inst {
  std::vector<Item> stream;
  size_t next = 0;
  bool ended = false;
  uint32_t cutp = 0, last_marker = 0;
  Mode mode = M_OFF;
  uint64_t flush_due = 0;
  int freeze_age = 0;
  std::vector<uint32_t> binned;
  uint64_t used = 0, wm = 0;
  uint64_t drop_due = 0;
  bool releasing = false;
  uint64_t render_due = 0;
  bool rendering = false;
  bool force_stop = false;
  uint32_t winp() const {
    uint32_t w = std::max(cutp, last_marker);
    if (next < stream.size()) w = std::max(w, stream[next].seq);
    return w;
  }
};

struct Scenario {
  const char *name;
  int insts;
  uint32_t window;
  int total;
  double weight[4];
  uint64_t wm_lo, wm_hi;
  int short_inst;     // this instance's stream ends early, or -1
  bool all_at_once;   // every instance reaches the watermark in the same cycle
  bool late_stop;     // a stop after the short instance waits at its final barrier
  int start_skew;     // job starts spread over this many cycles
  bool abort_first;   // abort one instance in mid-binning, then run the job again
  int min_partials = 0;
  bool stop_on_resume = false;  // instance 0 asks for a stop in the first cycle it may
};

static void tick() {
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();
  cycle_no++;
}

static void make_streams(const Scenario &s, std::vector<Inst> &in) {
  std::discrete_distribution<int> pick(s.weight, s.weight + s.insts);
  uint32_t base = urand(0, 50);
  std::vector<uint32_t> last(s.insts, base);
  uint32_t g = base;
  for (int n = 0; n < s.total; n++) {
    g += urand(1, 2);
    int i = pick(rng);
    if (s.short_inst == i && n > s.total / 8) i = (i + 1) % s.insts;
    // markers when a stream skips far ahead
    for (int k = 0; k < s.insts; k++) {
      if (k != i && g - last[k] > s.window / 2 && urand(0, 1)) {
        in[k].stream.push_back({g, true});
        last[k] = g;
      }
    }
    in[i].stream.push_back({g, false});
    last[i] = g;
  }
  for (int k = 0; k < s.insts; k++) {
    // the frame ends with a marker or with the last triangle
    if (urand(0, 1) || in[k].stream.empty()) in[k].stream.push_back({g + 1, true});
  }
}

static void run(const Scenario &s) {
  std::vector<Inst> in(4);
  make_streams(s, in);
  std::vector<uint32_t> all_tris[4];
  for (int k = 0; k < s.insts; k++)
    for (auto &it : in[k].stream)
      if (!it.marker) all_tris[k].push_back(it.seq);
  for (int k = 0; k < s.insts; k++) in[k].wm = urand(s.wm_lo, s.wm_hi);

  dut->ax_cfg_insts = s.insts;
  dut->ax_cfg_window = s.window;
  uint64_t start_at[4];
  for (int k = 0; k < 4; k++) start_at[k] = cycle_no + 2 + urand(0, s.start_skew);
  uint64_t timeout = cycle_no + 400000;
  int partials = 0, barriers = 0;
  bool done = false;
  bool aborted = !s.abort_first;
  uint64_t abort_at = cycle_no + 300 + urand(0, 200);
  int early_stops = 0;
  uint64_t early_at = ~0ull;
  int abort_phase = 0;
  uint64_t abort_end = 0;
  bool forced = false, late_forced = false;
  uint32_t cur_cut = 0;
  bool cut_seen = false;

  while (!done) {
    if (cycle_no > timeout) {
      CHECK(false, "deadlock in %s: phases %03x", s.name, dut->ts_ax_phase);
      return;
    }
    uint32_t lim[4], cut[4];
    for (int k = 0; k < 4; k++) {
      lim[k] = get32(dut->ts_pi_limit.data(), k);
      cut[k] = get32(dut->ts_pi_cut.data(), k);
    }
    int phase[4];
    for (int k = 0; k < 4; k++) phase[k] = (dut->ts_ax_phase >> (3 * k)) & 7;

    // ---------------- abort in mid-binning, then a fresh job ----------------
    uint32_t abort_in = 0;
    if (!aborted && cycle_no >= abort_at) {
      if (abort_phase == 0) {
        abort_in = 1u << (s.insts - 1);
        abort_phase = 1;
        abort_end = cycle_no + 6;
      } else if (abort_phase == 1) {
        abort_in = 1u << (s.insts - 1);
        if (cycle_no >= abort_end) {
          for (int k = 0; k < s.insts - 1; k++)
            CHECK(bit(dut->ts_ax_abort, k), "instance %d did not follow the abort", k);
          abort_phase = 2;
          abort_end = cycle_no + 10;
        }
      } else {
        abort_in = (1u << s.insts) - 1;
        if (cycle_no >= abort_end) {
          for (int k = 0; k < s.insts; k++) CHECK(phase[k] == PH_IDLE, "not idle after abort");
          aborted = true;
          // the job runs again from the start of every stream
          for (int k = 0; k < 4; k++) {
            std::vector<Item> st = in[k].stream;
            uint64_t wm = in[k].wm;
            in[k] = Inst();
            in[k].stream = st;
            in[k].wm = wm;
            start_at[k] = cycle_no + 2 + urand(0, s.start_skew);
          }
          abort_in = 0;
        }
      }
    }
    dut->ax_abort = abort_in;

    // ---------------- per-instance stubs -----------------------------------
    uint32_t job = 0, frozen = 0, ended = 0, stop = 0, flushed = 0, rdone = 0;
    for (int k = 0; k < s.insts; k++) {
      Inst &I = in[k];
      bool freeze = bit(dut->ts_pi_freeze, k);
      bool cutv = bit(dut->ts_pi_cut_valid, k);
      if (I.mode == M_OFF && cycle_no == start_at[k] && abort_in == 0) {
        job |= 1u << k;
        I.mode = M_BIN;
      }
      if (I.mode == M_BIN) {
        bool take = urand(0, 3) != 0;
        if (cutv) {
          I.freeze_age = 0;
          const Item &it = I.stream[I.next];
          if (it.seq >= cut[k]) {
            I.mode = M_FLUSH;  // CUT_END, the item stays at the input
            I.flush_due = cycle_no + urand(3, 40);
          } else if (take) {
            if (!it.marker) {
              I.binned.push_back(it.seq);
              I.cutp = it.seq + 1;
              I.used++;
            } else {
              I.last_marker = it.seq;
            }
            I.next++;
          }
        } else if (freeze) {
          I.freeze_age++;
        } else if (take) {
          const Item &it = I.stream[I.next];
          if (it.marker) {
            I.last_marker = it.seq;
            I.next++;
          } else if (it.seq < lim[k]) {
            I.binned.push_back(it.seq);
            I.cutp = it.seq + 1;
            I.used++;
            I.next++;
          }
        }
        if (I.mode == M_BIN && I.next == I.stream.size()) {
          I.ended = true;  // FRAME_END
          I.mode = M_FLUSH;
          I.flush_due = cycle_no + urand(3, 40);
        }
      }
      if (I.mode == M_FLUSH && cycle_no >= I.flush_due) {
        flushed |= 1u << k;
        I.mode = M_WAIT;
      }
      bool is_frozen = (I.mode == M_BIN && freeze && I.freeze_age >= 2) || I.mode != M_BIN;
      if (is_frozen) frozen |= 1u << k;
      if (I.ended) ended |= 1u << k;

      // blocks used since the last release
      if (I.releasing && cycle_no >= I.drop_due) {
        I.used = 0;
        I.releasing = false;
        I.force_stop = false;
      }
      if (k == 0 && cycle_no == early_at) {
        I.force_stop = true;
        early_stops++;
      }
      if (I.used >= I.wm || I.force_stop) stop |= 1u << k;

      if (I.rendering && cycle_no >= I.render_due) {
        rdone |= 1u << k;
        I.rendering = false;
      }
      set32(dut->pi_ts_cutp.data(), k, I.cutp);
      set32(dut->pi_ts_winp.data(), k, I.winp());
    }

    // every instance reaches the watermark in the same cycle
    if (s.all_at_once && !forced && aborted) {
      bool all_bin = true;
      for (int k = 0; k < s.insts; k++) all_bin &= in[k].mode == M_BIN && in[k].binned.size() > 20;
      if (all_bin) {
        forced = true;
        for (int k = 0; k < s.insts; k++) {
          in[k].force_stop = true;
          stop |= 1u << k;
        }
      }
    }
    // a stop while the short instance waits at its final barrier
    if (s.late_stop && !late_forced && aborted && s.short_inst >= 0) {
      Inst &S = in[s.short_inst];
      int other = (s.short_inst + 1) % s.insts;
      if (S.ended && phase[s.short_inst] == PH_BIN_BAR && in[other].mode == M_BIN) {
        late_forced = true;
        in[other].force_stop = true;
        stop |= 1u << other;
      }
    }

    dut->ax_job_start = job;
    dut->pi_ts_frozen = frozen;
    dut->pi_ts_ended = ended;
    dut->lw_ts_stop_req = stop;
    dut->pw_ts_stop_req = 0;
    dut->lw_ts_flushed = flushed;
    dut->render_done = rdone;
    dut->eval();

    // ---------------- checks on this cycle's outputs -----------------------
    // The window limit never exceeds the smallest published progress plus W.
    uint64_t minw = 0xffffffffull;
    bool any_bin = false;
    for (int k = 0; k < s.insts; k++) {
      if (in[k].mode == M_OFF) minw = 0;
      else if (!in[k].ended) minw = std::min<uint64_t>(minw, in[k].winp());
    }
    uint64_t expect_max = std::min<uint64_t>(0xffffffffull, minw + s.window);
    for (int k = 0; k < s.insts; k++) {
      if (phase[k] == PH_BIN) {
        any_bin = true;
        CHECK(lim[k] <= expect_max, "limit %u above %lu on instance %d", lim[k],
              (unsigned long)expect_max, k);
      }
    }
    (void)any_bin;

    // same cut everywhere
    uint32_t cv = dut->ts_pi_cut_valid;
    if (cv && !cut_seen) {
      cut_seen = true;
      int first = -1;
      for (int k = 0; k < s.insts; k++)
        if (bit(cv, k)) {
          if (first < 0) first = k;
          CHECK(cut[k] == cut[first], "cut differs: %u and %u", cut[k], cut[first]);
        }
      cur_cut = cut[first];
      for (int k = 0; k < s.insts; k++) {
        if (!bit(cv, k)) CHECK(in[k].ended, "instance %d without the cut was not ended", k);
        uint32_t mx = 0;
        for (int j = 0; j < s.insts; j++) mx = std::max(mx, in[j].cutp);
        CHECK(cur_cut == mx, "cut %u is not the largest cutp %u", cur_cut, mx);
      }
    }

    // barriers: the same kind everywhere, in the same cycle
    uint32_t rs = dut->render_start & ((1u << s.insts) - 1);
    if (rs) {
      CHECK(rs == (1u << s.insts) - 1, "render start %x not common", rs);
      uint32_t rp = dut->render_partial;
      bool partial = bit(rp, 0);
      barriers++;
      for (int k = 0; k < s.insts; k++) {
        CHECK(bit(rp, k) == partial, "barrier kind differs on %d", k);
        in[k].rendering = true;
        in[k].render_due = cycle_no + urand(5, 300);
        // every instance has binned exactly its triangles below the cut
        std::vector<uint32_t> want;
        for (uint32_t q : all_tris[k])
          if (!partial || q < cur_cut) want.push_back(q);
        CHECK(in[k].binned == want, "instance %d binned %zu triangles, expected %zu (cut %u)", k,
              in[k].binned.size(), want.size(), cur_cut);
      }
      if (partial) {
        CHECK(cut_seen, "partial render without a cut");
        partials++;
      }
    }

    for (int k = 0; k < s.insts; k++) {
      // the stop requests fall in the cycle after the release
      if (bit(dut->ts_bin_release, k)) {
        in[k].releasing = true;
        in[k].drop_due = cycle_no + 1;
        cut_seen = false;
        if (k == 0 && s.stop_on_resume && early_stops < 3) early_at = cycle_no + 2;
      }
      if (bit(dut->ts_pi_resume, k)) {
        CHECK(in[k].mode == M_WAIT, "resume while binning");
        if (in[k].ended) {
          in[k].mode = M_FLUSH;  // FRAME_END again
          in[k].flush_due = cycle_no + urand(3, 40);
        } else {
          in[k].mode = M_BIN;
        }
        in[k].freeze_age = 0;
      }
    }

    uint32_t dn = dut->ts_ax_done & ((1u << s.insts) - 1);
    if (dn) {
      CHECK(dn == (1u << s.insts) - 1, "job done not common %x", dn);
      for (int k = 0; k < s.insts; k++)
        CHECK(in[k].binned == all_tris[k], "instance %d incomplete at job end", k);
      done = true;
    }
    CHECK(dut->ts_ax_oom == 0, "out of memory raised");
    tick();
  }
  for (int i = 0; i < 5; i++) tick();
  for (int k = 0; k < 4; k++) CHECK(((dut->ts_ax_phase >> (3 * k)) & 7) == PH_IDLE, "not idle");
  printf("%s: %d barriers, %d partial renders, %lu cycles\n", s.name, barriers, partials,
         (unsigned long)cycle_no);
  if (s.all_at_once) CHECK(forced, "all-at-once stop not reached");
  if (s.stop_on_resume) CHECK(early_stops == 3, "only %d stops right after a release", early_stops);
  CHECK(partials >= s.min_partials, "%d partial renders, at least %d expected", partials,
        s.min_partials);
  if (s.late_stop) CHECK(late_forced, "late stop not reached");
}

// -----------------------------------------------------------------------------
// Instance 1 reset while instance 0 runs
// -----------------------------------------------------------------------------
// The bundle of instance 1 is forced. Its reset clears the flops as rst_n
// falls, so one sample can hold some old bits and zeros, and the next one is
// zero. A clearing flop only goes from 1 to 0.
struct Bundle {
  unsigned phase = 0;
  bool stop = false, abort = false, frozen = false, ended = false, active = false;
  uint32_t cutp = 0, winp = 0;
};

static void wide_set(uint32_t *w, int lsb, int width, uint64_t v) {
  for (int b = 0; b < width; b++) {
    int i = lsb + b;
    uint32_t m = 1u << (i % 32);
    if ((v >> b) & 1)
      w[i / 32] |= m;
    else
      w[i / 32] &= ~m;
  }
}

static void force_bundle(int inst, const Bundle &b) {
  uint32_t *w = dut->sb_forced.data();
  int base = inst * 79;
  wide_set(w, base + 0, 2, b.phase);
  wide_set(w, base + 2, 1, b.stop);
  wide_set(w, base + 3, 1, b.abort);
  wide_set(w, base + 4, 1, b.frozen);
  wide_set(w, base + 5, 1, b.ended);
  wide_set(w, base + 6, 1, b.active);
  wide_set(w, base + 7, 32, b.cutp);
  wide_set(w, base + 39, 32, b.winp);
  wide_set(w, base + 71, 8, 0);
  dut->sb_force = 1u << inst;
}

static int phase_of(int k) { return (dut->ts_ax_phase >> (3 * k)) & 7; }

struct Directed {
  Bundle other;
  uint32_t cutp = 0, winp = 0;
  int starts = 0, partial_starts = 0, releases = 0, dones = 0, cuts = 0;
  uint32_t cut = 0;
  bool cut_was = false;

  void step(bool start = false, bool flushed = false, bool rdone = false, bool abort = false) {
    force_bundle(1, other);
    dut->ax_job_start = start;
    dut->ax_abort = abort;
    set32(dut->pi_ts_cutp.data(), 0, cutp);
    set32(dut->pi_ts_winp.data(), 0, winp);
    dut->pi_ts_frozen = 1;
    dut->pi_ts_ended = 0;
    dut->lw_ts_stop_req = 0;
    dut->pw_ts_stop_req = 0;
    dut->lw_ts_flushed = flushed;
    dut->render_done = rdone;
    dut->eval();
    tick();
    starts += bit(dut->render_start, 0);
    partial_starts += bit(dut->render_start, 0) && bit(dut->render_partial, 0);
    releases += bit(dut->ts_bin_release, 0);
    dones += bit(dut->ts_ax_done, 0);
    bool cv = bit(dut->ts_pi_cut_valid, 0);
    if (cv && !cut_was) {
      cuts++;
      cut = get32(dut->ts_pi_cut.data(), 0);
    }
    cut_was = cv;
  }

  bool until(bool (*pred)(), int limit, const char *what) {
    for (int n = 0; n < limit; n++) {
      step();
      if (pred()) return true;
    }
    CHECK(false, "directed: %s not reached", what);
    return false;
  }

  void start_job() {
    dut->ax_cfg_insts = 2;
    dut->ax_cfg_window = 64;
    step(true);
    until([] { return phase_of(0) == PH_BIN; }, 8, "binning");
  }

  void abort_job() {
    for (int n = 0; n < 4; n++) step(false, false, false, true);
    other = Bundle();
    for (int n = 0; n < 4; n++) step();
    CHECK(phase_of(0) == PH_IDLE, "directed: instance 0 not idle after its abort");
  }

  // One partial render with instance 1 driving the stop
  void partial(uint32_t own_cutp, uint32_t other_cutp) {
    cutp = winp = own_cutp;
    other.cutp = other.winp = other_cutp;
    other.stop = true;
    for (int n = 0; n < 4; n++) step();
    other.frozen = true;
    int before = cuts;
    until([] { return bit(dut->ts_pi_cut_valid, 0) != 0; }, 12, "cut");
    CHECK(cuts == before + 1 && cut == std::max(own_cutp, other_cutp), "directed: cut %u, expected %u", cut,
          std::max(own_cutp, other_cutp));
    step(false, true);
    other.phase = (other.phase + 1) % 4;
    int partials_before = partial_starts;
    until([] { return bit(dut->render_start, 0) != 0; }, 12, "partial render");
    CHECK(partial_starts == partials_before + 1, "directed: render after the cut is not partial");
    other.frozen = false;
    for (int n = 0; n < 4; n++) step();
  }
};

// Instance 0 waits at its end-of-render barrier after two partial renders,
// with its phase wrapped to 0, while instance 1 still renders with phase 3.
// The reset of instance 1 shows phase 0 with active still set for one
// sample, then the zero bundle.
static void reset_at_render_barrier() {
  Directed d;
  d.other.active = true;
  d.start_job();
  for (int r = 0; r < 2; r++) {
    d.partial(10 + 20 * r, 20 + 20 * r);
    if (r == 0) {
      d.step(false, false, true);
      d.other.phase = (d.other.phase + 1) % 4;
      d.until([] { return bit(dut->ts_bin_release, 0) != 0; }, 12, "release");
      d.other.stop = false;
      d.until([] { return phase_of(0) == PH_BIN; }, 8, "resume");
    }
  }
  d.step(false, false, true);
  for (int n = 0; n < 8; n++) d.step();
  CHECK(phase_of(0) == PH_REND_BAR && (dut->sideband[0] & 3) == 0,
        "directed: instance 0 is not at its end-of-render barrier with phase 0");
  int releases = d.releases, dones = d.dones;
  d.other.phase = 0;
  d.step();
  d.other = Bundle();
  for (int n = 0; n < 30; n++) d.step();
  CHECK(d.releases == releases && d.dones == dones,
        "directed: instance 0 passed its end-of-render barrier on the bundle of a reset instance");
  CHECK(phase_of(0) == PH_REND_BAR, "directed: instance 0 left its barrier, state %d", phase_of(0));
  d.abort_job();
  printf("reset at the render barrier: %d releases, %d job done\n", d.releases - releases,
         d.dones - dones);
}

// Instance 1 shows frozen for the first time in the sample of its reset,
// with high bits of cutp already cleared, so that sample alone would give a
// cut below the largest cutp.
static void reset_at_cut() {
  Directed d;
  d.other.active = true;
  d.start_job();
  d.cutp = d.winp = 100;
  d.other.cutp = d.other.winp = 300;
  d.other.stop = true;
  for (int n = 0; n < 6; n++) d.step();
  CHECK(d.cuts == 0, "directed: cut taken before instance 1 shows frozen");
  d.other.frozen = true;
  d.other.cutp = 300 & ~0x100u;
  d.step();
  d.other = Bundle();
  for (int n = 0; n < 20; n++) d.step();
  if (d.cuts) CHECK(d.cut == 300, "directed: cut %u taken from a mixed bundle, the largest cutp before it is 300", d.cut);
  CHECK(d.cuts == 0, "directed: cut taken without frozen in two consecutive samples");
  CHECK(phase_of(0) == PH_BIN && d.starts == 0, "directed: instance 0 left binning");
  d.abort_job();
  printf("reset at the cut: %d cuts\n", d.cuts);
}

// Every bundle shows frozen in one sample, and the reset of instance 1
// shows in the next with a lower cutp. The cut comes from the first sample.
static void reset_after_cut() {
  Directed d;
  d.other.active = true;
  d.start_job();
  d.cutp = d.winp = 100;
  d.other.cutp = d.other.winp = 300;
  d.other.stop = true;
  for (int n = 0; n < 6; n++) d.step();
  d.other.frozen = true;
  d.step();
  d.other.cutp = 300 & ~0x100u;
  d.step();
  d.other = Bundle();
  for (int n = 0; n < 20; n++) d.step();
  CHECK(d.cuts == 1 && d.cut == 300, "directed: %d cuts, last %u, expected one of 300", d.cuts, d.cut);
  d.abort_job();
  printf("reset after the cut: %d cuts\n", d.cuts);
}

// One sample of instance 1 shows a far higher winp, as a bit caught while it
// falls can resolve either way in each flop that takes it. The limit is the
// smaller of two consecutive limits, so that sample must not raise it.
static void reset_window() {
  Directed d;
  d.other.active = true;
  d.start_job();
  d.cutp = d.winp = 5000;
  d.other.cutp = d.other.winp = 100;
  for (int n = 0; n < 10; n++) d.step();
  uint32_t steady = get32(dut->ts_pi_limit.data(), 0);
  CHECK(steady == 100 + 64, "directed: limit %u with instance 1 at progress 100, expected 164", steady);
  uint32_t highest = steady;
  d.other.winp = 9000;
  d.step();
  d.other.winp = 100;
  for (int n = 0; n < 6; n++) {
    d.step();
    highest = std::max(highest, get32(dut->ts_pi_limit.data(), 0));
  }
  d.other = Bundle();
  for (int n = 0; n < 8; n++) {
    d.step();
    highest = std::max(highest, get32(dut->ts_pi_limit.data(), 0));
  }
  CHECK(highest == steady, "directed: one sample of winp 9000 raised the limit to %u", highest);
  CHECK(get32(dut->ts_pi_limit.data(), 0) == 64, "directed: limit %u after the reset of instance 1, expected 64",
        get32(dut->ts_pi_limit.data(), 0));
  d.abort_job();
  printf("reset window: highest limit %u\n", highest);
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  int seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = atoi(a.c_str() + 6);
  }
  rng.seed(seed * 104729 + 7);
  dut = new Vts_phase_tb;
  dut->clk = 0;
  dut->rst_n = 0;
  dut->ax_cfg_insts = 4;
  dut->ax_cfg_window = 64;
  dut->ax_job_start = 0;
  dut->ax_abort = 0;
  for (int k = 0; k < 4; k++) {
    dut->pi_ts_cutp[k] = 0;
    dut->pi_ts_winp[k] = 0;
  }
  dut->pi_ts_frozen = 0;
  dut->pi_ts_ended = 0;
  dut->lw_ts_stop_req = 0;
  dut->pw_ts_stop_req = 0;
  dut->lw_ts_oom = 0;
  dut->pw_ts_oom = 0;
  dut->lw_ts_flushed = 0;
  dut->render_done = 0;
  dut->sb_force = 0;
  dut->eval();
  for (int i = 0; i < 5; i++) tick();
  dut->rst_n = 1;
  dut->eval();
  CHECK(!dut->ts_ax_abort && !dut->ts_ax_oom && !dut->ts_ax_done && !dut->ts_bin_release &&
            !dut->ts_pi_resume && !dut->ts_pi_freeze,
        "outputs after reset");

  std::vector<Scenario> sc = {
      {"four skewed", 4, 64, 3000, {0.55, 0.25, 0.15, 0.05}, 300, 900, -1, false, false, 0, false},
      {"four at once", 4, 128, 2000, {0.25, 0.25, 0.25, 0.25}, 100000, 100000, -1, true, false, 0,
       false},
      {"stop at final barrier", 4, 64, 2000, {0.25, 0.25, 0.25, 0.25}, 100000, 100000, 0, false,
       true, 0, false},
      {"two skewed", 2, 32, 2000, {0.8, 0.2, 0, 0}, 200, 500, -1, false, false, 0, false},
      {"one", 1, 16, 800, {1, 0, 0, 0}, 150, 300, -1, false, false, 0, false},
      {"four late starts", 4, 48, 2000, {0.1, 0.2, 0.3, 0.4}, 250, 700, -1, false, false, 400,
       false},
      {"four abort", 4, 64, 1500, {0.25, 0.25, 0.25, 0.25}, 300, 600, -1, false, false, 50, true},
      {"four many partials", 4, 16, 2000, {0.25, 0.25, 0.25, 0.25}, 40, 80, -1, false, false, 0,
       false, 6, true},
      {"two many partials", 2, 16, 1500, {0.5, 0.5, 0, 0}, 40, 80, -1, false, false, 0, false, 6,
       true},
      {"one many partials", 1, 8, 800, {1, 0, 0, 0}, 30, 60, -1, false, false, 0, false, 6, true},
  };
  for (auto &s : sc) {
    run(s);
    if (errors) break;
  }
  reset_at_render_barrier();
  reset_at_cut();
  reset_after_cut();
  reset_window();
  dut->sb_force = 0;
  dut->final();
  delete dut;
  if (errors) {
    printf("FAIL qm_ts_phase: %d errors in %ld checks\n", errors, checks);
    return 1;
  }
  printf("PASS qm_ts_phase: %ld checks\n", checks);
  return 0;
}
