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
constexpr int kDispStateLsb = 40;
constexpr int kDispTxLsb    = 48;
constexpr int kDispTyLsb    = 56;
constexpr int kDispQxLsb    = 64;
constexpr int kDispQyLsb    = 68;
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
  bool    retire      = false;
  uint8_t retire_tag  = 0;
  bool    bind        = false;
  bool    slot_wait   = false;
};

// QM_RT_KIND_LSB, QM_RT_TAG_LSB and QM_KIND_TRI of qm_defs.vh
constexpr int kRtKindLsb = 0;
constexpr int kRtTagLsb  = 3;

template <class Root, class = void>
struct HasSlotWaitObs : std::false_type {};
template <class Root>
struct HasSlotWaitObs<Root, std::void_t<decltype(std::declval<Root &>().qm_top__DOT__or_ax_slot_wait)>>
    : std::true_type {};

template <class Root>
void observe_root(const Root *root, Observed &o) {
  if constexpr (HasSlotWaitObs<Root>::value) o.slot_wait = root->qm_top__DOT__or_ax_slot_wait != 0;
  if constexpr (HasWriteObs<Root>::value) {
    o.have_write = true;
    o.write = root->qm_top__DOT__bl_obs_write_valid != 0;
    o.write_tag = (uint8_t)root->qm_top__DOT__bl_obs_write_tag;
  }
  o.retire = root->qm_top__DOT__or_rt_valid && root->qm_top__DOT__zs_rt_ready &&
             root->qm_top__DOT__bl_rt_ready && wide_get(root->qm_top__DOT__or_rt_data, kRtKindLsb, 3) == 0;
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
// A quad counts when every quad dispatched before it at the same tile and
// quad position had returned before it, as seen on the two streams, and its
// tile held a color slot at the return. Tiles are bound to slots in the order
// of their tile commands, which the reference model gives, so the k-th
// binding of a render phase is the k-th command.
class BlendProbe {
 public:
  static constexpr int kBuckets = 32;
  enum Kind { kPlain = 0, kDiscarding = 1, kDepthWriting = 2, kKinds = 3 };

  struct Figures {
    uint64_t returned   = 0;
    uint64_t counted    = 0;
    uint64_t behind     = 0;  // an earlier quad at the position still out
    uint64_t slot_waits = 0;
    uint64_t unwritten  = 0;
    uint64_t worst      = 0;
    uint64_t histogram[kBuckets] = {};
    std::string worst_text;
    uint64_t slot_wait_worst = 0;
  };

  BlendProbe(const Job &job, int insts) : job_(job), insts_(insts) {
    RefModel plain(job);
    plain.run();
    for (int i = 0; i < insts && i < kMaxInstances; i++) {
      for (const TileCommand &c : plain.tile_commands(i, 0)) {
        instances_[i].command_of[c.tile] = (uint32_t)instances_[i].commands;
        instances_[i].commands++;
      }
    }
  }

  Figures figures[kKinds];
  uint64_t slot_wait_cycles = 0;  // or_ax_slot_wait high
  uint64_t slot_wait_seen   = 0;  // some return marked as waiting for its slot is not yet retired
  std::vector<std::string> errors;
  bool observed_write = false;

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle) {
    Instance &in = instances_[instance];
    Observed o = observe(top);
    observed_write = o.have_write;

    if (o.bind) in.bind_cycles.push_back(cycle);
    slot_wait_cycles += o.slot_wait;
    if (in.slot_waiting) slot_wait_seen++;

    if (top.m_quad_tvalid && top.m_quad_tready) {
      Quad q;
      uint8_t tag = (uint8_t)wide_get(top.m_quad_tdata, kDispTagLsb, 8);
      q.tile = 256 * (uint32_t)wide_get(top.m_quad_tdata, kDispTyLsb, 8) +
               (uint32_t)wide_get(top.m_quad_tdata, kDispTxLsb, 8);
      q.position = 16 * (uint32_t)wide_get(top.m_quad_tdata, kDispQyLsb, 4) +
                   (uint32_t)wide_get(top.m_quad_tdata, kDispQxLsb, 4);
      q.state = (uint8_t)wide_get(top.m_quad_tdata, kDispStateLsb, 8);
      q.dispatch = cycle;
      q.tag = tag;
      size_t index = in.quads.size();
      in.quads.push_back(q);
      in.by_tag[tag] = (int64_t)index;
      in.out[key(q)].insert(index);
    }

    if (top.s_ret_tvalid && top.s_ret_tready) {
      uint8_t tag = (uint8_t)wide_get(top.s_ret_tdata, kRetTagLsb, 8);
      int64_t index = in.by_tag[tag];
      if (index >= 0 && !in.quads[index].returned) {
        Quad &q = in.quads[index];
        q.returned = cycle;
        q.discards = wide_get(top.s_ret_tdata, kRetDiscLsb, 4) != 0;
        std::set<size_t> &chain = in.out[key(q)];
        chain.erase((size_t)index);
        q.clear = chain.empty() || *chain.begin() > (size_t)index;
        auto command = in.command_of.find(q.tile);
        if (command == in.command_of.end()) {
          note("instance " + std::to_string(instance) + " dispatched a quad of tile " + std::to_string(q.tile) +
               " that has no tile command");
        } else {
          size_t k = command->second;
          q.slot_wait = k >= in.bind_cycles.size() || in.bind_cycles[k] >= cycle;
          if (q.slot_wait) in.slot_waiting++;
        }
        // An entry left from the tag's previous quad never saw its write,
        // which comes long before the tag can return again
        in.awaiting_retire[tag].clear();
        in.awaiting_write[tag].clear();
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
        waiting.pop_front();
      }
    }
    if (o.write) {
      std::deque<size_t> &waiting = in.awaiting_write[o.write_tag];
      if (waiting.empty()) {
        note("instance " + std::to_string(instance) + " color-slot write of tag " + std::to_string(o.write_tag) +
             " with no return outstanding, cycle " + std::to_string(cycle));
      } else {
        in.quads[waiting.front()].written = cycle;
        waiting.pop_front();
      }
    }
  }

  // Figures per kind of state; also checks the binding count against the
  // tile commands, since the slot wait rests on it
  void finish(size_t partial_renders) {
    if (partial_renders) note("the slot-wait split assumes one render phase, " + std::to_string(partial_renders) +
                              " partial renders seen");
    for (int i = 0; i < insts_ && i < kMaxInstances; i++) {
      Instance &in = instances_[i];
      if (in.bind_cycles.size() != in.commands)
        note("instance " + std::to_string(i) + ": " + std::to_string(in.bind_cycles.size()) +
             " color-slot bindings for " + std::to_string(in.commands) + " tile commands");
      for (const Quad &q : in.quads) {
        if (!q.returned) continue;
        const StateEntry *st = q.state < job_.states.size() ? &job_.states[q.state] : nullptr;
        Kind kind = st && st->discard ? kDiscarding : st && (st->zout || (st->ztest && st->zwrite)) ? kDepthWriting
                                                                                                    : kPlain;
        Figures &f = figures[kind];
        f.returned++;
        if (!q.clear) {
          f.behind++;
          continue;
        }
        if (!q.written) {
          f.unwritten++;
          continue;
        }
        uint64_t wait = q.written - q.returned;
        if (q.slot_wait) {
          f.slot_waits++;
          f.slot_wait_worst = std::max(f.slot_wait_worst, wait);
          continue;
        }
        f.counted++;
        f.histogram[std::min<uint64_t>(wait, kBuckets - 1)]++;
        if (wait > f.worst || f.worst_text.empty()) {
          f.worst = wait;
          uint64_t returns_before = 0;
          for (const Quad &other : in.quads)
            if (other.returned && other.returned <= q.returned && other.returned + 12 > q.returned) returns_before++;
          char text[240];
          std::snprintf(text, sizeof text,
                        "instance %d tag %u tile (%u, %u) quad %u: return %llu, retire +%lld, write +%llu, "
                        "%llu returns in the 12 cycles up to it",
                        i, q.tag, q.tile & 255, q.tile >> 8, q.position, (unsigned long long)q.returned,
                        q.retired ? (long long)(q.retired - q.returned) : -1LL, (unsigned long long)wait,
                        (unsigned long long)returns_before);
          f.worst_text = text;
        }
      }
    }
  }

  static const char *kind_name(int kind) {
    return kind == kDiscarding ? "discarding states" : kind == kDepthWriting ? "depth-writing states" : "other states";
  }

 private:
  struct Quad {
    uint32_t tile      = 0;
    uint32_t position  = 0;
    uint8_t  state     = 0;
    uint8_t  tag       = 0;
    uint64_t dispatch  = 0;
    uint64_t returned  = 0;
    uint64_t retired   = 0;
    uint64_t written   = 0;
    bool     clear     = false;
    bool     slot_wait = false;
    bool     discards  = false;
  };
  struct Instance {
    std::vector<Quad> quads;
    int64_t by_tag[256];
    std::map<uint64_t, std::set<size_t>> out;  // unreturned quads per tile and position
    std::deque<size_t> awaiting_retire[256];
    std::deque<size_t> awaiting_write[256];
    std::map<uint32_t, uint32_t> command_of;
    size_t commands = 0;
    std::vector<uint64_t> bind_cycles;
    uint64_t slot_waiting = 0;
    Instance() {
      for (int64_t &t : by_tag) t = -1;
    }
  };

  static uint64_t key(const Quad &q) { return ((uint64_t)q.tile << 8) | q.position; }

  void note(const std::string &what) {
    if (errors.size() < 20) errors.push_back(what);
  }

  const Job &job_;
  int insts_;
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
