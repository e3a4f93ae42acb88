// =============================================================================
// qm_store_fair.h : tile store order across store kinds
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "qm_measure.h"
#include "qm_ref.h"
#include "qm_store_addr.h"
#include "qm_tb_bits.h"

namespace qm {

// Tile stores of every instance, sorted by surface and tile from the AW
// address. A tile visit is one tile in one render phase, and it is ranked by
// its first store burst of any kind.
class StoreFairProbe {
 public:
  enum Kind { kResolved = kSurfaceResolved, kSamples = kSurfaceSamples, kZs = kSurfaceZs, kKinds = kSurfaces };

  static constexpr uint64_t kWindowTiles = 4;
  static constexpr uint64_t kWaitTiles   = 3;

  struct Visit {
    uint32_t tile           = 0;
    uint64_t phase          = 0;
    uint64_t rank           = 0;
    uint64_t first          = 0;
    uint64_t last[kKinds]   = {};
    uint64_t bursts[kKinds] = {};
    uint64_t beats[kKinds]  = {};
  };

  struct Late {
    uint64_t lag   = 0;
    uint64_t cycle = 0;
    int      kind  = 0;
    uint32_t tile  = 0;
    uint32_t ahead = 0;
  };

  struct Wait {
    uint64_t bursts = 0;
    uint64_t cycles = 0;
    uint64_t cycle  = 0;
    uint32_t tile   = 0;
  };

  std::vector<std::string> errors;

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle, const JobDesc &desc) {
    full_[kSamples] = (desc.format == kFormatRgba8 ? 16384 : 32768) / 32;
    full_[kZs] = 16384 / 32;
    wait_limits(desc);
    if (instance >= kMaxInstances) return;
    Lane &lane = lanes_[instance];

    // Render phase from the sideband
    uint32_t phase = (uint32_t)wide_get(top.sb_out, 0, 2);
    if (phase != lane.phase_value) {
      lane.phase_value = phase;
      lane.phase++;
    }

    if (!(top.m_axi_awvalid && top.m_axi_awready) || (top.m_axi_awid & 15) != kStoreId) return;
    uint64_t addr = top.m_axi_awaddr, beats = (uint64_t)(top.m_axi_awlen & 255) + 1;
    int kind = -1;
    uint32_t tile = 0;
    if (!store_locate(desc, addr, kind, tile)) {
      note("instance " + std::to_string(instance) + " store at 0x" + store_hex(addr) + " outside every surface, cycle " +
           std::to_string(cycle));
      return;
    }

    // Visit and its rank
    auto key = std::make_pair(lane.phase, tile);
    auto found = lane.index.find(key);
    if (found == lane.index.end()) {
      Visit v;
      v.tile = tile;
      v.phase = lane.phase;
      v.rank = lane.visits.size();
      v.first = cycle;
      found = lane.index.emplace(key, lane.visits.size()).first;
      lane.visits.push_back(v);
      for (int k : {kSamples, kZs})
        if (!lane.open[k]++) {
          lane.since[k] = cycle;
          lane.mark[k] = lane.bursts;
        }
    }
    Visit &v = lane.visits[found->second];
    v.last[kind] = cycle;
    v.bursts[kind]++;
    v.beats[kind] += beats;

    // Store bursts of the other kinds that a copy kind let pass while a tile
    // storing needed it
    if (kind != kResolved) {
      uint64_t passed = lane.bursts - lane.mark[kind];
      if (passed > lane.wait[kind].bursts) lane.wait[kind] = {passed, cycle - lane.since[kind], cycle, tile};
      lane.since[kind] = cycle;
      lane.mark[kind] = lane.bursts + 1;
      if (v.beats[kind] == full_[kind] && lane.open[kind]) lane.open[kind]--;
    }
    lane.bursts++;

    // Lag behind the latest visit already storing
    uint64_t newest = lane.visits.size() - 1;
    uint64_t lag = newest - v.rank;
    if (lag > lane.worst.lag) lane.worst = {lag, cycle, kind, tile, lane.visits[newest].tile};
    if (lag > kWindowTiles) lane.late_bursts++;
  }

  // Full sample and D24S8 blocks for every visit, the window and the wait limit
  bool check(int insts, const JobDesc &desc) {
    uint64_t samp_beats = (desc.format == kFormatRgba8 ? 16384 : 32768) / 32, zs_beats = 16384 / 32;
    bool passed = errors.empty();
    for (int i = 0; i < insts && i < kMaxInstances; i++) {
      const Lane &lane = lanes_[i];
      for (const Visit &v : lane.visits)
        if (v.beats[kSamples] != samp_beats || v.beats[kZs] != zs_beats) {
          note("instance " + std::to_string(i) + " tile " + store_tile_name(v.tile) + " of phase " +
               std::to_string(v.phase) + " stored " + std::to_string(v.beats[kSamples]) + " sample beats and " +
               std::to_string(v.beats[kZs]) + " D24S8 beats");
          passed = false;
        }
      if (lane.visits.empty()) {
        note("instance " + std::to_string(i) + " stored no tile");
        passed = false;
      }
      if (lane.late_bursts) passed = false;
      for (int k : {kSamples, kZs})
        if (lane.wait[k].bursts > limit_[k]) {
          note("instance " + std::to_string(i) + " " + store_kind_name(k) + " store let " +
               std::to_string(lane.wait[k].bursts) + " bursts pass with its tile storing, limit " +
               std::to_string(limit_[k]));
          passed = false;
        }
    }
    return passed;
  }

  void print(int insts) const {
    for (int i = 0; i < insts && i < kMaxInstances; i++) {
      const Lane &lane = lanes_[i];
      uint64_t bursts[kKinds] = {}, worst_zs = 0, worst_any = 0;
      const Visit *slow = nullptr;
      for (const Visit &v : lane.visits) {
        uint64_t end = 0;
        for (int k = 0; k < kKinds; k++) {
          bursts[k] += v.bursts[k];
          end = std::max(end, v.last[k]);
        }
        worst_any = std::max(worst_any, end - v.first);
        if (v.bursts[kZs] && v.last[kZs] - v.first >= worst_zs) {
          worst_zs = v.last[kZs] - v.first;
          slow = &v;
        }
      }
      std::printf("store order, instance %d: %zu tile visits in %llu phases, bursts resolved %llu, samples %llu, "
                  "D24S8 %llu\n",
                  i, lane.visits.size(), (unsigned long long)lane.phase, (unsigned long long)bursts[kResolved],
                  (unsigned long long)bursts[kSamples], (unsigned long long)bursts[kZs]);
      std::printf("  worst lag %llu tiles (window %llu): %s burst of tile %s at cycle %llu after a store of tile %s, "
                  "%llu bursts beyond the window\n",
                  (unsigned long long)lane.worst.lag, (unsigned long long)kWindowTiles, store_kind_name(lane.worst.kind),
                  store_tile_name(lane.worst.tile).c_str(), (unsigned long long)lane.worst.cycle,
                  store_tile_name(lane.worst.ahead).c_str(), (unsigned long long)lane.late_bursts);
      if (slow)
        std::printf("  first store burst to last D24S8 burst: worst %llu cycles (tile %s, phase %llu, from cycle "
                    "%llu), first to last burst of any kind: worst %llu cycles\n",
                    (unsigned long long)worst_zs, store_tile_name(slow->tile).c_str(), (unsigned long long)slow->phase,
                    (unsigned long long)slow->first, (unsigned long long)worst_any);
      for (int k : {kSamples, kZs})
        std::printf("  longest %s wait with a tile storing: %llu bursts of other kinds (limit %llu) in %llu cycles, up "
                    "to the burst of tile %s at cycle %llu\n",
                    store_kind_name(k), (unsigned long long)lane.wait[k].bursts, (unsigned long long)limit_[k],
                    (unsigned long long)lane.wait[k].cycles, store_tile_name(lane.wait[k].tile).c_str(),
                    (unsigned long long)lane.wait[k].cycle);
    }
  }

  uint64_t worst_lag() const {
    uint64_t lag = 0;
    for (const Lane &lane : lanes_) lag = std::max(lag, lane.worst.lag);
    return lag;
  }

 private:
  struct Lane {
    uint32_t phase_value = 0;
    uint64_t phase       = 0;
    std::map<std::pair<uint64_t, uint32_t>, size_t> index;
    std::vector<Visit> visits;
    Late     worst;
    uint64_t late_bursts = 0;
    uint64_t open[kKinds]  = {};   // visits storing with beats of the kind still to come
    uint64_t since[kKinds] = {};
    uint64_t bursts        = 0;
    uint64_t mark[kKinds]  = {};   // bursts of the lane before the wait began
    Wait     wait[kKinds];
  };

  uint64_t full_[kKinds]  = {};
  uint64_t limit_[kKinds] = {};

  // While a tile storing still owes a copy kind, no burst of a tile two or
  // more places later may be issued, and every tile two or more places
  // earlier has finished (Interface Specification, section 4.3, rule 2). The
  // bursts that pass the copy kind therefore belong to three tiles.
  void wait_limits(const JobDesc &desc) {
    uint64_t tile[kKinds];
    tile[kResolved] = desc.format == kFormatRgba8 ? 32 : 64;
    tile[kSamples] = (desc.format == kFormatRgba8 ? 16384 : 32768) / 128;
    tile[kZs] = 16384 / 64;
    for (int k : {kSamples, kZs}) limit_[k] = kWaitTiles * (tile[kResolved] + tile[kSamples] + tile[kZs] - tile[k]);
  }

  void note(const std::string &what) {
    if (errors.size() < 20) errors.push_back(what);
  }

  Lane lanes_[kMaxInstances];
};

}  // namespace qm
