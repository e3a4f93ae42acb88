// =============================================================================
// qm_error_codes.h : reserve, instance count and out-of-memory aborts
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <initializer_list>
#include <string>
#include <vector>

#include "qm_directed_steps.h"
#include "qm_harness.h"

namespace qm {

// -----------------------------------------------------------------------------
// Descriptor check against a remote abort
// -----------------------------------------------------------------------------
// r is the cycle of the checked beat, t the first cycle with a remote abort
// on sb_in, zero when the cycle never came
enum CheckRow { kRowRemote, kRowBoth, kRowOwn, kCheckRows };

inline CheckRow check_row(uint64_t r, uint64_t t) {
  if (t && (!r || t <= r)) return kRowRemote;
  if (t && t <= r + 2) return kRowBoth;
  return kRowOwn;
}

inline uint32_t check_outcome(uint32_t bit, uint64_t r, uint64_t t) {
  switch (check_row(r, t)) {
    case kRowRemote: return QM_ERR_REMOTE_MASK;
    case kRowBoth:   return QM_ERR_REMOTE_MASK | bit;
    default:         return bit;
  }
}

inline const char *row_name(int row) {
  static const char *const names[kCheckRows] = {"t at or before r", "t at r + 1 or r + 2", "t at r + 3 or later"};
  return names[row];
}

template <class Top>
class ErrorCodes : private DirectedSteps<Top> {
  QM_DIRECTED_STEPS;

 public:
  ErrorCodes(Harness<Top> &harness, bool race) : Steps(harness, "error_codes"), race_(race) {}

  bool run() {
    return Steps::run_watched(*this);
  }

 private:
  static constexpr uint32_t kOomRing   = 64;
  static constexpr int      kDetails   = 4;
  static constexpr uint32_t kDescBeats = kDescBytes / 32;
  static constexpr int      kRaceFrom  = -1;  // t - r of instance 0 in the race trials
  static constexpr int      kRaceTo    = 4;
  static constexpr int      kReadSpan  = 24;  // cycles after r with ERR reads

  enum Check { kCheckInsts, kCheckReserve, kCheckOom };

  struct Watch {
    uint64_t aw = 0, ar = 0, beats = 0, triangles = 0;
    uint64_t valids_after_done = 0;
    bool     done = false;
    int      details = 0;
    std::deque<std::pair<uint64_t, uint32_t>> control;  // ID 0 bursts: address, beats left
    uint64_t start = 0;                                  // DESC_LO access phase
    uint32_t tag = 0;
    uint64_t desc_first = 0, desc_last = 0;              // R beats of the descriptor
    uint32_t desc_beats = 0;
    uint64_t remote = 0;                                 // t: another's abort or own owe bit on sb_in
    uint8_t  owe_1[4] = {}, owe_2[4] = {};               // own owe bit and tag of each bundle, 1 and 2 cycles back
    uint64_t abort_shown = 0;                            // own bundle shows abort
    uint64_t tlast = 0, irq_rise = 0;
  };

  // Address handshakes of instance 0 and their responses, in cycles from its
  // DESC_LO
  struct Burst {
    uint64_t cycle;
    uint64_t addr;
    uint32_t beats;
    uint32_t id;
  };

  struct Trace {
    bool on = false;
    std::vector<Burst> ar, aw;
    std::vector<std::pair<uint64_t, size_t>> r_first, b;  // cycle, index in ar or aw
    std::deque<size_t> reads[16];
    std::vector<uint32_t> beats_seen;
  };

  struct ApbOp {
    uint64_t cycle;  // access phase
    int      instance;
    bool     write;
    uint16_t addr;
    uint32_t data;
  };

  bool body() {
    const int n = h_.active();

    // Out-of-memory needs more list blocks than the small ring holds
    RefModel plain(h_.job_);
    plain.run();
    uint32_t most = 0;
    for (int i = 0; i < n; i++) {
      most = std::max(most, plain.events(i).list_blocks);
      frame_triangles_[i] = plain.events(i).triangles;
      drops_ |= plain.errors(i).seq_drops + plain.errors(i).state_drops > 0;
    }
    std::printf("error_codes: %d instances, most list blocks of a binner in the model %u, ring of %u for the "
                "out-of-memory step\n",
                n, most, kOomRing);

    if (race_) {
      if (!race_steps()) return h_.finish();
    } else {
      if (most <= kOomRing) note("scene needs at most %u list blocks per binner, so no ring runs out", most);
      if (!error_steps()) return h_.finish();
    }
    if (!refusals()) return h_.finish();

    // The same job with its own descriptor and tag must complete
    begin_step("clean");
    h_.start(false);
    for (int i = 0; i < n; i++) h_.apbs_[i]->read(QM_REG_ERR);
    if (!h_.wait(0)) return h_.finish();
    for (int i = 0; i < n; i++) {
      uint32_t err = h_.register_value(i, 2);
      if (err & (QM_ERR_TAG_MASK | QM_ERR_REFUSED_MASK))
        note("instance %d: start after the aborts refused (ERR 0x%x)", i, err);
    }
    h_.collect_status();
    h_.check_results();
    return h_.finish();
  }

  // ---------------------------------------------------------------------------
  // Reserve, instance count and out-of-memory
  // ---------------------------------------------------------------------------
  bool error_steps() {
    const int n = h_.active();

    // Reserve: one instance, drawn by seed, has a ring below its list
    // watermark, then another one a primitive region below its watermark
    const int ring_low = (int)((h_.knobs_.seed + 2) % (uint64_t)n), prim_low = (int)(h_.knobs_.seed % (uint64_t)n);
    std::printf("error_codes: ring below watermark on instance %d, primitive region on instance %d\n", ring_low,
                prim_low);
    h_.prepare(true);
    patch([&](JobDesc &d) { d.inst[ring_low].list_wm = d.inst[ring_low].ring_size + 1; });
    begin_step("reserve");
    h_.start(true);
    if (!h_.wait(0)) return false;
    check_step("reserve", kCheckReserve, true);
    if (!clear_and_drain()) return false;

    h_.prepare(false);
    patch([&](JobDesc &d) { d.inst[prim_low].prim_wm = d.inst[prim_low].prim_blocks + 1; });
    begin_step("reserve_prim");
    h_.start(false);
    if (!h_.wait(0)) return false;
    check_step("reserve_prim", kCheckReserve, true);
    if (!clear_and_drain()) return false;

    // Instance count of the descriptor differs from DESC_LO.INSTS
    h_.prepare(false);
    patch_insts();
    begin_step("insts");
    h_.start(false);
    if (!h_.wait(0)) return false;
    check_step("insts", kCheckInsts, true);
    if (!clear_and_drain()) return false;

    // Small rings without a list watermark, so binning runs out of blocks
    h_.prepare(false);
    patch([&](JobDesc &d) {
      for (int i = 0; i < n; i++) {
        d.inst[i].ring_size = kOomRing;
        d.inst[i].list_wm = 0;
      }
    });
    begin_step("oom");
    h_.start(false);
    if (!h_.wait(0)) return false;
    check_step("oom", kCheckOom, false);
    return clear_and_drain();
  }

  // ---------------------------------------------------------------------------
  // Race trials, on fixed read latency
  // ---------------------------------------------------------------------------
  // Instance 0 starts a chosen number of cycles before or after the others,
  // so that their abort reaches it from one cycle before to four cycles after
  // its checked beat. Every trial is checked against the cycles it measured.
  bool race_steps() {
    const int n = h_.active();
    if (n < 2) {
      note("race trials need a second instance");
      return true;
    }
    h_.prepare(true);
    for (int i = 0; i < n; i++)
      h_.apbs_[i]->write(QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
    if (!clock_to([&] { return all_idle(); }, "the interrupt enable")) return false;
    for (Check check : {kCheckInsts, kCheckReserve})
      if (!race_sweep(check)) return false;
    if (!clear_race()) return false;
    return capture_pair();
  }

  bool race_sweep(Check check) {
    const char *name = check == kCheckInsts ? "race_insts" : "race_reserve";
    bool rows[kCheckRows] = {};

    // With every instance started together, t - r is the time the others take
    // from their own check to their abort on the sideband
    if (!race_trial(name, check, 0, {})) return false;
    const Watch &w = watch_[0];
    uint64_t r = checked_beat(w, check);
    if (!r || !w.remote) {
      note("%s: no checked beat or no remote abort on instance 0 with every instance started together", name);
      return true;
    }
    int64_t lead = (int64_t)w.remote - (int64_t)r;
    rows[check_row(r, w.remote)] = true;
    std::printf("error_codes: %s, remote abort %lld cycles after the checked beat with every instance started "
                "together\n",
                name, (long long)lead);

    for (int d = kRaceFrom; d <= kRaceTo; d++) {
      if (!race_trial(name, check, d - lead, {})) return false;
      uint64_t beat = checked_beat(watch_[0], check), remote = watch_[0].remote;
      rows[check_row(beat, remote)] = true;
      std::printf("error_codes: %s, others started %lld cycles after instance 0: r %llu, t %llu, t - r %lld, ERR "
                  "0x%x\n",
                  name, (long long)(d - lead), (unsigned long long)beat, (unsigned long long)remote,
                  (long long)((int64_t)remote - (int64_t)beat), err_read_[0]);
    }
    for (int row = 0; row < kCheckRows; row++)
      if (!rows[row]) note("%s: no trial with %s on instance 0", name, row_name(row));
    return true;
  }

  // The others start `delay` cycles after instance 0, or before it when
  // negative. Bits in `cleared` are left out of the expected ERR of
  // instance 0.
  bool race_trial(const char *name, Check check, int64_t delay, const std::vector<ApbOp> &ops,
                  uint32_t cleared = 0) {
    const int n = h_.active();
    if (trials_++) h_.prepare(false);
    if (check == kCheckInsts) patch_insts();
    else patch([](JobDesc &d) { d.inst[0].list_wm = d.inst[0].ring_size + 1; });
    begin_step(name);
    std::vector<uint64_t> offset(n);
    for (int i = 0; i < n; i++) offset[i] = (uint64_t)std::max<int64_t>(0, i == 0 ? -delay : delay);
    std::printf("error_codes: %s, other instances started %lld cycles after instance 0\n", name, (long long)delay);
    if (!start_at(offset, ops)) return false;
    if (!h_.wait(0)) return false;
    race_accesses_ = h_.apbs_[0]->results;
    check_step(name, check, true, cleared);
    return clear_and_drain();
  }

  // ERR set in the cycle of the write that clears it. The cycle of the set is
  // found from reads of ERR in every cycle after the checked beat, two trials
  // apart by one cycle, because APB reads come every second cycle.
  bool clear_race() {
    const char *name = "race_clear";
    if (!race_trial(name, kCheckInsts, 0, {})) return false;
    const uint64_t fetch = checked_beat(watch_[0], kCheckInsts) - watch_[0].start;
    std::printf("error_codes: %s, first descriptor beat of instance 0 %llu cycles after its DESC_LO\n", name,
                (unsigned long long)fetch);

    int64_t first_seen = -1;
    for (int phase = 1; phase <= 2; phase++) {
      std::vector<ApbOp> ops;
      for (int k = phase; k <= kReadSpan; k += 2) ops.push_back({fetch + (uint64_t)k, 0, false, QM_REG_ERR, 0});
      if (!race_trial(name, kCheckInsts, 0, ops)) return false;
      uint64_t r = checked_beat(watch_[0], kCheckInsts);
      for (const ApbResult &a : race_accesses_)
        if (!a.write && a.addr == QM_REG_ERR && a.cycle > r && (a.data & QM_ERR_REFUSED_MASK)) {
          int64_t seen = (int64_t)(a.cycle - r);
          if (first_seen < 0 || seen < first_seen) first_seen = seen;
          break;
        }
    }
    if (first_seen < 0) {
      note("%s: ERR.REFUSED not read within %d cycles of the first descriptor beat", name, kReadSpan);
      return true;
    }
    const int64_t set = first_seen - 1;
    std::printf("error_codes: %s, ERR.REFUSED first read %lld cycles after the first descriptor beat, so it is set "
                "in cycle r + %lld\n",
                name, (long long)first_seen, (long long)set);

    // The write one cycle before, in and one cycle after the set
    for (int e = -1; e <= 1; e++) {
      std::vector<ApbOp> ops = {{fetch + (uint64_t)(set + e), 0, true, QM_REG_ERR, QM_ERR_REFUSED_MASK}};
      uint64_t write = 0;
      if (!race_trial(name, kCheckInsts, 0, ops, e > 0 ? QM_ERR_REFUSED_MASK : 0)) return false;
      uint64_t r = checked_beat(watch_[0], kCheckInsts);
      for (const ApbResult &a : race_accesses_)
        if (a.write && a.addr == QM_REG_ERR) write = a.cycle;
      bool placed = write && r && (int64_t)(write - r) == set + e;
      std::printf("error_codes: %s, ERR write in cycle r %+lld, ERR.REFUSED expected %s, ERR 0x%x\n", name,
                  (long long)((int64_t)write - (int64_t)r), e > 0 ? "cleared" : "kept", err_read_[0]);
      if (!placed) note("%s: ERR write not placed in cycle r %+lld", name, (long long)(set + e));
    }
    return true;
  }

  // An R beat and a B response with errors taken in one cycle capture the
  // read (12.4). The clean job is traced on instance 0, and a cycle is chosen
  // in which it takes the first R beat of a burst and a B response, both of
  // addresses no other burst before them reaches. The job then runs again
  // from reset with those two bursts failing, read with SLVERR and write
  // with DECERR.
  bool capture_pair() {
    const char *name = "capture";
    const int n = h_.active();
    h_.prepare(true);
    begin_step(name);
    trace_ = Trace();
    trace_.on = true;
    h_.start(true);
    if (!h_.wait(0)) return false;
    const Trace clean = trace_;

    auto overlaps = [](const Burst &a, const Burst &b) {
      return a.addr < b.addr + 32ull * b.beats && b.addr < a.addr + 32ull * a.beats;
    };
    auto alone = [&](const std::vector<Burst> &list, size_t index, uint64_t until) {
      for (size_t k = 0; k < list.size() && list[k].cycle < until; k++)
        if (k != index && overlaps(list[k], list[index])) return false;
      return true;
    };
    size_t read = 0, write = 0;
    uint64_t pair = 0;
    for (size_t j = 0, k = 0; j < clean.r_first.size() && !pair; j++) {
      uint64_t cycle = clean.r_first[j].first;
      while (k < clean.b.size() && clean.b[k].first < cycle) k++;
      if (k == clean.b.size() || clean.b[k].first != cycle) continue;
      if (!alone(clean.ar, clean.r_first[j].second, cycle) || !alone(clean.aw, clean.b[k].second, cycle)) continue;
      read = clean.r_first[j].second;
      write = clean.b[k].second;
      pair = cycle;
    }
    if (!pair) {
      note("%s: no cycle in the traced job with the first R beat of a burst and a B response of addresses used "
           "once",
           name);
      return clear_and_drain();
    }
    const Burst x = clean.ar[read], y = clean.aw[write];
    std::printf("error_codes: %s, %zu reads and %zu writes traced, pair in cycle %llu: read of class %u at 0x%llx, "
                "write of class %u at 0x%llx\n",
                name, clean.ar.size(), clean.aw.size(), (unsigned long long)pair, x.id, (unsigned long long)x.addr,
                y.id, (unsigned long long)y.addr);
    if (!clear_and_drain()) return false;

    h_.prepare(true);
    h_.dram_.errors.push_back({x.addr, x.addr + 32ull * x.beats, 2, true, false, 0, (int)x.id});
    h_.dram_.errors.push_back({y.addr, y.addr + 32ull * y.beats, 3, false, true, 0, (int)y.id});
    begin_step(name);
    trace_ = Trace();
    trace_.on = true;
    h_.start(true);
    bool ended = h_.wait(0);
    trace_.on = false;
    h_.dram_.errors.clear();
    if (!ended) return false;

    // The run must repeat the traced one up to the pair
    uint64_t r_at = 0, b_at = 0;
    for (const auto &r : trace_.r_first)
      if (trace_.ar[r.second].addr == x.addr && trace_.ar[r.second].id == x.id && !r_at) r_at = r.first;
    for (const auto &b : trace_.b)
      if (trace_.aw[b.second].addr == y.addr && trace_.aw[b.second].id == y.id && !b_at) b_at = b.first;
    std::printf("error_codes: %s, failing read answered in cycle %llu, failing write in %llu\n", name,
                (unsigned long long)r_at, (unsigned long long)b_at);
    if (r_at != pair || b_at != pair) note("%s: the run with errors did not repeat the traced one up to the pair", name);

    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> v = read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_ERR_ADDR_LO,
                                              QM_REG_ERR_ADDR_HI, QM_REG_CNT_TRIANGLES});
      const Watch &w = watch_[i];
      uint64_t addr = v[3] | (uint64_t)(v[4] & 0xff) << 32;
      std::printf("error_codes: %s, instance %d: IRQ_STATUS 0x%x, ERR 0x%x, ERR_INFO 0x%x, ERR_ADDR 0x%llx, "
                  "CNT_TRIANGLES %u\n",
                  name, i, v[0], v[1], v[2], (unsigned long long)addr, v[5]);
      uint32_t info = i ? 0 : QM_ERR_INFO_VALID_MASK | (x.id & 7) << QM_ERR_INFO_CLASS_SHIFT | 2u << QM_ERR_INFO_RESP_SHIFT;
      uint32_t err = i ? QM_ERR_REMOTE_MASK : QM_ERR_AXI_MASK;
      if (v[1] != err) note("%s: instance %d ERR 0x%x, expected 0x%x", name, i, v[1], err);
      if (v[2] != info || (i == 0 && addr != x.addr))
        note("%s: instance %d ERR_INFO 0x%x and address 0x%llx, expected 0x%x and 0x%llx of the read (12.4)", name, i,
             v[2], (unsigned long long)addr, info, (unsigned long long)(i ? 0 : x.addr));
      if ((v[0] & kIrqAll) != (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_ERROR_MASK))
        note("%s: instance %d IRQ_STATUS 0x%x, expected ABORT and ERROR", name, i, v[0]);
      if (v[5] != frame_triangles_[i] || !w.tlast || w.tlast >= w.irq_rise)
        note("%s: instance %d CNT_TRIANGLES %u of %u, TLAST in cycle %llu, irq from %llu", name, i, v[5],
             frame_triangles_[i], (unsigned long long)w.tlast, (unsigned long long)w.irq_rise);
    }
    return clear_and_drain();
  }

  // ---------------------------------------------------------------------------
  // Refused starts
  // ---------------------------------------------------------------------------
  // Instance 0 starts alone under another tag and is aborted, so it owes the
  // others under that tag. A start refused for STATUS.BUSY or for INSTS sets
  // ERR.REFUSED alone under that tag, and a start refused for the tag ERR.TAG
  // alone.
  bool refusals() {
    const int n = h_.active();
    if (n < 2) {
      note("refused starts need a second instance");
      return true;
    }
    h_.prepare(false);
    begin_step("refusals");
    const uint32_t stale = (h_.tag_ + 1) & 15;
    const uint32_t lo = (h_.desc_lo() & ~QM_DESC_LO_TAG_MASK) | stale << QM_DESC_LO_TAG_SHIFT;
    const uint32_t bad_insts = (lo & ~QM_DESC_LO_INSTS_MASK) | 3;
    ApbTb<Top> &zero = *h_.apbs_[0], &one = *h_.apbs_[1];
    const Top &top0 = *h_.tops_[0], &top1 = *h_.tops_[1];
    std::printf("error_codes: refusals, instance 0 started alone under tag %u and aborted\n", stale);

    zero.results.clear();
    zero.write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    zero.write(QM_REG_DESC_LO, lo);
    for (int k = 0; k < 16; k++) h_.clock();
    zero.write(QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    auto owes = [&] { return wide_get(top0.sb_out, kSbOwe, 4) && wide_get(top0.sb_out, kSbTag, 4) == stale; };
    if (!clock_to([&] { return wide_get(top0.sb_out, kSbAbort, 1) && owes(); },
                  "abort of instance 0 with owe bits under its tag"))
      return false;

    // Busy, then INSTS of 3, both under the stale tag, then the tag alone
    uint32_t bundle1[3] = {(uint32_t)wide_get(top1.sb_out, 0, 32), (uint32_t)wide_get(top1.sb_out, 32, 32),
                           (uint32_t)wide_get(top1.sb_out, 64, kSbWidth - 64)};
    zero.results.clear();
    one.results.clear();
    zero.write(QM_REG_DESC_LO, lo);
    zero.read(QM_REG_STATUS);
    zero.read(QM_REG_ERR);
    one.write(QM_REG_DESC_LO, bad_insts);
    one.read(QM_REG_ERR);
    one.read(QM_REG_STATUS);
    one.read(QM_REG_DESC_LO);
    one.write(QM_REG_ERR, 0xffffffffu);
    one.write(QM_REG_DESC_LO, lo);
    one.read(QM_REG_ERR);
    one.read(QM_REG_STATUS);
    one.read(QM_REG_IRQ_STATUS);
    if (!clock_to([&] { return zero.idle() && one.idle(); }, "the refused starts")) return false;
    bool still_owes = owes();
    uint32_t bundle1_after[3] = {(uint32_t)wide_get(top1.sb_out, 0, 32), (uint32_t)wide_get(top1.sb_out, 32, 32),
                                 (uint32_t)wide_get(top1.sb_out, 64, kSbWidth - 64)};
    std::vector<uint32_t> z, o;
    for (const ApbResult &a : zero.results)
      if (!a.write) z.push_back(a.data);
    for (const ApbResult &a : one.results)
      if (!a.write) o.push_back(a.data);
    z.resize(2, 0xdeadbeefu);
    o.resize(6, 0xdeadbeefu);
    std::printf("error_codes: refusals, instance 0 busy: STATUS 0x%x, ERR 0x%x; instance 1 with INSTS 3: ERR 0x%x, "
                "STATUS 0x%x, DESC_LO 0x%x; with the stale tag: ERR 0x%x, STATUS 0x%x, IRQ_STATUS 0x%x\n",
                z[0], z[1], o[0], o[1], o[2], o[3], o[4], o[5]);
    if (!still_owes) note("refusals: instance 0 stopped showing its owe bits before the refused starts ended");
    if (!(z[0] & QM_STATUS_BUSY_MASK)) note("refusals: instance 0 not busy after its refused DESC_LO write");
    if (z[1] != QM_ERR_REFUSED_MASK)
      note("refusals: DESC_LO while busy under a stale tag gave ERR 0x%x, expected REFUSED alone (12.2)", z[1]);
    if (o[0] != QM_ERR_REFUSED_MASK)
      note("refusals: INSTS of 3 under a stale tag gave ERR 0x%x, expected REFUSED alone (12.2)", o[0]);
    if (o[1] & QM_STATUS_BUSY_MASK) note("refusals: instance 1 busy after a refused start (STATUS 0x%x)", o[1]);
    if (o[2] != h_.desc_lo()) note("refusals: DESC_LO of instance 1 reads 0x%x after refused starts", o[2]);
    if (o[3] != QM_ERR_TAG_MASK) note("refusals: a start under the stale tag gave ERR 0x%x, expected TAG (9.5)", o[3]);
    if (o[4] & QM_STATUS_BUSY_MASK) note("refusals: instance 1 busy after the start refused for its tag");
    if (!(o[5] & QM_IRQ_STATUS_ERROR_MASK)) note("refusals: IRQ_STATUS 0x%x of instance 1 without ERROR", o[5]);
    if (!std::equal(bundle1, bundle1 + 3, bundle1_after)) note("refusals: bundle of instance 1 changed");

    // Abort done of instance 0 with ERR.REFUSED alone
    if (!clock_to([&] { return top0.irq != 0; }, "abort done of instance 0")) return false;
    std::vector<uint32_t> v = read_regs(0, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR});
    std::printf("error_codes: refusals, instance 0 at abort done: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x\n", v[0],
                v[1], v[2]);
    if ((v[0] & kIrqAll) != (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_ERROR_MASK))
      note("refusals: instance 0 IRQ_STATUS 0x%x, expected ABORT and ERROR", v[0]);
    if (v[1] != QM_STATUS_ABORT_DONE_MASK) note("refusals: instance 0 STATUS 0x%x, expected ABORT_DONE", v[1]);
    if (v[2] != QM_ERR_REFUSED_MASK) note("refusals: instance 0 ERR 0x%x at abort done, expected REFUSED", v[2]);
    if (!watch_[0].tlast || watch_[0].tlast >= watch_[0].irq_rise)
      note("refusals: instance 0 abort done before its TLAST beat was taken");
    if (!clear_and_drain()) return false;

    // Only instance 0 opened its input
    h_.prepare(false, 1u);
    return true;
  }

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  void patch(const std::function<void(JobDesc &)> &change) {
    uint8_t bytes[kDescBytes];
    h_.dram_.read(h_.placed_.desc_addr, bytes, kDescBytes);
    JobDesc d = JobDesc::decode(bytes);
    change(d);
    d.encode(bytes);
    h_.dram_.write(h_.placed_.desc_addr, bytes, kDescBytes);
  }

  void patch_insts() {
    const int n = h_.active();
    uint8_t other = n == 2 ? 4 : 2;
    patch([&](JobDesc &d) { d.insts = other; });
    std::printf("error_codes: DESC_LO.INSTS %d, descriptor insts %u\n", n, other);
  }

  void begin_step(const char *name) {
    step_ = name;
    for (Watch &w : watch_) w = Watch();
    step_from_ = h_.cycle_;
  }

  // DESC_HI on every instance, then each DESC_LO in its access cycle,
  // offset cycles after the first free one, and the ops in theirs,
  // counted from the DESC_LO of instance 0
  bool start_at(const std::vector<uint64_t> &offset, const std::vector<ApbOp> &ops) {
    const int n = h_.active();
    for (int i = 0; i < n; i++) {
      h_.apbs_[i]->results.clear();
      h_.apbs_[i]->write(QM_REG_DESC_HI, (uint32_t)(h_.placed_.desc_addr >> 32));
    }
    if (!clock_to([&] { return all_idle(); }, "DESC_HI")) return false;
    const uint64_t base = h_.cycle_ + 2;
    std::vector<ApbOp> due;
    for (int i = 0; i < n; i++) due.push_back({base + offset[i], i, true, QM_REG_DESC_LO, h_.desc_lo()});
    for (ApbOp op : ops) {
      op.cycle += base + offset[0];
      due.push_back(op);
    }
    h_.job_start_ = h_.cycle_;
    h_.started_after_reset_ = false;
    std::vector<bool> queued(due.size(), false);
    for (size_t left = due.size(); left;) {
      for (size_t k = 0; k < due.size(); k++) {
        const ApbOp &op = due[k];
        if (queued[k]) continue;
        if (op.cycle <= h_.cycle_) {
          note("%s: access placed in cycle %llu was not reached", step_, (unsigned long long)op.cycle);
          return false;
        }
        if (op.cycle != h_.cycle_ + 1) continue;
        if (!h_.apbs_[op.instance]->idle())
          note("%s: APB of instance %d busy one cycle before an access placed in cycle %llu", step_, op.instance,
               (unsigned long long)op.cycle);
        if (op.write) h_.apbs_[op.instance]->write(op.addr, op.data);
        else h_.apbs_[op.instance]->read(op.addr);
        queued[k] = true;
        left--;
      }
      h_.clock();
    }
    h_.clock();
    for (int i = 0; i < n; i++)
      if (watch_[i].start != base + offset[i])
        note("%s: DESC_LO of instance %d in cycle %llu, placed in %llu", step_, i, (unsigned long long)watch_[i].start,
             (unsigned long long)(base + offset[i]));
    return true;
  }

  static uint64_t checked_beat(const Watch &w, Check check) {
    if (check == kCheckInsts) return w.desc_beats ? w.desc_first : 0;
    return w.desc_beats >= kDescBeats ? w.desc_last : 0;
  }

  // Expected: abort done with the ERR bits of section 12.4 from the cycles
  // measured at the ports, IRQ_STATUS at ABORT and ERROR, every triangle beat
  // of the frame counted, and no write burst when nothing may be binned
  void check_step(const char *step, Check check, bool no_writes, uint32_t cleared = 0) {
    std::printf("error_codes: step %s\n", step);
    const int n = h_.active();
    const uint32_t bit = check == kCheckInsts ? QM_ERR_REFUSED_MASK : check == kCheckReserve ? QM_ERR_RESERVE_MASK
                                                                                               : QM_ERR_OOM_MASK;
    int owners = 0;
    for (int i = 0; i < n; i++) {
      const Watch &w = watch_[i];
      std::printf("error_codes: %s, instance %d: job start in cycle %llu, descriptor beats %u from cycle %llu to "
                  "%llu, own abort shown from %llu, remote abort on sb_in from %llu, TLAST taken in %llu, irq from "
                  "%llu\n",
                  step, i, (unsigned long long)w.start, w.desc_beats, (unsigned long long)w.desc_first,
                  (unsigned long long)w.desc_last, (unsigned long long)w.abort_shown, (unsigned long long)w.remote,
                  (unsigned long long)w.tlast, (unsigned long long)w.irq_rise);
    }
    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> v =
          read_regs(i, {QM_REG_IRQ_STATUS, QM_REG_STATUS, QM_REG_ERR, QM_REG_ERR_INFO, QM_REG_CNT_TRIANGLES});
      const Watch &w = watch_[i];
      std::printf("error_codes: %s, instance %d: IRQ_STATUS 0x%x, STATUS 0x%x, ERR 0x%x, ERR_INFO 0x%x, "
                  "CNT_TRIANGLES %u, %llu AR, %llu AW, %llu beats taken (%llu triangles) over %llu cycles\n",
                  step, i, v[0], v[1], v[2], v[3], v[4], (unsigned long long)w.ar, (unsigned long long)w.aw,
                  (unsigned long long)w.beats, (unsigned long long)w.triangles,
                  (unsigned long long)(h_.cycle_ - step_from_));
      uint32_t irq = v[0] & kIrqAll, status = v[1], err = v[2];
      err_read_[i] = err;
      owners += (err & bit) != 0;

      if (check != kCheckOom) {
        uint64_t r = checked_beat(w, check);
        uint32_t want = check_outcome(bit, r, w.remote) & ~(i == 0 ? cleared : 0);
        if (!r && !w.remote) note("%s: instance %d has neither its checked beat nor a remote abort", step, i);
        if (err != want)
          note("%s: instance %d ERR 0x%x, expected 0x%x from the checked beat in cycle %llu and the remote abort "
               "in %llu (12.4)",
               step, i, err, want, (unsigned long long)r, (unsigned long long)w.remote);
      } else {
        // An instance whose own abort shows before any remote one reaches
        // it ran out of blocks itself
        bool own_first = !w.remote || (w.abort_shown && w.remote >= w.abort_shown);
        uint32_t allowed = QM_ERR_OOM_MASK | (own_first ? 0 : QM_ERR_REMOTE_MASK) |
                           (drops_ ? QM_ERR_DROP_MASK | QM_ERR_DROP_CAUSE_MASK : 0);
        if ((err & ~allowed) || !(err & (QM_ERR_OOM_MASK | QM_ERR_REMOTE_MASK)) ||
            (own_first && !(err & QM_ERR_OOM_MASK)))
          note("%s: instance %d ERR 0x%x, own abort shown in cycle %llu, remote abort in %llu", step, i, err,
               (unsigned long long)w.abort_shown, (unsigned long long)w.remote);
      }

      if (irq != (QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_ERROR_MASK))
        note("%s: instance %d IRQ_STATUS 0x%x, expected ABORT and ERROR", step, i, v[0]);
      if (status != QM_STATUS_ABORT_DONE_MASK) note("%s: instance %d STATUS 0x%x, expected ABORT_DONE alone", step, i, status);
      if (v[3] & QM_ERR_INFO_VALID_MASK) note("%s: instance %d ERR_INFO 0x%x holds a capture", step, i, v[3]);
      if (no_writes && w.aw) note("%s: instance %d issued %llu write bursts", step, i, (unsigned long long)w.aw);
      if (w.valids_after_done)
        note("%s: instance %d AXI valid in %llu cycles after abort done", step, i,
             (unsigned long long)w.valids_after_done);

      // Every triangle beat up to TLAST, also those the abort discards
      if (v[4] != frame_triangles_[i] || w.triangles != frame_triangles_[i])
        note("%s: instance %d CNT_TRIANGLES %u with %llu triangle beats taken, the frame holds %u (12.6)", step, i,
             v[4], (unsigned long long)w.triangles, frame_triangles_[i]);
      if (!w.tlast || !w.irq_rise || w.tlast >= w.irq_rise)
        note("%s: instance %d abort done before its TLAST beat was taken (TLAST %llu, irq %llu)", step, i,
             (unsigned long long)w.tlast, (unsigned long long)w.irq_rise);
    }
    if (!owners) note("%s: no instance reports the error bit 0x%x", step, bit);
  }

  // Status cleared and every input drained to TLAST before the next start
  bool clear_and_drain() {
    if (!Steps::clear_status()) return false;
    for (int i = 0; i < h_.active(); i++)
      if (h_.tops_[i]->irq) note("%s: instance %d irq high after IRQ_CLEAR", step_, i);
    return true;
  }

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------
  void watch(const Top &top, int i, uint64_t cycle) {
    Watch &w = watch_[i];
    if (top.psel && top.penable && top.pwrite && top.pready && top.paddr == QM_REG_DESC_LO) {
      w.done = false;
      w.start = cycle;
      w.tag = (top.pwdata & QM_DESC_LO_TAG_MASK) >> QM_DESC_LO_TAG_SHIFT;
      w.remote = 0;
    }
    if (top.irq) {
      w.done = true;
      if (!w.irq_rise) w.irq_rise = cycle;
    }
    w.aw += top.m_axi_awvalid && top.m_axi_awready;
    w.ar += top.m_axi_arvalid && top.m_axi_arready;
    if (top.m_axi_arvalid && top.m_axi_arready && (top.m_axi_arid & 7) == 0)
      w.control.push_back({top.m_axi_araddr, (uint32_t)(top.m_axi_arlen & 3) + 1});
    if (top.m_axi_rvalid && top.m_axi_rready && (top.m_axi_rid & 7) == 0 && !w.control.empty()) {
      uint64_t desc = h_.placed_.desc_addr;
      if (w.control.front().first >= desc && w.control.front().first < desc + kDescBytes) {
        if (!w.desc_beats++) w.desc_first = cycle;
        w.desc_last = cycle;
      }
      if (!--w.control.front().second) w.control.pop_front();
    }
    if (!w.abort_shown && wide_get(top.sb_out, kSbAbort, 1)) w.abort_shown = cycle;
    if (top.s_tri_tvalid && top.s_tri_tready) {
      w.beats++;
      w.triangles += !top.s_tri_tuser;
      if (top.s_tri_tlast) w.tlast = cycle;
    }

    // t: another active instance shows abort, or this instance's owe bit in
    // the two cycles before, under the tag of the job in the older one
    for (int k = 0; k < h_.active(); k++) {
      if (k == i) continue;
      int at = kSbWidth * k;
      bool abort = wide_get(top.sb_in, at + kSbAbort, 1) != 0;
      bool owed = (w.owe_1[k] & w.owe_2[k] & 0x10) && (w.owe_2[k] & 0xF) == w.tag;
      if (w.start && cycle > w.start && !w.remote && (abort || owed)) w.remote = cycle;
      w.owe_2[k] = w.owe_1[k];
      w.owe_1[k] = (uint8_t)(wide_get(top.sb_in, at + kSbOwe + i, 1) << 4 | wide_get(top.sb_in, at + kSbTag, 4));
    }

    if (i == 0 && trace_.on && w.start) record(top, cycle - w.start);

    bool valid = top.m_axi_arvalid || top.m_axi_awvalid || top.m_axi_wvalid;
    if (w.done && valid) {
      w.valids_after_done++;
      if (w.details++ < kDetails)
        note("%s: instance %d AXI valid after abort done in cycle %llu (ARVALID %u, AWVALID %u, WVALID %u)", step_, i,
             (unsigned long long)cycle, (unsigned)top.m_axi_arvalid, (unsigned)top.m_axi_awvalid,
             (unsigned)top.m_axi_wvalid);
    }
  }

  // R beats go in AR order per ID, and B responses in AW order
  void record(const Top &top, uint64_t at) {
    Trace &t = trace_;
    if (top.m_axi_arvalid && top.m_axi_arready) {
      t.reads[top.m_axi_arid & 15].push_back(t.ar.size());
      t.ar.push_back({at, top.m_axi_araddr, (uint32_t)(top.m_axi_arlen & 3) + 1, (uint32_t)(top.m_axi_arid & 15)});
      t.beats_seen.push_back(0);
    }
    if (top.m_axi_awvalid && top.m_axi_awready)
      t.aw.push_back({at, top.m_axi_awaddr, (uint32_t)(top.m_axi_awlen & 3) + 1, (uint32_t)(top.m_axi_awid & 15)});
    std::deque<size_t> &queue = t.reads[top.m_axi_rid & 15];
    if (top.m_axi_rvalid && top.m_axi_rready && !queue.empty()) {
      size_t k = queue.front();
      if (!t.beats_seen[k]++) t.r_first.push_back({at, k});
      if (t.beats_seen[k] == t.ar[k].beats) queue.pop_front();
    }
    if (top.m_axi_bvalid && top.m_axi_bready && t.b.size() < t.aw.size()) t.b.push_back({at, t.b.size()});
  }

  const bool race_;
  Trace trace_;
  Watch watch_[kMaxInstances];
  uint32_t frame_triangles_[kMaxInstances] = {};
  bool drops_ = false;
  int trials_ = 0;
  std::deque<ApbResult> race_accesses_;  // of instance 0 in the last race trial
  uint32_t err_read_[kMaxInstances] = {};
  const char *step_ = "";
  uint64_t step_from_ = 0;
};

}  // namespace qm
