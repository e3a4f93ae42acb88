// =============================================================================
// qm_reserve_catchup.h : catch-up after a stop within the watermark reserve
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "qm_harness.h"
#include "qm_ref.h"
#include "qm_scene_gen.h"

namespace qm {

// -----------------------------------------------------------------------------
// Least reserves
// -----------------------------------------------------------------------------
// Interface Specification, section 10.9: (W + 1) / 3 + 1 primitive blocks,
// rounded up, and (W + 1) T list blocks
inline uint32_t least_prim_wm(uint32_t window) { return (window + 1 + 2) / 3 + 1; }
inline uint32_t least_list_wm(uint32_t window, uint32_t tiles) { return (window + 1) * tiles; }

inline uint32_t target_tiles(int width, int height) {
  return (uint32_t)(((width + 31) / 32) * ((height + 31) / 32));
}

// List entries of five bytes in the 124 entry bytes of a block
constexpr uint32_t kListEntries = 24;

struct ReservePlan {
  std::string side      = "prim";
  bool        random    = false;
  int         insts     = 1;
  uint32_t    window    = 4;
  int         width     = 64;
  int         height    = 32;
  int         triangles = 40;   // per instance
  uint32_t    step      = 1;    // between the triangles of one instance, list side
  uint32_t    ring      = 1024;
  uint32_t    list_wm   = 10;
  uint32_t    prim_blocks = 6;
  uint32_t    prim_wm   = 3;
};

// One state that counts every sample it reaches, so a triangle drawn twice or
// lost at a partial render changes the stencil and the additive color. Depth
// is written always, so the depth image holds the last plane at each sample.
inline void counting_state(Job &job) {
  StateEntry st;
  st.ztest = st.zwrite = true;
  st.zfunc = 7;
  st.sten = true;
  for (StencilFace *face : {&st.sfront, &st.sback}) {
    face->func = 7;
    face->zpass = 3;
  }
  st.blend_en = true;
  st.srcc = st.dstc = st.srca = st.dsta = 1;
  st.opc = st.opa = 0;
  job.states.assign(1, st);
  job.desc.st_count = 1;
  job.shader.discard_rate = 0;
  job.shader.color_min = job.shader.alpha_min = 0.0f;
  job.shader.color_max = job.shader.alpha_max = 0.05f;
}

inline Job reserve_job(uint64_t seed, const ReservePlan &plan) {
  Job job;
  job.desc.width = (uint16_t)plan.width;
  job.desc.height = (uint16_t)plan.height;
  job.desc.format = kFormatRgba8;
  job.desc.insts = (uint8_t)plan.insts;
  job.desc.flags = kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;
  job.desc.clear = 0x40302010ull;
  job.desc.zclear = 0xc00000;
  job.desc.sclear = 0x11;
  job.desc.window = plan.window;
  job.shader.seed = seed;
  counting_state(job);
  return job;
}

// -----------------------------------------------------------------------------
// Primitive side
// -----------------------------------------------------------------------------
// Each instance sends a marker at 5 + i and then its triangles, sequence
// numbers interleaved from 10. Every triangle has three vertices of its own,
// so a block holds three, and lies inside the target.
inline Job reserve_prim_scene(uint64_t seed, const ReservePlan &plan) {
  std::mt19937_64 rng(seed * 0x2545f4914f6cdd1dull + 0x9e5e);
  Job job = reserve_job(seed, plan);
  int32_t w = plan.width * 256, h = plan.height * 256;
  uint32_t z = 0x100000;
  for (int i = 0; i < plan.insts; i++) {
    InputBeat marker;
    marker.marker = true;
    marker.seq = 5 + (uint32_t)i;
    job.stream[i].push_back(marker);
    for (int k = 0; k < plan.triangles; k++) {
      InputBeat t;
      t.seq = 10 + (uint32_t)(plan.insts * k + i);
      t.state = 0;
      int64_t area = 0;
      while (std::llabs(area) < 16 * 256 * 256) {
        for (Vertex &v : t.v) {
          v.x = (int32_t)(rng() % (uint64_t)w);
          v.y = (int32_t)(rng() % (uint64_t)h);
        }
        area = (int64_t)(t.v[1].x - t.v[0].x) * (t.v[2].y - t.v[0].y) -
               (int64_t)(t.v[2].x - t.v[0].x) * (t.v[1].y - t.v[0].y);
      }
      for (Vertex &v : t.v) v.z = z++ & 0xffffff;
      job.stream[i].push_back(t);
    }
    job.stream[i].back().last = true;
  }
  return job;
}

// -----------------------------------------------------------------------------
// List side
// -----------------------------------------------------------------------------
// Every triangle is a thin wedge across the target, which lists each of its
// T tiles and covers few samples, so binning and not rendering sets the pace.
// The triangles of one instance lie `step` sequence numbers apart, each
// behind a marker one below it, so every entry takes a long sequence delta
// and a list block holds few entries.
inline Job reserve_list_scene(uint64_t seed, const ReservePlan &plan) {
  Job job = reserve_job(seed, plan);
  int32_t w = plan.width * 256, h = plan.height * 256;
  uint32_t z = 0x200000;
  for (int i = 0; i < plan.insts; i++) {
    for (int k = 0; k < plan.triangles; k++) {
      uint32_t seq = plan.step * (uint32_t)(k + 1) + 2 * (uint32_t)i;
      if (plan.step > plan.window) {
        InputBeat marker;
        marker.marker = true;
        marker.seq = seq - 1;
        job.stream[i].push_back(marker);
      }
      InputBeat t;
      t.seq = seq;
      t.state = 0;
      int32_t slot = plan.insts * k + i;
      int32_t row = 256 * (int32_t)(((uint64_t)slot * 7 + seed) % (uint64_t)std::max(plan.height - 4, 1));
      t.v[0].x = -16 * 256 - slot;
      t.v[0].y = std::min(row, h - 4 * 256);
      t.v[1].x = w + 64 * 256;
      t.v[1].y = std::min(row, h - 4 * 256) + 2 * 256;
      t.v[2].x = -16 * 256;
      t.v[2].y = std::min(row, h - 4 * 256) + 4 * 256;
      for (Vertex &v : t.v) v.z = z++ & 0xffffff;
      job.stream[i].push_back(t);
    }
    job.stream[i].back().last = true;
  }
  return job;
}

// -----------------------------------------------------------------------------
// Random variants
// -----------------------------------------------------------------------------
// Four instances with streams of one shape and interleaved sequence numbers,
// so they reach the watermark within a few cycles of each other. The window,
// target and count are drawn, and the watermark is the least of the rule.
inline ReservePlan random_reserve_plan(uint64_t seed, const std::string &side) {
  std::mt19937_64 rng(seed * 0x9e3779b97f4a7c15ull + 0x7e5e);
  ReservePlan plan;
  plan.side = side;
  plan.random = true;
  plan.insts = 4;
  if (side == "prim") {
    plan.window = 1 + (uint32_t)(rng() % 8);
    plan.width = 32 * (1 + (int)(rng() % 4));
    plan.height = 32 * (1 + (int)(rng() % 2));
    plan.prim_wm = least_prim_wm(plan.window);
    plan.prim_blocks = plan.prim_wm + 1 + (uint32_t)(rng() % 4);
    plan.triangles = 30 + (int)(rng() % 40);
  } else {
    // One row of 4 to 8 tiles, and enough triangles for a first stop that
    // leaves fewer than the watermark free and 20 to 59 beyond it
    plan.window = 1 + (uint32_t)(rng() % 2);
    plan.ring = 64;
    uint32_t tiles = 4 + (uint32_t)(rng() % 5);
    plan.width = 32 * (int)tiles;
    plan.height = 32;
    plan.list_wm = least_list_wm(plan.window, tiles);
    plan.step = 1u << 21;
    plan.prim_blocks = 4096;
    plan.prim_wm = 64;
    uint32_t blocks_at_stop = (plan.ring - plan.list_wm) / tiles + 1;
    plan.triangles = (int)(kListEntries * (blocks_at_stop - 1) + 21 + rng() % 40);
  }
  return plan;
}

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------
using PlusArg = std::function<std::string(const char *, const char *)>;

inline ReservePlan reserve_plan(uint64_t seed, const PlusArg &arg) {
  std::string side = arg("side", "prim");
  if (arg("random", "0") != "0") return random_reserve_plan(seed, side);
  ReservePlan plan;
  plan.side = side;
  plan.insts = std::atoi(arg("insts", "1").c_str());
  if (side == "list") {
    plan.window = 1;
    plan.width = 512;
    plan.height = 32;
    plan.triangles = 100;
    plan.step = 1u << 21;
    plan.ring = 64;
    plan.prim_blocks = 4096;
    plan.prim_wm = 64;
  }
  plan.window = (uint32_t)std::strtoul(arg("window", std::to_string(plan.window).c_str()).c_str(), nullptr, 0);
  std::string target = arg("target", "");
  if (!target.empty()) std::sscanf(target.c_str(), "%dx%d", &plan.width, &plan.height);
  plan.triangles = std::atoi(arg("tris", std::to_string(plan.triangles).c_str()).c_str());
  plan.step = (uint32_t)std::strtoul(arg("step", std::to_string(plan.step).c_str()).c_str(), nullptr, 0);
  plan.ring = (uint32_t)std::strtoul(arg("ring", std::to_string(plan.ring).c_str()).c_str(), nullptr, 0);
  if (side == "list") plan.list_wm = least_list_wm(plan.window, target_tiles(plan.width, plan.height));
  return plan;
}

inline Job reserve_setup(uint64_t seed, const ReservePlan &plan, HarnessKnobs &knobs) {
  knobs.layout.ring_size = plan.ring;
  knobs.layout.list_wm = plan.list_wm;
  knobs.layout.prim_blocks = plan.prim_blocks;
  knobs.layout.prim_wm = plan.prim_wm;
  knobs.geom.gap_rate = 0;

  // Wedges on one tile row overlap at most samples, so a short shader
  // latency keeps the ordered retire of the list side from setting the pace
  if (plan.side == "list") {
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 40;
  }
  return plan.side == "list" ? reserve_list_scene(seed, plan) : reserve_prim_scene(seed, plan);
}

// -----------------------------------------------------------------------------
// Sideband watch
// -----------------------------------------------------------------------------
// Cycles from the DESC_LO write of instance 0: the first stop of each
// binning phase, the cut, the first abort
class ReserveProbe {
 public:
  struct Epoch {
    uint64_t stop_cycle = 0;
    int      stop_inst  = -1;
    uint32_t stop_cutp  = 0;
    uint64_t cut_cycle  = 0;
    uint32_t cut        = 0;
    uint32_t least_winp = ~0u;   // of the instances not ended, at the cut
    uint32_t cutp[kMaxInstances] = {};
    bool     ended[kMaxInstances] = {};
  };

  std::vector<Epoch> epochs;
  uint64_t stop_spread = 0;   // cycles between the first and last stop rise of a phase
  uint64_t abort_cycle = 0;
  int      abort_inst  = -1;
  uint64_t first_take  = 0;   // first triangle taken at the port of instance 0

  template <class Top>
  void sample(const std::vector<Top *> &tops, int active) {
    const Top &first = *tops[0];
    if (first.psel && first.penable && first.pwrite && first.pready && first.paddr == QM_REG_DESC_LO) start_ = cycle_;
    if (!first_take && first.s_tri_tvalid && first.s_tri_tready && !first.s_tri_tuser) first_take = cycle_ - start_;
    bool any_stop = false, all_frozen = true, all_active = true;
    uint32_t cut = 0;
    for (int i = 0; i < active; i++) {
      const Top &top = *tops[i];
      bool stop = wide_get(top.sb_out, kSbStop, 1) != 0;
      all_frozen &= wide_get(top.sb_out, kSbFrozen, 1) != 0;
      all_active &= wide_get(top.sb_out, kSbActive, 1) != 0;
      cut = std::max<uint32_t>(cut, (uint32_t)wide_get(top.sb_out, kSbCutp, 32));
      if (wide_get(top.sb_out, kSbAbort, 1) && abort_inst < 0) {
        abort_inst = i;
        abort_cycle = cycle_ - start_;
      }
      if (stop && !stop_[i]) {
        if (!any_raised_) {
          epochs.emplace_back();
          epochs.back().stop_cycle = cycle_ - start_;
          epochs.back().stop_inst = i;
          epochs.back().stop_cutp = (uint32_t)wide_get(top.sb_out, kSbCutp, 32);
          first_rise_ = cycle_;
        }
        stop_spread = std::max(stop_spread, cycle_ - first_rise_);
        any_raised_ = true;
      }
      stop_[i] = stop;
      any_stop |= stop;
    }
    if (any_raised_ && all_active && all_frozen && any_stop && !epochs.back().cut_cycle) {
      Epoch &e = epochs.back();
      e.cut_cycle = cycle_ - start_;
      e.cut = cut;
      for (int i = 0; i < active && i < kMaxInstances; i++) {
        e.cutp[i] = (uint32_t)wide_get(tops[i]->sb_out, kSbCutp, 32);
        e.ended[i] = wide_get(tops[i]->sb_out, kSbEnded, 1) != 0;
        if (!e.ended[i])
          e.least_winp = std::min<uint32_t>(e.least_winp, (uint32_t)wide_get(tops[i]->sb_out, kSbWinp, 32));
      }
    }
    if (!any_stop) any_raised_ = false;
    cycle_++;
  }

 private:
  uint64_t cycle_      = 0;
  uint64_t start_      = 0;
  uint64_t first_rise_ = 0;
  bool     stop_[kMaxInstances] = {};
  bool     any_raised_ = false;
};

// -----------------------------------------------------------------------------
// Figures and checks
// -----------------------------------------------------------------------------
// From the model with the cuts seen: for each binner and epoch the blocks in
// use after each triangle, the triangle whose block first leaves fewer than
// the watermark free (the stop), and the triangles binned after it
struct CatchupFigures {
  int      binner       = -1;
  int      epoch        = -1;
  uint32_t stop_seq     = 0;
  uint32_t after_stop   = 0;   // triangles binned after the stop triangle
  uint32_t free_at_stop = 0;
  uint32_t needed       = 0;   // blocks taken after the stop triangle
  int64_t  least_left   = 0;   // blocks left at the lowest point of the epoch
};

inline std::vector<CatchupFigures> catchup_figures(const RefModel &model, const ReservePlan &plan, bool list_side) {
  std::vector<CatchupFigures> out;
  uint32_t size = list_side ? plan.ring : plan.prim_blocks;
  uint32_t mark = list_side ? plan.list_wm : plan.prim_wm;
  for (int b = 0; b < plan.insts; b++)
    for (int e = 0; e < model.epochs(); e++) {
      const BinnerEpoch &be = model.binned(b, e);
      std::map<uint32_t, uint32_t> ref_of;
      for (const auto &list : be.lists)
        for (const ListEntry &entry : list.second) ref_of[entry.seq] = entry.ref;
      CatchupFigures f;
      f.binner = b;
      f.epoch = e;
      bool stopped = false;
      uint32_t used = 0, at_stop = 0;
      for (const auto &tri : ref_of) {
        if (list_side) {
          used = 0;
          for (const auto &list : be.lists) {
            std::vector<ListEntry> prefix;
            for (const ListEntry &entry : list.second)
              if (entry.seq <= tri.first) prefix.push_back(entry);
            used += list_blocks_of(prefix);
          }
        } else {
          used = (tri.second >> 3) + 1;
        }
        if (stopped) {
          f.after_stop++;
        } else if (size < mark + used) {
          stopped = true;
          f.stop_seq = tri.first;
          at_stop = used;
          f.free_at_stop = size - used;
        }
      }
      f.needed = stopped ? used - at_stop : 0;
      f.least_left = (int64_t)size - used;
      if (stopped) out.push_back(f);
    }
  return out;
}

// Fails the run on an abort or without a partial render, and prints the
// figures on one line
inline bool reserve_report(const ReservePlan &plan, const Job &job, const ReserveProbe &probe,
                           const std::vector<uint32_t> &cuts) {
  bool passed = true;
  bool list_side = plan.side == "list";
  if (probe.abort_inst >= 0) {
    std::printf("ERROR: instance %d shows abort from cycle %llu\n", probe.abort_inst,
                (unsigned long long)probe.abort_cycle);
    passed = false;
  }
  if (cuts.empty()) {
    std::printf("ERROR: no partial render\n");
    passed = false;
  }

  // The cut lies at most W above the progress of every instance still
  // binning, so none bins more than W triangles once all are frozen
  // (Interface Specification, section 10.9)
  for (const ReserveProbe::Epoch &e : probe.epochs) {
    if (!e.cut_cycle) continue;
    if (e.least_winp != ~0u && e.cut > e.least_winp + plan.window) {
      std::printf("ERROR: cut %u taken at cycle %llu lies more than W = %u above the lowest winp %u\n", e.cut,
                  (unsigned long long)e.cut_cycle, plan.window, e.least_winp);
      passed = false;
    }
    for (int i = 0; i < plan.insts && i < kMaxInstances; i++) {
      uint32_t later = 0;
      for (const InputBeat &beat : job.stream[i]) later += !beat.marker && beat.seq >= e.cutp[i] && beat.seq < e.cut;
      if (e.ended[i] || later <= plan.window) continue;
      std::printf("ERROR: instance %d bins %u triangles from its cutp %u to the cut %u taken at cycle %llu, more "
                  "than W = %u\n",
                  i, later, e.cutp[i], e.cut, (unsigned long long)e.cut_cycle, plan.window);
      passed = false;
    }
  }

  Job cut_job = job;
  cut_job.cuts = cuts;
  RefModel model(cut_job);
  model.run();
  int64_t prim_left = plan.prim_blocks, list_left = plan.ring;
  for (int b = 0; b < plan.insts; b++)
    for (int e = 0; e < model.epochs(); e++) {
      const BinnerEpoch &be = model.binned(b, e);
      uint32_t list_blocks = 0;
      for (const auto &list : be.lists) list_blocks += list_blocks_of(list.second);
      prim_left = std::min<int64_t>(prim_left, (int64_t)plan.prim_blocks - (int64_t)be.blocks.size());
      list_left = std::min<int64_t>(list_left, (int64_t)plan.ring - (int64_t)list_blocks);
    }
  std::vector<CatchupFigures> figures = catchup_figures(model, plan, list_side);
  uint32_t most_after = 0, most_needed = 0, least_free = ~0u;
  for (const CatchupFigures &f : figures) {
    most_after = std::max(most_after, f.after_stop);
    most_needed = std::max(most_needed, f.needed);
    least_free = std::min(least_free, f.free_at_stop);
  }

  std::string cut_text, stop_text;
  for (uint32_t cut : cuts) cut_text += (cut_text.empty() ? "" : " ") + std::to_string(cut);
  for (const ReserveProbe::Epoch &e : probe.epochs) {
    char text[96];
    std::snprintf(text, sizeof text, "%s%llu/%d/%u/%llu", stop_text.empty() ? "" : " ",
                  (unsigned long long)e.stop_cycle, e.stop_inst, e.stop_cutp, (unsigned long long)e.cut_cycle);
    stop_text += text;
  }
  std::printf("reserve_catchup: side %s, %d instances, W %u, %dx%d (%u tiles), first triangle taken at cycle %llu, "
              "cuts %s, epochs %d, stop cycle/instance/cutp/cut cycle %s, stop rises %llu cycles apart at most, "
              "primitive blocks left at the lowest point %lld of %u (watermark %u), list blocks left %lld of %u "
              "(watermark %u), after the first triangle leaving less than the watermark free at most %u triangles "
              "binned taking %u blocks, %u free then at least\n",
              plan.side.c_str(), plan.insts, plan.window, plan.width, plan.height,
              target_tiles(plan.width, plan.height), (unsigned long long)probe.first_take,
              cut_text.empty() ? "none" : cut_text.c_str(), model.epochs(),
              stop_text.empty() ? "none" : stop_text.c_str(), (unsigned long long)probe.stop_spread,
              (long long)prim_left, plan.prim_blocks, plan.prim_wm, (long long)list_left, plan.ring, plan.list_wm,
              most_after, most_needed, least_free == ~0u ? 0u : least_free);
  if (prim_left < 0 || list_left < 0) {
    std::printf("ERROR: the model needs more blocks in one epoch than the region holds, at the cuts seen\n");
    passed = false;
  }
  return passed;
}

}  // namespace qm
