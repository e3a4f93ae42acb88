// =============================================================================
// qm_store_order.h : tile store order against tile completion
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "qm_measure.h"
#include "qm_ref.h"
#include "qm_store_addr.h"
#include "qm_shader_tb.h"
#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Late quads
// -----------------------------------------------------------------------------
// The first quad of a tile is held back by the shader model in one tile in
// three, and always in the second tile of each instance, so that the tiles
// behind it complete first.
struct LateQuads {
  uint64_t seed     = 1;
  uint32_t one_in   = 3;
  uint32_t hold_min = 2000;
  uint32_t hold_max = 10000;
};

// Kind field of the retire stream in the cycle of a handshake
template <class Top>
uint32_t retired_kind(const Top &top) {
#ifndef QM_TB_MOCK
  return (uint32_t)wide_get(top.rootp->qm_top__DOT__or_rt_data, kRtKindLsb, 3);
#else
  (void)top;
  return 0;
#endif
}

// -----------------------------------------------------------------------------
// Probe
// -----------------------------------------------------------------------------
class StoreOrderProbe {
 public:
  enum Kind { kResolved = kSurfaceResolved, kSamples = kSurfaceSamples, kZs = kSurfaceZs, kKinds = kSurfaces };

  struct Visit {
    uint32_t tile           = 0;
    uint64_t render         = 0;
    uint64_t quads          = 0;
    uint64_t out            = 0;   // quads dispatched and not yet returned
    uint64_t last_return    = 0;
    uint64_t last_retire    = 0;
    uint64_t retires        = 0;
    uint64_t retired_late   = 0;   // quads retired after the last return of the tile
    uint64_t store_retires  = 0;   // quads retired by the first store
    bool     late           = false;
    uint64_t first          = ~0ull;
    uint64_t last           = 0;
    int      last_kind      = -1;
    uint64_t bursts[kKinds] = {};
    uint64_t beats[kKinds]  = {};
  };

  struct Burst {
    uint64_t cycle;
    int      kind;
    size_t   visit;
  };

  struct Figures {
    uint64_t tiles_stored   = 0;
    uint64_t late_quads     = 0;
    uint64_t overtaken      = 0;   // tiles with quads stored after a later tile with quads
    uint64_t most_ahead     = 0;   // most tiles stored ahead of one overtaken tile
    uint64_t passed_copies  = 0;   // tiles whose stores began before the last copy burst of the tile before
    uint64_t most_passing   = 0;   // bursts of tile n + 1 before the last burst of tile n
    uint64_t returned_first = 0;   // overtaken tiles whose last quad returned before that of a tile passing them
    uint64_t return_lead    = 0;   // most cycles by which it returned first
    uint64_t drain          = 0;   // most quads of such a tile retired after its last return
    uint64_t silent_quads   = 0;   // quads with no sample to write
    uint64_t least_margin   = ~0ull;   // fewest cycles by which an overtaken tile completed after a tile passing it
  };

  std::vector<std::string> errors;

  // Set once the retire, late-result and slot-write nets have been read,
  // since neither the completion of a tile nor the writes of its quads can
  // be checked without them
  bool observed = false;

  StoreOrderProbe(const LateQuads &late, const std::vector<StateEntry> &states) : late_(late), states_(states) {}

  uint64_t retime(int instance, const QuadDispatch &q, uint64_t due) {
    if (instance >= kMaxInstances) return due;
    Lane &lane = lanes_[instance];
    uint32_t tile = 256u * q.ty + q.tx;
    if (lane.dispatched_any && tile == lane.dispatch_tile) return due;
    lane.dispatched_any = true;
    lane.dispatch_tile = tile;
    uint64_t draw = mix(late_.seed * 0x9e3779b97f4a7c15ull + (uint64_t)instance * 0x100000001b3ull +
                        (uint64_t)lane.tile_starts++ * 0xbf58476d1ce4e5b9ull + tile);
    if (lane.tile_starts != 2 && draw % late_.one_in) return due;
    lane.late_tags.insert(q.tag);
    uint32_t span = late_.hold_max - late_.hold_min + 1;
    return std::max(due, q.cycle + late_.hold_min + (draw >> 20) % span);
  }

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle, const JobDesc &desc) {
    if (instance >= kMaxInstances || !top.rst_n) return;
    Lane &lane = lanes_[instance];

    phase(instance, cycle, (uint32_t)wide_get(top.sb_out, kSbFieldPhase, 2));
    if (top.m_quad_tvalid && top.m_quad_tready)
      dispatch(instance, cycle, (uint8_t)wide_get(top.m_quad_tdata, kDispTagLsb, 8),
               256u * (uint32_t)wide_get(top.m_quad_tdata, kDispTyLsb, 8) +
                   (uint32_t)wide_get(top.m_quad_tdata, kDispTxLsb, 8),
               (uint16_t)wide_get(top.m_quad_tdata, kDispMaskLsb, 16),
               (uint8_t)wide_get(top.m_quad_tdata, kDispStateLsb, 8));
    if (top.s_ret_tvalid && top.s_ret_tready)
      quad_return(instance, cycle, (uint8_t)wide_get(top.s_ret_tdata, kRetTagLsb, 8),
                  (unsigned)wide_get(top.s_ret_tdata, kRetDiscLsb, 4));

    // Retires, late results and slot writes through the probe nets
    Observed o = observe(top);
    observed = o.have_retire && o.have_late && o.have_write;
    if (o.retire) retire(instance, cycle, o.retire_tag);
    if (o.late) late_result(instance, cycle, o.late_pass);
    late_check(instance, cycle);
    if (o.write) slot_write(instance, cycle, o.write_tag);
    if (o.rt_taken && !o.retire) lane.tokens.push_back({cycle, retired_kind(top)});
    if (o.bind) lane.bind_cycles.push_back({lane.steps / 2, cycle});

    // Tile stores
    if (top.m_axi_awvalid && top.m_axi_awready && (top.m_axi_awid & 15) == kStoreId) {
      int kind = -1;
      uint32_t tile = 0;
      if (store_locate(desc, top.m_axi_awaddr, kind, tile)) {
        store(instance, cycle, kind, tile, (uint64_t)(top.m_axi_awlen & 3) + 1);
      } else {
        lane.stores_open++;
        note(who(instance, cycle) + "tile store at 0x" + store_hex(top.m_axi_awaddr) + " outside every surface");
      }
    }
    if (top.m_axi_bvalid && top.m_axi_bready && (top.m_axi_bid & 15) == kStoreId) store_response(instance, cycle);
    if (top.irq) job_done(instance, cycle);
  }

  // ---------------------------------------------------------------------------
  // Events, from the ports and probe nets or from a fabricated case
  // ---------------------------------------------------------------------------
  // Phase steps, a render at every odd step. A render ends at the step after
  // it, once every store has its B response.
  void phase(int instance, uint64_t cycle, uint32_t value) {
    Lane &lane = lanes_[instance];
    if (value == lane.phase_value) return;
    lane.phase_value = value;
    if (lane.steps % 2 == 1 && lane.stores_open)
      note(who(instance, cycle) + std::to_string(lane.stores_open) +
           " tile stores without a B response at the end of render " + std::to_string(lane.steps / 2));
    lane.steps++;
  }

  void dispatch(int instance, uint64_t cycle, uint8_t tag, uint32_t tile, uint16_t mask, uint8_t state) {
    Lane &lane = lanes_[instance];
    size_t v = visit(lane, lane.steps / 2, tile);
    Visit &entry = lane.visits[v];
    entry.quads++;
    entry.out++;
    entry.late |= lane.late_tags.count(tag) > 0;
    lane.late_tags.erase(tag);
    Quad q;
    q.visit = v;
    q.mask = mask;
    q.state = state;
    lane.quads.push_back(q);
    lane.by_tag[tag] = lane.quads.size() - 1;
    lane.retire_queue[tag].push_back(lane.quads.size() - 1);
    if (entry.first != ~0ull)
      note(who(instance, cycle) + "quad of tile " + store_tile_name(tile) + " dispatched after its first store");
  }

  // A discard on a state that may not discard leaves the whole quad
  // unwritten
  void quad_return(int instance, uint64_t cycle, uint8_t tag, unsigned discard) {
    Lane &lane = lanes_[instance];
    auto found = lane.by_tag.find(tag);
    if (found == lane.by_tag.end()) return;
    Quad &q = lane.quads[found->second];
    lane.by_tag.erase(found);
    Visit &entry = lane.visits[q.visit];
    entry.out--;
    entry.last_return = cycle;
    bool discards = q.state < states_.size() && states_[q.state].discard;
    q.kept = q.mask;
    for (int p = 0; p < 4; p++)
      if ((discard >> p) & 1) q.kept &= (uint16_t)~(15u << (4 * p));
    if (discard && !discards) q.kept = 0;
  }

  // A quad ends at its retire handshake, written or not, and its tile
  // completes at the retire of its last quad
  void retire(int instance, uint64_t cycle, uint8_t tag) {
    Lane &lane = lanes_[instance];
    if (lane.retire_queue[tag].empty()) return;
    size_t index = lane.retire_queue[tag].front();
    lane.retire_queue[tag].pop_front();
    Quad &q = lane.quads[index];
    q.retired = cycle;
    lane.late_due.push_back({cycle + BlendProbe::kLateLat, index});
    lane.awaiting_write[tag].push_back(index);
    Visit &entry = lane.visits[q.visit];
    entry.last_retire = cycle;
    entry.retires++;
    entry.retired_late += entry.out == 0 && entry.last_return < cycle;
  }

  // The late result of the quad retired QM_LATE_LAT cycles before
  void late_result(int instance, uint64_t cycle, uint16_t pass) {
    Lane &lane = lanes_[instance];
    if (lane.late_due.empty() || lane.late_due.front().first != cycle) {
      note(who(instance, cycle) + "late result with no quad retired " + std::to_string(BlendProbe::kLateLat) +
           " cycles before");
      return;
    }
    Quad &q = lane.quads[lane.late_due.front().second];
    lane.late_due.pop_front();
    q.kept &= pass;
  }

  void late_check(int instance, uint64_t cycle) {
    Lane &lane = lanes_[instance];
    while (!lane.late_due.empty() && lane.late_due.front().first < cycle) {
      note(who(instance, cycle) + "no late result for the quad retired at " +
           std::to_string(lane.late_due.front().first - BlendProbe::kLateLat));
      lane.late_due.pop_front();
    }
  }

  // A write belongs to the quad of its tag retired kWriteLat cycles before,
  // or else to the oldest retired one, which was parked
  void slot_write(int instance, uint64_t cycle, uint8_t tag) {
    Lane &lane = lanes_[instance];
    std::deque<size_t> &waiting = lane.awaiting_write[tag];
    auto pick = waiting.begin();
    for (auto it = waiting.begin(); it != waiting.end(); ++it)
      if (lane.quads[*it].retired + BlendProbe::kWriteLat == cycle) {
        pick = it;
        break;
      }
    if (pick == waiting.end()) {
      note(who(instance, cycle) + "slot write of tag " + std::to_string(tag) + " with no retired quad outstanding");
      return;
    }
    lane.quads[*pick].written = cycle;
    waiting.erase(pick);
  }

  void store(int instance, uint64_t cycle, int kind, uint32_t tile, uint64_t beats) {
    Lane &lane = lanes_[instance];
    lane.stores_open++;
    if (lane.done_cycle) note(who(instance, cycle) + "tile store after the job-done interrupt");
    size_t v = visit(lane, lane.steps / 2, tile);
    Visit &entry = lane.visits[v];
    if (entry.first == ~0ull) {
      entry.first = cycle;
      if (entry.out)
        note(who(instance, cycle) + "first store of tile " + store_tile_name(tile) + " with " +
             std::to_string(entry.out) + " of its quads still at the shader");
      entry.store_retires = entry.retires;
    }
    entry.last = cycle;
    entry.last_kind = kind;
    entry.bursts[kind]++;
    entry.beats[kind] += beats;
    lane.bursts.push_back({cycle, kind, v});
  }

  void store_response(int instance, uint64_t cycle) {
    Lane &lane = lanes_[instance];
    if (!lane.stores_open) note(who(instance, cycle) + "tile store B response without a store outstanding");
    else lane.stores_open--;
    lane.last_b = cycle;
  }

  void job_done(int instance, uint64_t cycle) {
    Lane &lane = lanes_[instance];
    if (lane.done_cycle || lane.steps == 0) return;
    lane.done_cycle = cycle;
    if (lane.stores_open) note(who(instance, cycle) + "job-done interrupt with tile stores outstanding");
  }

  // The rules of the store order, render by render, against the model's
  // tiles of each render
  bool check(int insts, const RefModel &model, const JobDesc &desc) {
    bool final_stores = (desc.flags & (kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs)) != 0;
    uint64_t full[kKinds] = {0, (desc.format == kFormatRgba8 ? 16384u : 32768u) / 32u, 16384u / 32u};
    if (!observed) note("retire, late-result and slot-write nets are not readable in this build of qm_top");
    for (int i = 0; i < insts && i < kMaxInstances; i++) {
      Lane &lane = lanes_[i];
      Figures &f = figures_[i];
      std::string who = "instance " + std::to_string(i) + " ";
      check_writes(lane, who, f);

      for (int e = 0; e < model.epochs(); e++) {
        bool partial = e < model.epochs() - 1;
        std::vector<TileCommand> commands = model.tile_commands(i, e);
        std::map<uint32_t, uint32_t> scan;
        for (const TileCommand &c : commands) scan[c.tile] = (uint32_t)scan.size();

        // Kinds every tile of the render stores
        bool want[kKinds] = {!partial && (desc.flags & kFlagStoreColor) != 0,
                             partial || (desc.flags & kFlagStoreSamp) != 0, partial || (desc.flags & kFlagStoreZs) != 0};
        bool stores = partial || final_stores;

        std::vector<size_t> stored;
        for (size_t v = 0; v < lane.visits.size(); v++) {
          const Visit &entry = lane.visits[v];
          if (entry.render != (uint64_t)e || entry.first == ~0ull) continue;
          stored.push_back(v);
          if (!scan.count(entry.tile)) note(who + "stored tile " + store_tile_name(entry.tile) + " not in render " +
                                                   std::to_string(e));
        }
        for (const TileCommand &c : commands) {
          const Visit *entry = find(lane, (uint64_t)e, c.tile);
          bool seen = entry && entry->first != ~0ull;
          if (seen != stores) {
            note(who + "tile " + store_tile_name(c.tile) + (seen ? " stored" : " not stored") + " in render " +
                 std::to_string(e));
            continue;
          }
          if (!seen) continue;
          if (entry->store_retires != entry->quads)
            note(who + "first store of tile " + store_tile_name(c.tile) + " at cycle " + std::to_string(entry->first) +
                 " with " + std::to_string(entry->store_retires) + " of its " + std::to_string(entry->quads) +
                 " quads retired");
          for (int k = 0; k < kKinds; k++) {
            if (want[k] != (entry->bursts[k] > 0))
              note(who + "tile " + store_tile_name(c.tile) + " of render " + std::to_string(e) + " has " +
                   std::to_string(entry->bursts[k]) + " " + store_kind_name(k) + " bursts");
            else if (want[k] && k != kResolved && entry->beats[k] != full[k])
              note(who + "tile " + store_tile_name(c.tile) + " of render " + std::to_string(e) + " stored " +
                   std::to_string(entry->beats[k]) + " " + store_kind_name(k) + " beats, not " + std::to_string(full[k]));
          }
        }
        f.tiles_stored += stored.size();

        std::vector<size_t> counted;
        size_t before = errors.size();
        if (count_order(lane, (uint64_t)e, stored, counted, who)) {
          check_window(lane, counted, who, f);
          check_overtakes(lane, counted, scan, who, f);
        }
        if (errors.size() > before) dump(lane, counted.empty() ? stored : counted, scan, i, e);
      }

      if (lane.done_cycle && lane.last_b >= lane.done_cycle)
        note(who + "tile store B response at cycle " + std::to_string(lane.last_b) +
             ", not before the job-done interrupt at " + std::to_string(lane.done_cycle));
      if (!lane.done_cycle) note(who + "no job-done interrupt seen");
      for (const Visit &entry : lane.visits) f.late_quads += entry.late;
    }
    return errors.empty();
  }

  const Figures &figures(int instance) const { return figures_[instance]; }

  void print(int insts) const {
    for (int i = 0; i < insts && i < kMaxInstances; i++) {
      const Figures &f = figures_[i];
      std::printf("store order, instance %d: %llu tiles stored, %llu held quads, %llu tiles overtaken, at most %llu "
                  "tiles ahead of one, %llu tiles storing before the last copy burst of the tile before, at most "
                  "%llu bursts ahead\n",
                  i, (unsigned long long)f.tiles_stored, (unsigned long long)f.late_quads,
                  (unsigned long long)f.overtaken, (unsigned long long)f.most_ahead,
                  (unsigned long long)f.passed_copies, (unsigned long long)f.most_passing);
      std::printf("  %llu overtaken tiles had their last quad back before a tile that passed them, by up to %llu "
                  "cycles, and retired up to %llu quads after it\n",
                  (unsigned long long)f.returned_first, (unsigned long long)f.return_lead,
                  (unsigned long long)f.drain);
      std::printf("  %llu quads with no sample to write, overtaken tiles completed at least %s cycles after a tile "
                  "passing them\n",
                  (unsigned long long)f.silent_quads,
                  f.least_margin == ~0ull ? "none" : std::to_string(f.least_margin).c_str());
    }
  }

 private:
  struct Quad {
    size_t   visit     = 0;
    uint16_t mask      = 0;
    uint16_t kept      = 0;   // covered samples left after discard and the late test
    uint8_t  state     = 0;
    uint64_t retired   = 0;
    uint64_t written   = 0;
  };

  struct Lane {
    uint32_t phase_value = 0;
    uint64_t steps       = 0;
    std::vector<Visit> visits;
    std::map<std::pair<uint64_t, uint32_t>, size_t> index;
    std::vector<Quad> quads;
    std::map<uint8_t, size_t> by_tag;       // quads at the shader
    std::deque<size_t> retire_queue[256];   // a tag can be dispatched again before its quad retires
    std::deque<size_t> awaiting_write[256];
    std::deque<std::pair<uint64_t, size_t>> late_due;   // cycle of the late result, quad
    std::vector<std::pair<uint64_t, uint32_t>> tokens;   // retired tokens: cycle, kind
    std::vector<std::pair<uint64_t, uint64_t>> bind_cycles;   // render, cycle
    std::set<uint8_t> late_tags;
    std::vector<Burst> bursts;
    uint64_t stores_open = 0;
    uint64_t last_b      = 0;
    uint64_t done_cycle  = 0;
    bool     dispatched_any = false;
    uint32_t dispatch_tile  = 0;
    uint64_t tile_starts    = 0;
  };

  // The tiles of a failing render in the order counted, or stored
  void dump(const Lane &lane, const std::vector<size_t> &order, const std::map<uint32_t, uint32_t> &scan, int instance,
            int render) const {
    std::printf("tiles of instance %d, render %d: tile, scan index, quads, held, last return, slot bound, last "
                "retire, quads retired after the last return, stores (first, last, bursts) resolved, samples, "
                "D24S8\n",
                instance, render);
    std::vector<uint64_t> bound;
    for (const auto &b : lane.bind_cycles)
      if (b.first == (uint64_t)render) bound.push_back(b.second);
    for (size_t v : order) {
      const Visit &entry = lane.visits[v];
      uint32_t index = scan.count(entry.tile) ? scan.at(entry.tile) : ~0u;
      uint64_t first[kKinds] = {}, last[kKinds] = {};
      for (const Burst &b : lane.bursts)
        if (b.visit == v) {
          if (!first[b.kind]) first[b.kind] = b.cycle;
          last[b.kind] = b.cycle;
        }
      std::printf("  %-10s %3d %6llu %d %8llu %8llu %8llu %6llu", store_tile_name(entry.tile).c_str(), (int)index,
                  (unsigned long long)entry.quads, entry.late ? 1 : 0, (unsigned long long)entry.last_return,
                  (unsigned long long)(index < bound.size() ? bound[index] : 0), (unsigned long long)entry.last_retire,
                  (unsigned long long)entry.retired_late);
      for (int k = 0; k < kKinds; k++)
        std::printf("  %llu %llu %llu", (unsigned long long)first[k], (unsigned long long)last[k],
                    (unsigned long long)entry.bursts[k]);
      std::printf("\n");
    }
    std::printf("  tokens retired (cycle/kind):");
    for (const auto &t : lane.tokens) std::printf(" %llu/%u", (unsigned long long)t.first, t.second);
    std::printf("\n");
  }

  static uint64_t mix(uint64_t x) {
    x ^= x >> 30;
    x *= 0xbf58476d1ce4e5b9ull;
    x ^= x >> 27;
    x *= 0x94d049bb133111ebull;
    return x ^ (x >> 31);
  }

  static size_t visit(Lane &lane, uint64_t render, uint32_t tile) {
    auto key = std::make_pair(render, tile);
    auto found = lane.index.find(key);
    if (found != lane.index.end()) return found->second;
    Visit v;
    v.tile = tile;
    v.render = render;
    lane.visits.push_back(v);
    lane.index.emplace(key, lane.visits.size() - 1);
    return lane.visits.size() - 1;
  }

  static const Visit *find(const Lane &lane, uint64_t render, uint32_t tile) {
    auto found = lane.index.find(std::make_pair(render, tile));
    return found == lane.index.end() ? nullptr : &lane.visits[found->second];
  }

  // Rule 1: the bursts of each kind name the tiles in one order, the same
  // for every kind. Ties between tiles that share no kind go by first burst.
  bool count_order(const Lane &lane, uint64_t render, const std::vector<size_t> &stored, std::vector<size_t> &counted,
                   const std::string &who) {
    std::map<size_t, std::set<size_t>> after;
    std::map<size_t, int> before;
    for (size_t v : stored) before[v] = 0;
    for (int k = 0; k < kKinds; k++) {
      std::vector<size_t> order;
      std::set<size_t> closed;
      for (const Burst &b : lane.bursts) {
        if (b.kind != k || lane.visits[b.visit].render != render) continue;
        if (!order.empty() && order.back() == b.visit) continue;
        if (closed.count(b.visit)) {
          note(who + store_kind_name(k) + " burst of tile " + store_tile_name(lane.visits[b.visit].tile) + " at cycle " +
               std::to_string(b.cycle) + " after a burst of tile " + store_tile_name(lane.visits[order.back()].tile));
          return false;
        }
        if (!order.empty()) {
          closed.insert(order.back());
          if (after[order.back()].insert(b.visit).second) before[b.visit]++;
        }
        order.push_back(b.visit);
      }
    }
    while (counted.size() < stored.size()) {
      size_t pick = ~(size_t)0;
      for (const auto &entry : before)
        if (entry.second == 0 && (pick == ~(size_t)0 || lane.visits[entry.first].first < lane.visits[pick].first))
          pick = entry.first;
      if (pick == ~(size_t)0) {
        note(who + "store kinds of render " + std::to_string(render) + " take the tiles in different orders");
        return false;
      }
      before.erase(pick);
      counted.push_back(pick);
      for (size_t next : after[pick]) before[next]--;
    }
    return true;
  }

  // Rules 2 and 3: every burst of tile n before the first of tile n + 2, and
  // before the last burst of tile n no more bursts of later tiles than tile
  // n + 1 has of the two other kinds
  void check_window(const Lane &lane, const std::vector<size_t> &counted, const std::string &who, Figures &f) {
    for (size_t n = 0; n + 1 < counted.size(); n++) {
      const Visit &tile = lane.visits[counted[n]], &next = lane.visits[counted[n + 1]];
      if (n + 2 < counted.size() && lane.visits[counted[n + 2]].first <= tile.last)
        note(who + "first store of tile " + store_tile_name(lane.visits[counted[n + 2]].tile) + " at cycle " +
             std::to_string(lane.visits[counted[n + 2]].first) + " before the last store of tile " +
             store_tile_name(tile.tile) + " at " + std::to_string(tile.last) + ", two places ahead of it");
      uint64_t ahead = 0;
      for (const Burst &b : lane.bursts)
        if (b.cycle < tile.last && std::find(counted.begin() + (long)n + 1, counted.end(), b.visit) != counted.end())
          ahead++;
      uint64_t allowed = 0;
      for (int k = 0; k < kKinds; k++)
        if (k != tile.last_kind) allowed += next.bursts[k];
      if (ahead > allowed)
        note(who + std::to_string(ahead) + " bursts of later tiles before the last " + store_kind_name(tile.last_kind) +
             " burst of tile " + store_tile_name(tile.tile) + ", tile " + store_tile_name(next.tile) + " has " +
             std::to_string(allowed) + " of the other kinds");
      if (ahead) f.passed_copies++;
      f.most_passing = std::max(f.most_passing, ahead);
    }
  }

  // Every retired quad with a sample left after discard and the late test
  // must have its slot write. The write plays no part in completion.
  void check_writes(const Lane &lane, const std::string &who, Figures &f) {
    for (const Quad &q : lane.quads) {
      if (!q.retired) continue;
      bool silent = q.kept == 0;
      f.silent_quads += silent;
      if (!silent && !q.written)
        note(who + "quad of tile " + store_tile_name(lane.visits[q.visit].tile) + " retired at " +
             std::to_string(q.retired) + " with samples to write and no slot write");
    }
  }

  // A tile is counted after a later tile of the scan only while it still
  // waits for a quad when the later tile completes. The final render scans
  // its untouched tiles first, so the scan order of the model is taken and
  // not the owner order. A pass of a tile whose last quad had returned first
  // is counted apart.
  void check_overtakes(const Lane &lane, const std::vector<size_t> &counted, const std::map<uint32_t, uint32_t> &scan,
                       const std::string &who, Figures &f) {
    for (size_t a = 0; a < counted.size(); a++) {
      const Visit &held = lane.visits[counted[a]];
      if (!scan.count(held.tile)) continue;
      uint64_t ahead = 0;
      bool returned_first = false;
      for (size_t b = 0; b < a; b++) {
        const Visit &early = lane.visits[counted[b]];
        if (!scan.count(early.tile) || scan.at(early.tile) < scan.at(held.tile)) continue;
        if (!held.quads || held.last_retire <= early.last_retire)
          note(who + "tile " + store_tile_name(held.tile) + " stored after the later tile " +
               store_tile_name(early.tile) + ", its last quad retired at " +
               (held.quads ? std::to_string(held.last_retire) : "none") + " and that of the later tile at " +
               std::to_string(early.last_retire));
        else if (early.quads)
          f.least_margin = std::min(f.least_margin, held.last_retire - early.last_retire);
        if (held.quads && early.quads && held.last_return < early.last_return) {
          returned_first = true;
          f.return_lead = std::max(f.return_lead, early.last_return - held.last_return);
        }
        ahead += early.quads > 0;
      }
      if (ahead && held.quads) f.overtaken++;
      if (returned_first) {
        f.returned_first++;
        f.drain = std::max(f.drain, held.retired_late);
      }
      f.most_ahead = std::max(f.most_ahead, ahead);
    }
  }

  static std::string who(int instance, uint64_t cycle) {
    return "instance " + std::to_string(instance) + " cycle " + std::to_string(cycle) + ": ";
  }

  void note(const std::string &what) {
    if (errors.size() < 40) errors.push_back(what);
  }

  LateQuads late_;
  std::vector<StateEntry> states_;
  Lane lanes_[kMaxInstances];
  Figures figures_[kMaxInstances];
};

}  // namespace qm
