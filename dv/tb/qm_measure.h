// =============================================================================
// qm_measure.h : blend latency, frame end and window probes
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "qm_ref.h"
#include "qm_regs.h"
#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Port fields
// -----------------------------------------------------------------------------
constexpr int kDispTagLsb   = 0;
constexpr int kDispSeqLsb   = 8;
constexpr int kDispStateLsb = 40;
constexpr int kDispTxLsb    = 48;
constexpr int kDispTyLsb    = 56;
constexpr int kDispQxLsb    = 64;
constexpr int kDispQyLsb    = 68;
constexpr int kDispMaskLsb  = 72;
constexpr int kRetDiscLsb   = 352;
constexpr int kRetTagLsb    = 356;
constexpr int kSbFieldPhase = 0;
constexpr int kSbFieldStop  = 2;
constexpr int kSbFieldFroz  = 4;
constexpr int kSbFieldEnded = 5;
constexpr int kSbFieldAct   = 6;
constexpr int kSbFieldCutp  = 7;
constexpr int kSbFieldWinp  = 39;
constexpr uint8_t kStoreId  = 5;

// -----------------------------------------------------------------------------
// Observation points inside qm_top
// -----------------------------------------------------------------------------
// The blend write point is read only when the Verilated model has it, so the
// testbench builds against an RTL without it and reports it missing.
template <class Root, class = void>
struct HasWriteObs : std::false_type {};
template <class Root>
struct HasWriteObs<Root, std::void_t<decltype(std::declval<Root &>().qm_top__DOT__bl_obs_write_valid)>>
    : std::true_type {};

struct Observed {
  bool    have_write  = false;
  bool    write       = false;
  uint8_t write_tag   = 0;
  bool    have_retire = false;
  bool    rt_valid    = false;
  bool    rt_taken    = false;
  bool    retire      = false;
  uint8_t retire_tag  = 0;
  bool    bind        = false;
  bool    slot_wait   = false;
  bool    have_late   = false;
  bool    late        = false;
  uint16_t late_pass  = 0;
  bool    park        = false;  // qm_blend interlock buffer
  bool    withdraw    = false;
  bool    replay      = false;
};

// QM_RT_KIND_LSB, QM_RT_TAG_LSB and QM_KIND_TRI of qm_defs.vh
constexpr int kRtKindLsb = 0;
constexpr int kRtTagLsb  = 3;

template <class Root, class = void>
struct HasSlotWaitObs : std::false_type {};
template <class Root>
struct HasSlotWaitObs<Root, std::void_t<decltype(std::declval<Root &>().qm_top__DOT__or_ax_slot_wait)>>
    : std::true_type {};

template <class Root, class = void>
struct HasLateObs : std::false_type {};
template <class Root>
struct HasLateObs<Root, std::void_t<decltype(std::declval<Root &>().qm_top__DOT__zs_bl_late_pass)>>
    : std::true_type {};

template <class Root, class = void>
struct HasParkObs : std::false_type {};
template <class Root>
struct HasParkObs<Root, std::void_t<decltype(std::declval<Root &>().qm_top__DOT__u_blend__DOT__withdraw)>>
    : std::true_type {};

template <class Root>
void observe_root(const Root *root, Observed &o) {
  if constexpr (HasParkObs<Root>::value) {
    o.park = root->qm_top__DOT__u_blend__DOT__park_push != 0;
    o.withdraw = root->qm_top__DOT__u_blend__DOT__withdraw != 0;
    o.replay = root->qm_top__DOT__u_blend__DOT__replay_go != 0;
  }
  if constexpr (HasSlotWaitObs<Root>::value) o.slot_wait = root->qm_top__DOT__or_ax_slot_wait != 0;
  if constexpr (HasLateObs<Root>::value) {
    o.have_late = true;
    o.late = root->qm_top__DOT__zs_bl_late_valid != 0;
    o.late_pass = (uint16_t)root->qm_top__DOT__zs_bl_late_pass;
  }
  if constexpr (HasWriteObs<Root>::value) {
    o.have_write = true;
    o.write = root->qm_top__DOT__bl_obs_write_valid != 0;
    o.write_tag = (uint8_t)root->qm_top__DOT__bl_obs_write_tag;
  }
  o.have_retire = true;
  o.rt_valid = root->qm_top__DOT__or_rt_valid != 0;
  o.rt_taken = o.rt_valid && root->qm_top__DOT__zs_rt_ready && root->qm_top__DOT__bl_rt_ready;
  o.retire = o.rt_taken && wide_get(root->qm_top__DOT__or_rt_data, kRtKindLsb, 3) == 0;
  o.retire_tag = (uint8_t)wide_get(root->qm_top__DOT__or_rt_data, kRtTagLsb, 8);
  o.bind = root->qm_top__DOT__rs_or_bind_valid != 0;
}

template <class Top>
Observed observe(const Top &top) {
  Observed o;
#ifndef QM_TB_MOCK
  observe_root(top.rootp, o);
#else
  (void)top;
#endif
  return o;
}

// -----------------------------------------------------------------------------
// Blend latency: return to color-slot write
// -----------------------------------------------------------------------------
// An earlier quad at the same tile and quad position is pending from its
// dispatch until its color-slot write, or until its retire handshake when it
// has no sample to write. A returned quad is counted when no such quad is
// pending at its return and its tile held a color slot then. A quad that
// returned while one was pending is reported apart, measured from the end of
// the last pending quad to its own write.
//
// With late tests on, the late pass mask of every retired quad is read from
// zs_bl_late_*, QM_LATE_LAT cycles after its retire, and a quad whose kept
// samples all fail has nothing to write.
//
// Returns are on the s_ret port, retires on or_rt and writes on
// bl_obs_write_*. Tiles are bound to slots in the order of their tile
// commands, which the reference model gives, so the k-th binding of a
// render phase is the k-th command.
class BlendProbe {
 public:
  static constexpr int kBuckets = 32;
  static constexpr uint64_t kTarget = 12;
  static constexpr size_t kMissesKept = 40;
  static constexpr uint64_t kLateLat = 3;   // QM_LATE_LAT
  static constexpr uint64_t kWriteLat = 10;  // retire handshake to slot write in qm_blend
  enum Kind { kPlain = 0, kDiscarding = 1, kDepthWriting = 2, kKinds = 3 };

  struct Group {
    uint64_t quads = 0;
    uint64_t late  = 0;
    uint64_t worst = 0;
    uint64_t histogram[kBuckets] = {};
    std::string worst_text;

    void add(uint64_t cycles) {
      quads++;
      late += cycles > kTarget;
      histogram[std::min<uint64_t>(cycles, kBuckets - 1)]++;
      worst = std::max(worst, cycles);
    }
  };

  struct Figures {
    uint64_t returned   = 0;
    uint64_t unwritten  = 0;
    uint64_t slot_waits = 0;
    uint64_t slot_wait_worst = 0;
    Group counted;     // return to write
    Group waited;      // end of the pending quad to write
    Group after_kill;  // counted, last earlier quad failed the late test and retired 12 cycles or less before
    uint64_t killed = 0;  // returned quads with every kept sample failing the late test
  };

  BlendProbe(const Job &job, int insts, bool late_tests = false)
      : job_(job), insts_(insts), late_tests_(late_tests) {
    RefModel plain(job);
    plain.run();
    for (int i = 0; i < insts && i < kMaxInstances; i++) {
      for (const TileCommand &c : plain.tile_commands(i, 0)) {
        instances_[i].command_of[c.tile] = (uint32_t)instances_[i].commands;
        instances_[i].commands++;
      }
    }

    // Without the late results a failed late test would end a quad with
    // nothing to write unseen
    for (size_t k = 0; k < job.states.size() && !late_tests_; k++) {
      const StateEntry &st = job.states[k];
      if (st.sten || (st.ztest && st.zfunc != 7))
        note("state " + std::to_string(k) + " can fail the late test, so the end of a pending quad is not known");
    }
  }

  Figures figures[kKinds];
  Figures total;
  std::vector<std::string> misses;  // counted quads written late, first few
  uint64_t slot_wait_cycles = 0;    // or_ax_slot_wait high
  uint64_t slot_wait_seen   = 0;    // some return marked as waiting for its slot is not yet retired
  uint64_t parks = 0, withdrawals = 0, replays = 0, forced_replays = 0;  // qm_blend interlock buffer, forced: port held
  std::vector<std::string> errors;
  bool observed_write = false;

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle) {
    Instance &in = instances_[instance];
    Observed o = observe(top);
    observed_write = o.have_write;

    if (o.bind) in.bind_cycles.push_back(cycle);
    parks += o.park;
    withdrawals += o.withdraw;
    replays += o.replay;
    forced_replays += o.replay && o.rt_valid && !o.rt_taken;
    slot_wait_cycles += o.slot_wait;
    if (in.slot_waiting) slot_wait_seen++;

    // Retire port per cycle, for the miss reports
    if (in.port.size() <= cycle) in.port.resize(cycle + 1, kPortIdle);
    in.port[cycle] = !o.rt_valid ? kPortIdle : !o.rt_taken ? kPortHeld : o.retire ? kPortQuad : kPortTileEnd;

    if (top.m_quad_tvalid && top.m_quad_tready) {
      Quad q;
      uint8_t tag = (uint8_t)wide_get(top.m_quad_tdata, kDispTagLsb, 8);
      q.tile = 256 * (uint32_t)wide_get(top.m_quad_tdata, kDispTyLsb, 8) +
               (uint32_t)wide_get(top.m_quad_tdata, kDispTxLsb, 8);
      q.position = 16 * (uint32_t)wide_get(top.m_quad_tdata, kDispQyLsb, 4) +
                   (uint32_t)wide_get(top.m_quad_tdata, kDispQxLsb, 4);
      q.state = (uint8_t)wide_get(top.m_quad_tdata, kDispStateLsb, 8);
      q.seq = (uint32_t)wide_get(top.m_quad_tdata, kDispSeqLsb, 32);
      q.mask = (uint16_t)wide_get(top.m_quad_tdata, kDispMaskLsb, 16);
      q.dispatch = cycle;
      q.tag = tag;
      size_t index = in.quads.size();
      in.quads.push_back(q);
      in.by_tag[tag] = (int64_t)index;
      in.chains[key(q)].push_back(index);
    }

    if (top.s_ret_tvalid && top.s_ret_tready) {
      uint8_t tag = (uint8_t)wide_get(top.s_ret_tdata, kRetTagLsb, 8);
      int64_t index = in.by_tag[tag];
      if (index >= 0 && !in.quads[index].returned) {
        Quad &q = in.quads[index];
        q.returned = cycle;
        in.return_cycles.push_back(cycle);

        // Nothing to write when every pixel with a covered sample is discarded
        unsigned discard = (unsigned)wide_get(top.s_ret_tdata, kRetDiscLsb, 4);
        bool discards = q.state < job_.states.size() && job_.states[q.state].discard;
        q.kept = q.mask;
        for (int p = 0; p < 4; p++)
          if (discards && ((discard >> p) & 1)) q.kept &= (uint16_t)~(15u << (4 * p));
        q.no_write = q.kept == 0;

        auto command = in.command_of.find(q.tile);
        if (command == in.command_of.end()) {
          note("instance " + std::to_string(instance) + " dispatched a quad of tile " + std::to_string(q.tile) +
               " that has no tile command");
        } else {
          size_t k = command->second;
          q.slot_wait = k >= in.bind_cycles.size() || in.bind_cycles[k] >= cycle;
          q.bound = k < in.bind_cycles.size() ? in.bind_cycles[k] : 0;
          if (q.slot_wait) in.slot_waiting++;
        }
        // A quad retires before its tag can be given out again, but a parked
        // quad can still wait for its write when the tag returns
        in.awaiting_retire[tag].clear();
        in.awaiting_retire[tag].push_back((size_t)index);
        in.awaiting_write[tag].push_back((size_t)index);
        in.by_tag[tag] = -1;
      }
    }

    if (o.retire) {
      std::deque<size_t> &waiting = in.awaiting_retire[o.retire_tag];
      if (waiting.empty()) {
        note("instance " + std::to_string(instance) + " retired tag " + std::to_string(o.retire_tag) +
             " with no return outstanding, cycle " + std::to_string(cycle));
      } else {
        Quad &q = in.quads[waiting.front()];
        q.retired = cycle;
        if (q.slot_wait && in.slot_waiting) in.slot_waiting--;
        in.late_due.push_back({cycle + kLateLat, waiting.front()});
        waiting.pop_front();
      }
    }

    // Late result of the quad retired QM_LATE_LAT cycles before
    if (late_tests_) {
      if (!o.have_late) note("zs_bl_late_* are not readable in this build of qm_top");
      while (!in.late_due.empty() && in.late_due.front().first < cycle) {
        note("instance " + std::to_string(instance) + " no late result for tag " +
             std::to_string(in.quads[in.late_due.front().second].tag) + " at cycle " +
             std::to_string(in.late_due.front().first));
        in.late_due.pop_front();
      }
      if (o.late) {
        if (in.late_due.empty() || in.late_due.front().first != cycle) {
          note("instance " + std::to_string(instance) + " late result with no quad retired " +
               std::to_string(kLateLat) + " cycles before, cycle " + std::to_string(cycle));
        } else {
          Quad &q = in.quads[in.late_due.front().second];
          in.late_due.pop_front();
          if (q.kept && !(q.kept & o.late_pass)) {
            q.no_write = true;
            q.late_killed = true;
          }
        }
      }
    }
    // A write belongs to the quad of its tag retired kWriteLat cycles before,
    // or else to the oldest retired one, which was parked
    if (o.write) {
      std::deque<size_t> &waiting = in.awaiting_write[o.write_tag];
      auto pick = waiting.end();
      for (auto it = waiting.begin(); it != waiting.end(); ++it) {
        const Quad &q = in.quads[*it];
        if (!q.retired) continue;
        if (q.retired + kWriteLat == cycle) {
          pick = it;
          break;
        }
        if (pick == waiting.end()) pick = it;
      }
      if (pick == waiting.end()) {
        note("instance " + std::to_string(instance) + " color-slot write of tag " + std::to_string(o.write_tag) +
             " with no retired quad outstanding, cycle " + std::to_string(cycle));
      } else {
        in.quads[*pick].written = cycle;
        waiting.erase(pick);
      }
    }
  }

  // Walks every chain in dispatch order with the latest end of the quads
  // before. Also checks the binding count against the tile commands, since
  // the slot wait rests on it.
  void finish(size_t partial_renders) {
    if (partial_renders) note("the slot-wait split assumes one render phase, " + std::to_string(partial_renders) +
                              " partial renders seen");
    for (int i = 0; i < insts_ && i < kMaxInstances; i++) {
      Instance &in = instances_[i];
      if (in.bind_cycles.size() != in.commands)
        note("instance " + std::to_string(i) + ": " + std::to_string(in.bind_cycles.size()) +
             " color-slot bindings for " + std::to_string(in.commands) + " tile commands");
      for (const auto &chain : in.chains) {
        uint64_t latest_end = 0;
        int64_t latest = -1;
        bool open = false;  // an earlier quad never ended
        for (size_t index : chain.second) {
          const Quad &q = in.quads[index];
          if (q.returned) classify(i, in, q, latest, latest_end, open);
          uint64_t end = q.no_write ? q.retired : q.written;
          if (!end) {
            open = true;
          } else if (end >= latest_end) {
            latest_end = end;
            latest = (int64_t)index;
          }
        }
      }
    }
  }

  static const char *kind_name(int kind) {
    return kind == kDiscarding ? "discarding states" : kind == kDepthWriting ? "depth-writing states" : "other states";
  }

 private:
  enum Port : uint8_t { kPortIdle = 0, kPortQuad = 1, kPortTileEnd = 2, kPortHeld = 3 };

  struct Quad {
    uint32_t tile      = 0;
    uint32_t position  = 0;
    uint32_t seq       = 0;
    uint16_t mask      = 0;
    uint8_t  state     = 0;
    uint8_t  tag       = 0;
    uint64_t dispatch  = 0;
    uint64_t returned  = 0;
    uint64_t retired   = 0;
    uint64_t written   = 0;
    uint64_t bound     = 0;
    uint16_t kept      = 0;  // covered samples left after discard
    bool     slot_wait = false;
    bool     no_write  = false;
    bool     late_killed = false;
  };
  struct Instance {
    std::vector<Quad> quads;
    int64_t by_tag[256];
    std::map<uint64_t, std::vector<size_t>> chains;  // quads per tile and position, in dispatch order
    std::deque<size_t> awaiting_retire[256];
    std::deque<size_t> awaiting_write[256];
    std::deque<std::pair<uint64_t, size_t>> late_due;  // cycle of the late result, quad
    std::map<uint32_t, uint32_t> command_of;
    size_t commands = 0;
    std::vector<uint64_t> bind_cycles;
    std::vector<uint64_t> return_cycles;
    std::vector<uint8_t> port;
    uint64_t slot_waiting = 0;
    Instance() {
      for (int64_t &t : by_tag) t = -1;
    }
  };

  static uint64_t key(const Quad &q) { return ((uint64_t)q.tile << 8) | q.position; }

  Kind kind_of(const Quad &q) const {
    const StateEntry *st = q.state < job_.states.size() ? &job_.states[q.state] : nullptr;
    return st && st->discard ? kDiscarding : st && (st->zout || (st->ztest && st->zwrite)) ? kDepthWriting : kPlain;
  }

  std::string describe(int instance, const Instance &in, const Quad &q, int64_t latest, uint64_t latest_end) const {
    uint64_t returns_before = 0;
    for (uint64_t r : in.return_cycles) returns_before += r <= q.returned && r + kTarget > q.returned;
    uint64_t counts[4] = {};
    uint64_t stop = q.retired ? q.retired : q.written;
    for (uint64_t c = q.returned + 1; c < stop && c < in.port.size(); c++) counts[in.port[c]]++;
    char text[640];
    int n = std::snprintf(
        text, sizeof text,
        "instance %d tag %u seq %u state %u (%s) tile (%u, %u) quad (%u, %u): dispatch %llu, return %llu, retire "
        "+%lld, write +%lld; slot bound at %llu; %llu returns in the 12 cycles up to it; between return and retire "
        "the retire port took %llu other quads and %llu tile ends, was held %llu cycles and idle %llu",
        instance, q.tag, q.seq, q.state, kind_name(kind_of(q)), q.tile & 255, q.tile >> 8, q.position & 15,
        q.position >> 4, (unsigned long long)q.dispatch, (unsigned long long)q.returned,
        q.retired ? (long long)(q.retired - q.returned) : -1LL, q.written ? (long long)(q.written - q.returned) : -1LL,
        (unsigned long long)q.bound, (unsigned long long)returns_before, (unsigned long long)counts[kPortQuad],
        (unsigned long long)counts[kPortTileEnd], (unsigned long long)counts[kPortHeld],
        (unsigned long long)counts[kPortIdle]);
    if (latest < 0) {
      std::snprintf(text + n, sizeof text - n, "; no earlier quad at its position");
    } else {
      const Quad &p = in.quads[(size_t)latest];
      bool before = latest_end <= q.returned;
      std::snprintf(text + n, sizeof text - n,
                    "; last earlier quad at its position tag %u seq %u %s, return %llu, retire %llu, write %llu, "
                    "its end %llu cycles %s this return",
                    p.tag, p.seq, p.late_killed ? "failing the late test" : p.no_write ? "with nothing to write" : "writing",
                    (unsigned long long)p.returned,
                    (unsigned long long)p.retired, (unsigned long long)p.written,
                    (unsigned long long)(before ? q.returned - latest_end : latest_end - q.returned),
                    before ? "before" : "after");
    }
    return text;
  }

  void classify(int instance, const Instance &in, const Quad &q, int64_t latest, uint64_t latest_end, bool open) {
    Kind kind = kind_of(q);
    Figures *both[2] = {&figures[kind], &total};
    for (Figures *f : both) {
      f->returned++;
      f->killed += q.late_killed;
    }
    if (!q.written) {
      for (Figures *f : both) f->unwritten++;
      return;
    }

    // Waited for a pending quad
    if (open || latest_end > q.returned) {
      if (open) {
        note("instance " + std::to_string(instance) + " tag " + std::to_string(q.tag) + " written at " +
             std::to_string(q.written) + " behind an earlier quad at its position that never ended");
        return;
      }
      // A quad with nothing to write is not held behind a parked one
      if (q.written < latest_end && !q.no_write) {
        note("instance " + std::to_string(instance) + " tag " + std::to_string(q.tag) + " written at " +
             std::to_string(q.written) + " before an earlier quad at its position ended at " +
             std::to_string(latest_end));
        return;
      }
      if (q.written < latest_end) {
        for (Figures *f : both) f->waited.add(0);
        return;
      }
      for (Figures *f : both) {
        bool worse = f->waited.quads == 0 || q.written - latest_end > f->waited.worst;
        f->waited.add(q.written - latest_end);
        if (worse) f->waited.worst_text = describe(instance, in, q, latest, latest_end);
      }
      return;
    }

    uint64_t wait = q.written - q.returned;
    if (q.slot_wait) {
      for (Figures *f : both) {
        f->slot_waits++;
        f->slot_wait_worst = std::max(f->slot_wait_worst, wait);
      }
      return;
    }
    bool after_kill = latest >= 0 && in.quads[(size_t)latest].late_killed && q.returned - latest_end <= kTarget;
    for (Figures *f : both) {
      bool worse = f->counted.quads == 0 || wait > f->counted.worst;
      f->counted.add(wait);
      if (worse) f->counted.worst_text = describe(instance, in, q, latest, latest_end);
      if (!after_kill) continue;
      worse = f->after_kill.quads == 0 || wait > f->after_kill.worst;
      f->after_kill.add(wait);
      if (worse) f->after_kill.worst_text = describe(instance, in, q, latest, latest_end);
    }
    if (wait > kTarget && misses.size() < kMissesKept) misses.push_back(describe(instance, in, q, latest, latest_end));
  }

  void note(const std::string &what) {
    if (errors.size() < 20) errors.push_back(what);
  }

  const Job &job_;
  int insts_;
  bool late_tests_;
  Instance instances_[kMaxInstances];
};

// -----------------------------------------------------------------------------
// Frame end: last return to the last resolved-color store
// -----------------------------------------------------------------------------
// Store addresses are told apart by the descriptor, which is read back from
// memory at the address written over APB.
class FrameEndProbe {
 public:
  struct Store {
    uint64_t cycle;
    uint64_t addr;
    int      instance;
  };

  std::vector<Store> stores;
  uint64_t desc_addr = 0;
  uint64_t last_return[kMaxInstances] = {};
  std::map<uint32_t, uint64_t> tile_last_return[kMaxInstances];

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle) {
    if (top.m_quad_tvalid && top.m_quad_tready)
      tile_of_tag_[instance][wide_get(top.m_quad_tdata, kDispTagLsb, 8)] =
          256 * (uint32_t)wide_get(top.m_quad_tdata, kDispTyLsb, 8) + (uint32_t)wide_get(top.m_quad_tdata, kDispTxLsb, 8);
    if (top.s_ret_tvalid && top.s_ret_tready) {
      uint32_t tile = tile_of_tag_[instance][wide_get(top.s_ret_tdata, kRetTagLsb, 8)];
      last_return[instance] = cycle;
      tile_last_return[instance][tile] = cycle;
    }
    if (top.m_axi_awvalid && top.m_axi_awready && (top.m_axi_awid & 15) == kStoreId)
      stores.push_back({cycle, (uint64_t)top.m_axi_awaddr, instance});
    if (instance == 0 && top.psel && top.penable && top.pwrite && top.pready) {
      if (top.paddr == QM_REG_DESC_HI) desc_addr = (desc_addr & 0xffffffffull) | ((uint64_t)(top.pwdata & 0xff) << 32);
      if (top.paddr == QM_REG_DESC_LO) desc_addr = (desc_addr & ~0xffffffffull) | (top.pwdata & ~0x7fu);
    }
  }

  struct Figures {
    uint64_t last_return    = 0;
    uint64_t last_color     = 0;
    uint64_t last_store     = 0;
    int64_t  color_end      = -1;  // last resolved-color AW after the last return
    int64_t  store_end      = -1;  // last store AW of any kind after the last return
    size_t   color_stores   = 0;
    size_t   other_stores   = 0;
  };

  Figures figures(const JobDesc &desc) const {
    Figures f;
    for (int i = 0; i < kMaxInstances; i++) f.last_return = std::max(f.last_return, last_return[i]);
    uint64_t color_end = desc.color_addr + (uint64_t)desc.pitch * desc.height;
    for (const Store &s : stores) {
      bool color = s.addr >= desc.color_addr && s.addr < color_end;
      (color ? f.color_stores : f.other_stores)++;
      if (color) f.last_color = std::max(f.last_color, s.cycle);
      f.last_store = std::max(f.last_store, s.cycle);
    }
    if (f.color_stores) f.color_end = (int64_t)f.last_color - (int64_t)f.last_return;
    if (!stores.empty()) f.store_end = (int64_t)f.last_store - (int64_t)f.last_return;
    return f;
  }

 private:
  uint32_t tile_of_tag_[kMaxInstances][256] = {};
};

// -----------------------------------------------------------------------------
// Window and cut tracking on the sideband
// -----------------------------------------------------------------------------
// Runs once per cycle over every active bundle. An instance is ahead when its
// winp is at or above the window limit, that is when the triangle waiting at
// its input may not be accepted. The cuts follow the harness rule: one per
// binning phase, taken in the first cycle every bundle shows active and
// frozen with a stop present.
class SidebandProbe {
 public:
  SidebandProbe(int insts, uint32_t window) : insts_(insts), window_(window) {}

  uint64_t ahead[kMaxInstances]      = {};
  uint64_t ahead_lagged[kMaxInstances] = {};  // winp at or above the limit of five cycles earlier
  uint64_t raised[kMaxInstances]     = {};  // winp above cutp, raised by a marker or a waiting triangle
  uint64_t longest_ahead[kMaxInstances] = {};
  uint64_t episodes[kMaxInstances]   = {};  // separate runs of cycles ahead
  uint32_t released_at[kMaxInstances] = {}; // lowest winp of the others when the longest run ended
  uint64_t active_from[kMaxInstances]  = {};
  uint64_t first_accept[kMaxInstances] = {};  // first cycle with a nonzero cutp
  std::vector<std::pair<uint64_t, uint32_t>> run_starts[kMaxInstances];  // first runs: start, then length
  uint32_t max_lead = 0;                    // largest cutp above the lowest winp of an instance still binning
  std::vector<uint32_t> cuts;
  int renders = 0;

  template <class Top>
  void sample(const std::vector<Top *> &tops) {
    int n = std::min<int>(insts_, (int)tops.size());
    bool all_active = n > 0, all_frozen = n > 0, all_ended = n > 0, any_stop = false, same_phase = true;
    uint64_t phase0 = wide_get(tops[0]->sb_out, kSbFieldPhase, 2);
    uint64_t low = ~0ull;
    uint32_t cut = 0;
    for (int i = 0; i < n; i++) {
      const Top &top = *tops[i];
      bool active = wide_get(top.sb_out, kSbFieldAct, 1) != 0;
      bool ended = wide_get(top.sb_out, kSbFieldEnded, 1) != 0;
      all_active &= active;
      all_frozen &= wide_get(top.sb_out, kSbFieldFroz, 1) != 0;
      all_ended &= ended;
      any_stop |= wide_get(top.sb_out, kSbFieldStop, 1) != 0;
      same_phase &= wide_get(top.sb_out, kSbFieldPhase, 2) == phase0;
      cut = std::max<uint32_t>(cut, (uint32_t)wide_get(top.sb_out, kSbFieldCutp, 32));
      if (!ended) low = std::min<uint64_t>(low, active ? wide_get(top.sb_out, kSbFieldWinp, 32) : 0);
    }
    uint64_t limit = low == ~0ull ? 0xffffffffull : std::min<uint64_t>(low + window_, 0xffffffffull);
    limits_[cycle_ % kLimitHistory] = limit;
    uint64_t limit_lagged = cycle_ >= kLimitLag ? limits_[(cycle_ - kLimitLag) % kLimitHistory] : 0;
    for (int i = 0; i < n; i++) {
      const Top &top = *tops[i];
      bool active = wide_get(top.sb_out, kSbFieldAct, 1) != 0;
      bool ended = wide_get(top.sb_out, kSbFieldEnded, 1) != 0;
      uint32_t winp = (uint32_t)wide_get(top.sb_out, kSbFieldWinp, 32);
      uint32_t cutp = (uint32_t)wide_get(top.sb_out, kSbFieldCutp, 32);
      ahead_lagged[i] += active && !ended && winp >= limit_lagged;
      bool is_ahead = active && !ended && winp >= limit;
      ahead[i] += is_ahead;
      episodes[i] += is_ahead && !run_[i];
      if (is_ahead && !run_[i] && episodes[i] <= 4) run_starts[i].push_back({cycle_, (uint32_t)limit});
      if (!is_ahead && run_[i] && episodes[i] <= 4) run_starts[i].back().second = (uint32_t)run_[i];
      if (!is_ahead && run_[i] && run_[i] >= longest_ahead[i]) {
        uint64_t others = ~0ull;
        for (int j = 0; j < n; j++)
          if (j != i && !wide_get(tops[j]->sb_out, kSbFieldEnded, 1))
            others = std::min<uint64_t>(others, wide_get(tops[j]->sb_out, kSbFieldWinp, 32));
        released_at[i] = (uint32_t)others;
      }
      run_[i] = is_ahead ? run_[i] + 1 : 0;
      longest_ahead[i] = std::max(longest_ahead[i], run_[i]);
      raised[i] += active && !ended && winp > cutp;
      if (active && !active_from[i]) active_from[i] = cycle_;
      if (cutp && !first_accept[i]) first_accept[i] = cycle_;
      if (active && low != ~0ull && cutp > low) max_lead = std::max<uint32_t>(max_lead, (uint32_t)(cutp - low));
    }

    cycle_++;
    bool binning = barriers_ % 2 == 0 && (int)cuts.size() == barriers_ / 2;
    if (all_active && all_frozen && any_stop && binning) cuts.push_back(cut);
    if (all_active && same_phase && phase0 != phase_) {
      phase_ = phase0;
      if (barriers_++ % 2 == 0) {
        renders++;
        int epoch = (barriers_ - 1) / 2;
        bool partial = any_stop && !all_ended;
        if (!partial && (int)cuts.size() == epoch + 1) cuts.pop_back();
      }
    }
  }

 private:
  // A counted wait shows at the sideband two cycles late, against a limit
  // that the instance applied from bundles three cycles older still
  static constexpr uint64_t kLimitLag = 5;
  static constexpr uint64_t kLimitHistory = 8;

  int insts_;
  uint32_t window_;
  uint64_t limits_[kLimitHistory] = {};
  uint64_t run_[kMaxInstances] = {};
  uint64_t cycle_ = 0;
  int barriers_ = 0;
  uint64_t phase_ = 0;
};

}  // namespace qm
