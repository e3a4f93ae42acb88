// =============================================================================
// qm_stop_bound.h : stop, hold and catch-up bounds at the ports
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "qm_harness.h"
#include "qm_ref.h"
#include "qm_reserve_catchup.h"
#include "qm_scene_gen.h"

namespace qm {

// -----------------------------------------------------------------------------
// Plans
// -----------------------------------------------------------------------------
// Single-tile strips stop on a primitive region 6 or 96 blocks above its
// watermark. Multi-tile slivers stop on the same 6 blocks (small), or on a
// free ring 101 blocks above its watermark (large), whose entries take five
// bytes each because the triangles of one instance lie 2^21 apart.
struct StopBoundPlan {
  std::string shape       = "single";
  std::string room        = "small";
  int         insts       = 1;
  uint32_t    window      = 16;
  int         width       = 128;
  int         height      = 64;
  int         triangles   = 400;   // per instance
  uint32_t    step        = 0;     // sequence gap within one stream, 0 to interleave
  uint32_t    ring        = 1024;
  uint32_t    list_wm     = 64;
  uint32_t    prim_blocks = 13;
  uint32_t    prim_wm     = 7;
};

inline StopBoundPlan stop_bound_plan(const PlusArg &arg) {
  StopBoundPlan plan;
  plan.shape = arg("shape", "single");
  plan.room = arg("room", "small");
  plan.insts = std::atoi(arg("insts", "1").c_str());
  bool large = plan.room == "large";
  if (plan.shape == "single") {
    plan.window = 16;
    plan.triangles = large ? 1600 : 250;
    plan.prim_wm = least_prim_wm(plan.window);
    plan.prim_blocks = plan.prim_wm + (large ? 96 : 6);
  } else if (!large) {
    plan.window = 4;
    plan.width = 96;
    plan.height = 96;
    plan.triangles = 80;
    plan.list_wm = least_list_wm(plan.window, 9);
    plan.prim_wm = least_prim_wm(plan.window);
    plan.prim_blocks = plan.prim_wm + 6;
  } else {
    plan.window = 2;
    plan.width = 96;
    plan.height = 96;
    plan.triangles = 1400;
    plan.step = 1u << 21;
    plan.ring = 128;
    plan.list_wm = least_list_wm(plan.window, 9);
    plan.prim_blocks = 4096;
    plan.prim_wm = 64;
  }
  plan.triangles = std::atoi(arg("tris", std::to_string(plan.triangles).c_str()).c_str());
  return plan;
}

// -----------------------------------------------------------------------------
// Scenes
// -----------------------------------------------------------------------------
// Strips of 16 triangles inside one tile, each instance on its own tiles in
// turn, sequence numbers interleaved across the instances
inline void single_tile_streams(Job &job, std::mt19937_64 &rng, const StopBoundPlan &plan) {
  constexpr int kRun = 16;
  int tiles_x = (plan.width + 31) / 32, tiles = tiles_x * ((plan.height + 31) / 32);
  for (int i = 0; i < plan.insts; i++) {
    Vertex strip[kRun + 2];
    for (int k = 0; k < plan.triangles; k++) {
      if (k % kRun == 0) {
        int tile = (k / kRun * plan.insts + i) % tiles;
        int32_t x = 8192 * (tile % tiles_x), y = 8192 * (tile / tiles_x);
        for (int j = 0; j < kRun + 2; j++)
          strip[j] = gen_vertex(rng, x + 256 + (j / 2) * (7680 / (kRun / 2 + 1)), y + 256 + (j % 2) * 7424);
      }
      InputBeat t;
      t.seq = (uint32_t)(plan.insts * k + i + 1);
      for (int j = 0; j < 3; j++) t.v[j] = strip[k % kRun + j];
      job.stream[i].push_back(t);
    }
    job.stream[i].back().last = true;
  }
}

// Slivers 2 to 4 pixels wide along a diagonal of a box of 2x2 to 3x3 tiles,
// each with three vertices of its own, so that binning and not rendering sets
// the pace. With a step, each triangle follows a marker one below it.
inline void multi_tile_streams(Job &job, std::mt19937_64 &rng, const StopBoundPlan &plan) {
  int tiles_x = (plan.width + 31) / 32, tiles_y = (plan.height + 31) / 32;
  for (int i = 0; i < plan.insts; i++) {
    for (int k = 0; k < plan.triangles; k++) {
      uint32_t seq = plan.step ? plan.step * (uint32_t)(k + 1) + 2 * (uint32_t)i
                               : (uint32_t)(plan.insts * k + i + 1);
      if (plan.step) {
        InputBeat marker;
        marker.marker = true;
        marker.seq = seq - 1;
        job.stream[i].push_back(marker);
      }
      int span_x = std::min(2 + (int)(rng() % 2), tiles_x), span_y = std::min(2 + (int)(rng() % 2), tiles_y);
      int32_t x0 = 8192 * (int32_t)(rng() % (uint64_t)(tiles_x - span_x + 1));
      int32_t y0 = 8192 * (int32_t)(rng() % (uint64_t)(tiles_y - span_y + 1));
      int32_t left = x0 + 256 + (int32_t)(rng() % 4096), right = x0 + 8192 * span_x - 1536 - (int32_t)(rng() % 4096);
      int32_t top = y0 + 256 + (int32_t)(rng() % 4096), bottom = y0 + 8192 * span_y - 256 - (int32_t)(rng() % 4096);
      if (rng() & 1) std::swap(left, right);
      int32_t width = 512 + (int32_t)(rng() % 512);
      InputBeat t;
      t.seq = seq;
      t.v[0] = gen_vertex(rng, left, top);
      t.v[1] = gen_vertex(rng, right, bottom);
      t.v[2] = gen_vertex(rng, left + width, top);
      job.stream[i].push_back(t);
    }
    job.stream[i].back().last = true;
  }
}

// 20% write backpressure and a stream with no gaps, as for the rate target
inline Job stop_bound_setup(uint64_t seed, const StopBoundPlan &plan, HarnessKnobs &knobs) {
  std::mt19937_64 rng(seed * 0x9e3779b97f4a7c15ull + 0x5b0d);
  Job job;
  job.desc.width = (uint16_t)plan.width;
  job.desc.height = (uint16_t)plan.height;
  job.desc.format = kFormatRgba8;
  job.desc.insts = (uint8_t)plan.insts;
  job.desc.flags = kFlagStoreColor;
  job.desc.window = plan.window;
  job.shader.seed = seed;
  job.states.assign(1, StateEntry());
  job.desc.st_count = 1;
  if (plan.shape == "single")
    single_tile_streams(job, rng, plan);
  else
    multi_tile_streams(job, rng, plan);

  knobs.layout.ring_size = plan.ring;
  knobs.layout.list_wm = plan.list_wm;
  knobs.layout.prim_blocks = plan.prim_blocks;
  knobs.layout.prim_wm = plan.prim_wm;
  knobs.dram.w_stall = 0.2;
  knobs.geom.gap_rate = 0;
  knobs.shader.latency_min = 20;
  knobs.shader.latency_max = 40;
  return job;
}

// -----------------------------------------------------------------------------
// Port and sideband watch
// -----------------------------------------------------------------------------
class StopBoundProbe {
 public:
  struct Stop {
    int      instance = 0;
    int      epoch    = 0;
    uint64_t cycle    = 0;
    uint32_t cutp     = 0;
  };

  // cutp of every instance at the first stop of a phase, when it shows
  // frozen, and when it reaches its end-of-binning barrier
  struct Catchup {
    int      epoch = 0;
    uint64_t cycle = 0;
    uint32_t at_stop[kMaxInstances]    = {};
    uint32_t at_frozen[kMaxInstances]  = {};
    uint32_t at_barrier[kMaxInstances] = {};
    bool     waiting[kMaxInstances]    = {};
    bool     frozen[kMaxInstances]     = {};
    bool     barrier[kMaxInstances]    = {};
  };

  // Block shown taken by a bin write: a list block (ring position) by its
  // address or by the next-block field of a closing write, or a primitive
  // block (index) by its address
  struct Write {
    uint64_t cycle    = 0;
    int      epoch    = 0;
    bool     list     = false;
    uint32_t position = 0;
  };

  struct Input {
    uint64_t valid = 0;
    uint64_t taken = 0;
  };

  struct Hold {
    int      epoch  = 0;
    uint32_t cutp   = 0;
    uint64_t start  = 0;
    uint64_t length = 0;
  };

  std::vector<Stop>    stops;
  std::vector<Catchup> catchups;
  std::vector<Write>   writes[kMaxInstances];
  std::map<std::pair<int, uint32_t>, Input> inputs[kMaxInstances];  // by epoch and cutp
  std::vector<Hold>    holds[kMaxInstances];
  uint64_t             window_cycles[kMaxInstances] = {};

  explicit StopBoundProbe(const Job &job) {
    for (int i = 0; i < kMaxInstances; i++)
      for (const InputBeat &beat : job.stream[i])
        if (!beat.marker) seqs_[i].push_back(beat.seq);
  }

  template <class Top>
  void sample(const std::vector<Top *> &tops, int active, const Dram &dram, const JobDesc &desc) {
    if (!mapped_) map_regions(active, dram, desc);

    // Bundles of this cycle
    bool any_stop = false, any_frozen = false;
    uint64_t least = ~0ull;
    for (int i = 0; i < active; i++) {
      const Top &top = *tops[i];
      Bundle &b = now_[i];
      b.stop = wide_get(top.sb_out, kSbStop, 1) != 0;
      b.frozen = wide_get(top.sb_out, kSbFrozen, 1) != 0;
      b.ended = wide_get(top.sb_out, kSbEnded, 1) != 0;
      b.active = wide_get(top.sb_out, kSbActive, 1) != 0;
      b.cutp = (uint32_t)wide_get(top.sb_out, kSbCutp, 32);
      uint32_t phase = (uint32_t)wide_get(top.sb_out, kSbPhase, 2);
      if (phase == ((phase_[i] + 1) & 3)) barriers_[i]++;
      phase_[i] = phase;
      any_stop |= b.stop;
      any_frozen |= b.frozen;
      if (!b.ended) least = std::min<uint64_t>(least, b.active ? wide_get(top.sb_out, kSbWinp, 32) : 0);
    }
    limits_[cycle_ % kLimitDepth] = least == ~0ull ? 0xffffffffull : std::min<uint64_t>(least + window_, 0xffffffffull);
    uint64_t driven = 0xffffffffull;
    for (uint64_t back = 2; back < kLimitDepth && active > 1; back++)
      driven = std::min(driven, limits_[(cycle_ + kLimitDepth - back) % kLimitDepth]);
    if (any_stop || any_frozen) quiet_since_ = cycle_;

    // Stop rises and the catch-up that follows the first of a phase
    for (int i = 0; i < active; i++) {
      const Bundle &b = now_[i];
      if (b.stop && !stop_[i]) stops.push_back({i, (int)(barriers_[i] / 2), cycle_, b.cutp});
      stop_[i] = b.stop;
    }
    if (any_stop && !any_stop_) {
      Catchup c;
      c.epoch = (int)(barriers_[0] / 2);
      c.cycle = cycle_;
      for (int i = 0; i < active; i++) {
        c.at_stop[i] = now_[i].cutp;
        c.waiting[i] = (barriers_[i] & 1) || now_[i].ended;
      }
      catchups.push_back(c);
    }
    any_stop_ = any_stop;
    if (!catchups.empty()) {
      Catchup &c = catchups.back();
      for (int i = 0; i < active; i++) {
        if (c.waiting[i]) continue;
        if (!c.frozen[i] && now_[i].frozen) {
          c.frozen[i] = true;
          c.at_frozen[i] = now_[i].cutp;
        }
        if (!c.barrier[i] && (barriers_[i] & 1)) {
          c.barrier[i] = true;
          c.at_barrier[i] = now_[i].cutp;
        }
      }
    }

    for (int i = 0; i < active; i++) {
      const Top &top = *tops[i];
      const Bundle &b = now_[i];
      int epoch = (int)(barriers_[i] / 2);

      // Bin writes by block
      if (top.m_axi_awvalid && top.m_axi_awready) {
        unsigned id = top.m_axi_awid & 7;
        uint64_t block = top.m_axi_awaddr >> 7;
        bursts_[i].push_back({top.m_axi_awaddr, (unsigned)top.m_axi_awlen + 1, id, 0});
        auto it = ring_position_[i].find(block);
        if (id == 4 && it != ring_position_[i].end())
          writes[i].push_back({cycle_, epoch, true, it->second});
        else if (id == 4 && block >= prim_first_[i] && block < prim_first_[i] + desc.inst[i].prim_blocks)
          writes[i].push_back({cycle_, epoch, false, (uint32_t)(block - prim_first_[i])});
      }

      // Next-block fields, W beats paired with their bursts in order
      if (top.m_axi_wvalid && top.m_axi_wready)
        beats_[i].push_back({(uint32_t)wide_get(top.m_axi_wdata, 224, 32), ((top.m_axi_wstrb >> 28) & 15) == 15});
      while (!bursts_[i].empty() && !beats_[i].empty()) {
        Burst &burst = bursts_[i].front();
        Beat beat = beats_[i].front();
        beats_[i].pop_front();
        uint64_t addr = burst.addr + 32ull * burst.done++;
        if (burst.id == 4 && (addr & 127) == 96 && beat.next_field && ring_position_[i].count(addr >> 7)) {
          auto next = ring_position_[i].find(beat.next_block);
          if (next != ring_position_[i].end()) writes[i].push_back({cycle_, epoch, true, next->second});
        }
        if (burst.done == burst.beats) bursts_[i].pop_front();
      }

      // Input cycles while binning, from the first beat taken in the phase,
      // with no freeze and no window limit in force
      bool binning = b.active && !(barriers_[i] & 1) && !b.ended;
      if (epoch != epoch_[i]) {
        epoch_[i] = epoch;
        taking_[i] = false;
      }
      if (binning && top.s_tri_tvalid && top.s_tri_tready) taking_[i] = true;
      auto next = std::lower_bound(seqs_[i].begin(), seqs_[i].end(), b.cutp);
      bool windowed = next != seqs_[i].end() && *next >= driven;
      bool counted = binning && taking_[i] && cycle_ > quiet_since_ + kFreezeTail && top.s_tri_tvalid;
      window_cycles[i] += counted && windowed;
      counted &= !windowed;
      bool held = counted && !top.s_tri_tready;
      if (counted) {
        Input &in = inputs[i][{epoch, b.cutp}];
        in.valid++;
        in.taken += top.s_tri_tready;
      }
      if (held && !run_[i].length) run_[i] = {epoch, b.cutp, cycle_, 0};
      if (held) run_[i].length++;
      if (!held && run_[i].length) {
        holds[i].push_back(run_[i]);
        run_[i].length = 0;
      }
    }
    cycle_++;
  }

  uint32_t window() const { return window_; }

  uint32_t triangles_between(int instance, uint32_t from, uint32_t to) const {
    if (to <= from) return 0;
    const std::vector<uint32_t> &s = seqs_[instance];
    return (uint32_t)(std::lower_bound(s.begin(), s.end(), to) - std::lower_bound(s.begin(), s.end(), from));
  }

 private:
  struct Burst {
    uint64_t addr  = 0;
    unsigned beats = 0;
    unsigned id    = 0;
    unsigned done  = 0;
  };

  struct Beat {
    uint32_t next_block = 0;   // bytes 31:28
    bool     next_field = false;
  };

  struct Bundle {
    bool     stop   = false;
    bool     frozen = false;
    bool     ended  = false;
    bool     active = false;
    uint32_t cutp   = 0;
  };

  // The binner acts on min(L(t - 3), L(t - 4)), and the least limit of
  // cycles t - 2 to t - 5 is taken to leave a cycle either side. One
  // instance's own winp never holds it. A freeze acts one cycle after its
  // stop and the resume two after the release, so four cycles after the last
  // stop or frozen are left out as well.
  static constexpr int kLimitDepth = 6;
  static constexpr uint64_t kFreezeTail = 4;

  void map_regions(int active, const Dram &dram, const JobDesc &desc) {
    mapped_ = true;
    window_ = desc.window;
    for (int i = 0; i < active; i++) {
      const InstanceDesc &inst = desc.inst[i];
      for (uint32_t k = 0; k < inst.ring_size; k++)
        ring_position_[i][dram.read_le(inst.ring_addr + 4ull * k, 4)] = k;
      prim_first_[i] = inst.prim_base >> 7;
    }
  }

  std::vector<uint32_t> seqs_[kMaxInstances];
  std::unordered_map<uint64_t, uint32_t> ring_position_[kMaxInstances];
  std::deque<Burst> bursts_[kMaxInstances];
  std::deque<Beat>  beats_[kMaxInstances];
  uint64_t prim_first_[kMaxInstances] = {};
  bool     mapped_      = false;
  uint32_t window_      = 1;
  uint64_t cycle_       = 0;
  uint64_t quiet_since_ = 0;
  uint64_t limits_[kLimitDepth] = {};
  Bundle   now_[kMaxInstances];
  uint32_t phase_[kMaxInstances]    = {};
  uint64_t barriers_[kMaxInstances] = {};
  bool     stop_[kMaxInstances]     = {};
  bool     any_stop_                = false;
  int      epoch_[kMaxInstances]    = {};
  bool     taking_[kMaxInstances]   = {};
  Hold     run_[kMaxInstances];
};

// -----------------------------------------------------------------------------
// Model figures
// -----------------------------------------------------------------------------
// For the binned triangles of one binner and epoch in sequence order, the
// list and primitive blocks in use after the first k of them, and the sum of
// their tile boxes
struct EpochBlocks {
  std::vector<uint32_t> seqs;
  std::vector<uint32_t> list;   // k + 1 entries
  std::vector<uint32_t> prim;
  std::vector<uint32_t> boxes;
  bool                  consistent = true;

  size_t below(uint32_t cutp) const {
    return (size_t)(std::lower_bound(seqs.begin(), seqs.end(), cutp) - seqs.begin());
  }
};

inline uint32_t varint_length(uint32_t value) {
  uint32_t bytes = 1;
  while (value >>= 7) bytes++;
  return bytes;
}

inline EpochBlocks epoch_blocks(const Job &job, const RefModel &model, int binner, int epoch) {
  EpochBlocks out;
  uint32_t low = epoch ? job.cuts[epoch - 1] : 0;
  uint32_t high = epoch < (int)job.cuts.size() ? job.cuts[epoch] : 0xffffffffu;
  const JobDesc &d = job.desc;
  std::vector<uint32_t> box_of;
  for (const InputBeat &beat : job.stream[binner]) {
    if (beat.marker || beat.seq < low || beat.seq >= high || beat.state >= job.states.size()) continue;
    if (cull_reason(beat, job.states[beat.state], d.width, d.height) != kCullNone) continue;
    Setup s = triangle_setup(beat, job.states[beat.state], d.width, d.height);
    out.seqs.push_back(beat.seq);
    box_of.push_back((uint32_t)((s.tile_box.x1 - s.tile_box.x0 + 1) * (s.tile_box.y1 - s.tile_box.y0 + 1)));
  }

  // Entries in sequence order, placed as list_blocks_of places them
  const BinnerEpoch &be = model.binned(binner, epoch);
  struct Tail {
    uint32_t used = 0, seq = 0xffffffffu, ref = 0;
    bool     open = false;
  };
  std::multimap<uint32_t, std::pair<uint32_t, uint32_t>> entries;
  for (const auto &list : be.lists)
    for (const ListEntry &e : list.second) entries.insert({e.seq, {list.first, e.ref}});
  std::map<uint32_t, Tail> tails;
  auto entry = entries.begin();
  uint32_t list_used = 0, box_sum = 0;
  size_t block = 0, filled = 0;
  out.list.push_back(0);
  out.prim.push_back(0);
  out.boxes.push_back(0);
  for (size_t k = 0; k < out.seqs.size(); k++) {
    for (; entry != entries.end() && entry->first <= out.seqs[k]; ++entry) {
      Tail &t = tails[entry->second.first];
      uint32_t size = varint_length(entry->first - t.seq) + varint_length(entry->second.second - t.ref);
      if (!t.open || t.used + size > 124) {
        list_used++;
        t.used = 0;
        t.open = true;
      }
      t.used += size;
      t.seq = entry->first;
      t.ref = entry->second.second;
    }
    while (block < be.blocks.size() && filled + be.blocks[block].tri_words.size() <= k)
      filled += be.blocks[block++].tri_words.size();
    box_sum += box_of[k];
    out.list.push_back(list_used);
    out.prim.push_back((uint32_t)std::min(block + 1, be.blocks.size()));
    out.boxes.push_back(box_sum);
  }
  size_t slots = 0;
  for (const PrimBlock &b : be.blocks) slots += b.tri_words.size();
  out.consistent = slots == out.seqs.size() && entry == entries.end();
  return out;
}

// -----------------------------------------------------------------------------
// Checks and figures
// -----------------------------------------------------------------------------
inline bool stop_bound_report(const StopBoundPlan &plan, const Job &job, const StopBoundProbe &probe,
                              const std::vector<uint32_t> &cuts) {
  bool passed = true;
  auto fail = [&passed](const std::string &text) {
    std::printf("ERROR: %s\n", text.c_str());
    passed = false;
  };
  char text[320];
  if ((plan.shape != "single" && plan.shape != "multi") || (plan.room != "small" && plan.room != "large"))
    fail("unknown +shape or +room, single or multi and small or large");
  Job cut_job = job;
  cut_job.cuts = cuts;
  RefModel model(cut_job);
  model.run();
  int epochs = model.epochs();
  std::vector<std::vector<EpochBlocks>> blocks(plan.insts);
  for (int b = 0; b < plan.insts; b++)
    for (int e = 0; e < epochs; e++) {
      blocks[b].push_back(epoch_blocks(cut_job, model, b, e));
      if (blocks[b][e].consistent) continue;
      std::snprintf(text, sizeof text, "binner %d epoch %d: the model's blocks and lists do not match its triangles",
                    b, e);
      fail(text);
    }
  if (cuts.empty()) fail("no partial render");

  // A stop needs a buffer below its watermark, and the triangles accepted
  // by then are the most that can have taken blocks
  uint32_t least_list = ~0u, least_prim = ~0u;
  for (const StopBoundProbe::Stop &s : probe.stops) {
    if (s.epoch >= epochs) continue;
    const EpochBlocks &eb = blocks[s.instance][s.epoch];
    size_t k = eb.below(s.cutp);
    uint32_t list = eb.list[k], prim = eb.prim[k];
    bool list_low = (int64_t)plan.ring - list < plan.list_wm;
    bool prim_low = (int64_t)plan.prim_blocks - prim < plan.prim_wm;
    least_list = std::min(least_list, list);
    least_prim = std::min(least_prim, prim);
    if (list_low || prim_low) continue;
    std::snprintf(text, sizeof text,
                  "instance %d raises stop in cycle %llu of epoch %d with %zu triangles accepted, which take at "
                  "most %u list blocks (%u free, watermark %u) and %u primitive blocks (%u left, watermark %u)",
                  s.instance, (unsigned long long)s.cycle, s.epoch, k, list, plan.ring - list, plan.list_wm, prim,
                  plan.prim_blocks - prim, plan.prim_wm);
    fail(text);
  }

  // A block written or named as the next block was taken before its write,
  // so once the blocks shown leave a buffer below its watermark the stop
  // shows by the next cycle
  uint32_t late_checks = 0;
  int64_t least_lead = INT64_MAX;
  for (int b = 0; b < plan.insts; b++) {
    uint32_t consumed = 0;
    for (int e = 0; e < epochs; e++) {
      uint32_t list_taken = 0, prim_opened = 0;
      for (const StopBoundProbe::Write &w : probe.writes[b]) {
        if (w.epoch != e) continue;
        if (w.list)
          list_taken = std::max(list_taken, (w.position + plan.ring - consumed % plan.ring) % plan.ring + 1);
        else
          prim_opened = std::max(prim_opened, w.position + 1);
        if (plan.ring - list_taken >= plan.list_wm && plan.prim_blocks - prim_opened >= plan.prim_wm) continue;
        late_checks++;
        uint64_t raised = ~0ull;
        for (const StopBoundProbe::Stop &s : probe.stops)
          if (s.instance == b && s.epoch == e) raised = std::min(raised, s.cycle);
        if (raised != ~0ull) least_lead = std::min(least_lead, (int64_t)w.cycle - (int64_t)raised);
        if (raised > w.cycle + 1) {
          std::snprintf(text, sizeof text,
                        "instance %d writes blocks in cycle %llu of epoch %d that leave %d list blocks free "
                        "(watermark %u) and %d primitive blocks (watermark %u), and shows no stop by the next cycle",
                        b, (unsigned long long)w.cycle, e, (int)(plan.ring - list_taken), plan.list_wm,
                        (int)(plan.prim_blocks - prim_opened), plan.prim_wm);
          fail(text);
        }
        break;
      }
      consumed += blocks[b][e].list.back();
    }
  }

  // Holds while the room above both watermarks exceeds what every accepted
  // triangle can still claim: list blocks already used plus each box, and
  // primitive blocks opened plus one for every three triangles
  uint64_t valid = 0, taken = 0, window_cycles = 0;
  StopBoundProbe::Hold longest;
  size_t longest_at = 0;
  double worst_rate = 2;
  for (int b = 0; b < plan.insts; b++) {
    window_cycles += probe.window_cycles[b];
    std::map<int, StopBoundProbe::Input> by_epoch;
    for (const auto &in : probe.inputs[b]) {
      int e = in.first.first;
      if (e >= epochs) continue;
      const EpochBlocks &eb = blocks[b][e];
      size_t k = eb.below(in.first.second);
      bool room = plan.ring - plan.list_wm >= eb.list[k] + eb.boxes[k] &&
                  plan.prim_blocks - plan.prim_wm >= eb.prim[k] + (k + 2) / 3;
      if (!room) continue;
      by_epoch[e].valid += in.second.valid;
      by_epoch[e].taken += in.second.taken;
    }
    for (const auto &e : by_epoch) {
      valid += e.second.valid;
      taken += e.second.taken;
      if (e.second.valid >= 20) worst_rate = std::min(worst_rate, (double)e.second.taken / (double)e.second.valid);
    }
    for (const StopBoundProbe::Hold &h : probe.holds[b]) {
      if (h.epoch >= epochs) continue;
      const EpochBlocks &eb = blocks[b][h.epoch];
      size_t k = eb.below(h.cutp);
      if (plan.ring - plan.list_wm >= eb.list[k] + eb.boxes[k] &&
          plan.prim_blocks - plan.prim_wm >= eb.prim[k] + (k + 2) / 3 && h.length > longest.length) {
        longest = h;
        longest_at = k;
      }
    }
  }
  bool single = plan.shape == "single";
  for (int b = 0; b < plan.insts && single; b++)
    for (const EpochBlocks &eb : blocks[b])
      if (eb.boxes.back() != eb.seqs.size()) fail("a triangle of the single-tile scene spans more than one tile");
  if (single && !valid) fail("no input cycle with room above both watermarks for every accepted triangle");
  if (single && valid && 2 * taken < valid) {
    std::snprintf(text, sizeof text,
                  "with room for every accepted triangle the input takes %llu beats in %llu valid cycles, below "
                  "one beat every two clocks",
                  (unsigned long long)taken, (unsigned long long)valid);
    fail(text);
  }

  // After the first stop of a phase an instance accepts at most the one
  // triangle in progress before it freezes, and at most W after
  uint32_t most_before = 0, most_after = 0;
  for (const StopBoundProbe::Catchup &c : probe.catchups)
    for (int i = 0; i < plan.insts; i++) {
      if (c.waiting[i]) continue;
      if (!c.frozen[i] || !c.barrier[i]) {
        std::snprintf(text, sizeof text, "instance %d shows no %s after the stop of cycle %llu", i,
                      c.frozen[i] ? "end-of-binning barrier" : "frozen", (unsigned long long)c.cycle);
        fail(text);
        continue;
      }
      uint32_t before = probe.triangles_between(i, c.at_stop[i], c.at_frozen[i]);
      uint32_t after = probe.triangles_between(i, c.at_frozen[i], c.at_barrier[i]);
      most_before = std::max(most_before, before);
      most_after = std::max(most_after, after);
      if (before > 1) {
        std::snprintf(text, sizeof text, "instance %d accepts %u triangles between the stop of cycle %llu and its "
                      "freeze, more than one", i, before, (unsigned long long)c.cycle);
        fail(text);
      }
      if (after > plan.window) {
        std::snprintf(text, sizeof text, "instance %d accepts %u triangles after its freeze for the stop of cycle "
                      "%llu, more than W = %u", i, after, (unsigned long long)c.cycle, plan.window);
        fail(text);
      }
    }

  std::printf("stop_bound: shape %s, room %s, %d instances, W %u, %dx%d, %d triangles each, ring %u list_wm %u, "
              "prim_blocks %u prim_wm %u, epochs %d, stops %zu, least blocks taken at a stop list %u prim %u, "
              "late-stop checks %u (first evidence %lld cycles after the stop at least), room cycles %llu taken "
              "%llu rate %.3f worst epoch %.3f longest hold %llu (cycle %llu, epoch %d, %zu accepted), window "
              "cycles %llu, catch-up before freeze %u after %u\n",
              plan.shape.c_str(), plan.room.c_str(), plan.insts, plan.window, plan.width, plan.height,
              plan.triangles, plan.ring, plan.list_wm, plan.prim_blocks, plan.prim_wm, epochs, probe.stops.size(),
              least_list == ~0u ? 0u : least_list, least_prim == ~0u ? 0u : least_prim, late_checks,
              least_lead == INT64_MAX ? 0ll : (long long)least_lead,
              (unsigned long long)valid, (unsigned long long)taken, valid ? (double)taken / (double)valid : 0.0,
              worst_rate > 1 ? -1.0 : worst_rate, (unsigned long long)longest.length,
              (unsigned long long)longest.start, longest.epoch, longest_at, (unsigned long long)window_cycles,
              most_before, most_after);
  return passed;
}

}  // namespace qm
