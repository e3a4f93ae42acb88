// =============================================================================
// qm_measure_regs.h : event counter reads and checks
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "qm_harness.h"
#include "qm_ref.h"
#include "qm_regs.h"
#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Counter map
// -----------------------------------------------------------------------------
enum Counter {
  kCntTriangles, kCntCullZero, kCntCullFace, kCntCullGuard, kCntCullScissor, kCntTileRefs, kCntListBlocks,
  kCntPrimBlocks, kCntPartials, kCntTiles, kCntTilesCleared, kCntTilesLoaded, kCntTilesStored, kCntQuads,
  kCntHizRejects, kCntEarlyKills, kCntLateKills, kCntWaitShader, kCntWaitTag, kCntWaitSlot, kCntWaitWindow,
  kCntReadBeats, kCntWriteBeats, kCntBinCycles, kCntRenderCycles, kCounters
};

constexpr uint16_t kCounterBase = 0x100;

inline const char *counter_name(int k) {
  static const char *const names[kCounters] = {
      "CNT_TRIANGLES",  "CNT_CULL_ZERO",    "CNT_CULL_FACE",    "CNT_CULL_GUARD",  "CNT_CULL_SCISSOR",
      "CNT_TILE_REFS",  "CNT_LIST_BLOCKS",  "CNT_PRIM_BLOCKS",  "CNT_PARTIALS",    "CNT_TILES",
      "CNT_TILES_CLEARED", "CNT_TILES_LOADED", "CNT_TILES_STORED", "CNT_QUADS",     "CNT_HIZ_REJECTS",
      "CNT_EARLY_KILLS", "CNT_LATE_KILLS",  "CNT_WAIT_SHADER",  "CNT_WAIT_TAG",    "CNT_WAIT_SLOT",
      "CNT_WAIT_WINDOW", "CNT_READ_BEATS",  "CNT_WRITE_BEATS",  "CNT_BIN_CYCLES",  "CNT_RENDER_CYCLES"};
  return names[k];
}

// The header names the counters once they are in the register map
#ifdef QM_REG_CNT_TRIANGLES
constexpr bool kCountersInMap = true;
static_assert(QM_REG_CNT_TRIANGLES == kCounterBase, "CNT_TRIANGLES offset");
static_assert(QM_REG_CNT_RENDER_CYCLES == kCounterBase + 4 * kCntRenderCycles, "CNT_RENDER_CYCLES offset");
#else
constexpr bool kCountersInMap = false;
#endif

// -----------------------------------------------------------------------------
// Port events from the job start
// -----------------------------------------------------------------------------
// Counted from the DESC_LO write that starts the job, as the counters are
struct PortEvents {
  bool     started      = false;
  uint64_t start_cycle  = 0;
  uint64_t done_cycle   = 0;
  uint32_t triangles    = 0;
  uint32_t quads        = 0;
  uint32_t wait_shader  = 0;
  uint32_t read_beats   = 0;
  uint32_t write_beats  = 0;
  uint32_t late_tested  = 0;  // returned quads of states with a late test
};

template <class Top>
void count_port_events(const Top &top, PortEvents &e, uint64_t cycle) {
  if (top.psel && top.penable && top.pwrite && top.pready && top.paddr == QM_REG_DESC_LO) {
    e = PortEvents();
    e.started = true;
    e.start_cycle = cycle;
  }
  if (!e.started) return;
  e.triangles += top.s_tri_tvalid && top.s_tri_tready && !top.s_tri_tuser;
  e.quads += top.m_quad_tvalid && top.m_quad_tready;
  e.wait_shader += top.m_quad_tvalid && !top.m_quad_tready;
  e.read_beats += top.m_axi_rvalid && top.m_axi_rready;
  e.write_beats += top.m_axi_wvalid && top.m_axi_wready;
  if (top.irq && !e.done_cycle) e.done_cycle = cycle;
}

// -----------------------------------------------------------------------------
// APB reads after the job
// -----------------------------------------------------------------------------
// Clocks every instance with its inputs idle and the sideband looped, and
// reads one register of one instance. Returns false on PSLVERR.
template <class Top>
bool apb_read_after(std::vector<Top *> &tops, int instance, uint16_t addr, uint32_t &data) {
  auto clock = [&](bool sample, bool &done, bool &error) {
    for (Top *top : tops) {
      top->s_tri_tvalid = 0;
      top->s_ret_tvalid = 0;
      top->m_axi_rvalid = 0;
      top->m_axi_bvalid = 0;
      top->m_quad_tready = 1;
      top->m_axi_arready = 1;
      top->m_axi_awready = 1;
      top->m_axi_wready = 1;
    }
    for (Top *top : tops) {
      for (int w = 0; w < 10; w++) top->sb_in[w] = 0;
      for (size_t k = 0; k < tops.size(); k++) copy_sideband(*top, *tops[k], (int)k);
      top->clk = 0;
      top->eval();
    }
    Top &top = *tops[instance];
    if (sample && top.pready) {
      data = top.prdata;
      error = top.pslverr != 0;
      done = true;
    }
    for (Top *t : tops) {
      t->clk = 1;
      t->eval();
    }
  };
  Top &top = *tops[instance];
  bool done = false, error = false;
  top.psel = 1;
  top.penable = 0;
  top.pwrite = 0;
  top.paddr = addr;
  clock(false, done, error);
  top.penable = 1;
  for (int k = 0; k < 16 && !done; k++) clock(true, done, error);
  top.psel = 0;
  top.penable = 0;
  clock(false, done, error);
  return done && !error;
}

// -----------------------------------------------------------------------------
// Checks against the model and the ports
// -----------------------------------------------------------------------------
struct CounterInputs {
  const RefModel *model = nullptr;  // run with the cuts seen
  PortEvents      ports[kMaxInstances];
  int             insts = 1;
  bool            early_tests = false;   // some state tests depth or stencil
  bool            window_check = false;  // the sideband view of the window is exact in this test
  uint64_t        window_ahead[kMaxInstances] = {};
  uint64_t        window_ahead_lagged[kMaxInstances] = {};
  uint64_t        window_episodes[kMaxInstances] = {};
  int             tag_wait_expected = -1;  // 1 nonzero, 0 zero, -1 not checked
  uint64_t        phase_slack = 2000;      // job cycles outside binning and render
};

// Reads every counter of every instance, prints them and returns the number
// of mismatches; a counter that cannot be read is one. The values read are
// kept in read_back when it is given.
template <class Top>
int check_counters(std::vector<Top *> &tops, const CounterInputs &in, uint32_t (*read_back)[kCounters] = nullptr) {
  int failures = 0;
  for (int i = 0; i < in.insts; i++) {
    uint32_t value[kCounters] = {};
    bool readable[kCounters] = {};
    for (int k = 0; k < kCounters; k++) readable[k] = apb_read_after(tops, i, (uint16_t)(kCounterBase + 4 * k), value[k]);
    if (read_back) std::copy(value, value + kCounters, read_back[i]);

    const EventCounts &m = in.model->events(i);
    const PortEvents &p = in.ports[i];
    uint64_t job_cycles = p.done_cycle > p.start_cycle ? p.done_cycle - p.start_cycle : 0;
    struct Row {
      int         counter;
      std::string rule;
      bool        ok;
    };
    std::vector<Row> rows;
    auto exact = [&](int k, uint64_t want, const char *source) {
      rows.push_back({k, std::string(source) + " " + std::to_string((uint32_t)want), value[k] == (uint32_t)want});
    };
    exact(kCntTriangles, m.triangles, "model");
    exact(kCntCullZero, m.culled_area, "model");
    exact(kCntCullFace, m.culled_facing, "model");
    exact(kCntCullGuard, m.culled_guard, "model");
    exact(kCntCullScissor, m.culled_scissor, "model");
    exact(kCntTileRefs, m.tile_refs, "model");
    exact(kCntListBlocks, m.list_blocks, "model");
    exact(kCntPrimBlocks, m.prim_blocks, "model");
    exact(kCntPartials, m.partial_renders, "model");
    exact(kCntTiles, m.tiles_rendered, "model");
    exact(kCntTilesCleared, m.tiles_cleared, "model");
    exact(kCntTilesLoaded, m.tiles_loaded, "model");
    exact(kCntTilesStored, m.tiles_stored, "model");
    exact(kCntQuads, p.quads, "dispatch port");
    if (!in.early_tests) {
      exact(kCntHizRejects, 0, "no depth or stencil test:");
      exact(kCntEarlyKills, 0, "no depth or stencil test:");
      if ((uint64_t)p.quads != m.quads)
        rows.push_back({kCntQuads, "model " + std::to_string(m.quads) + " with no early test", false});
    } else {
      rows.push_back({kCntEarlyKills, "dispatched plus killed at most the model's " + std::to_string(m.quads),
                      (uint64_t)value[kCntEarlyKills] + p.quads <= m.quads});
    }
    if (!in.early_tests) exact(kCntLateKills, 0, "no depth or stencil test:");
    else rows.push_back({kCntLateKills, "at most the dispatched quads", value[kCntLateKills] <= p.quads});
    exact(kCntWaitShader, p.wait_shader, "dispatch port");
    exact(kCntReadBeats, p.read_beats, "AXI port");
    exact(kCntWriteBeats, p.write_beats, "AXI port");
    if (in.tag_wait_expected >= 0)
      rows.push_back({kCntWaitTag, in.tag_wait_expected ? "nonzero, the shader held every tag" : "zero",
                      (value[kCntWaitTag] != 0) == (in.tag_wait_expected != 0)});
    // The applied limit trails the sideband, so the count lies between the
    // cycles ahead of the limit of the same cycle and of five cycles earlier
    if (in.window_check) {
      uint64_t ahead = in.window_ahead[i], slack = 8 + 4 * in.window_episodes[i];
      rows.push_back({kCntWaitWindow, "between " + std::to_string(ahead) + " and " +
                                          std::to_string(in.window_ahead_lagged[i]) +
                                          " cycles ahead on the sideband, within " + std::to_string(slack),
                      value[kCntWaitWindow] + slack >= ahead &&
                          value[kCntWaitWindow] <= in.window_ahead_lagged[i] + slack});
    }
    uint64_t phases = (uint64_t)value[kCntBinCycles] + value[kCntRenderCycles];
    rows.push_back({kCntBinCycles, "binning and render together within the " + std::to_string(job_cycles) +
                                       " job cycles, at most " + std::to_string(in.phase_slack) + " fewer",
                    value[kCntBinCycles] > 0 && phases <= job_cycles && phases + in.phase_slack >= job_cycles});
    rows.push_back({kCntRenderCycles, "at least one per tile", value[kCntRenderCycles] >= m.tiles_rendered});

    std::printf("event counters of instance %d:\n", i);
    for (int k = 0; k < kCounters; k++) {
      std::printf("  %-18s %10u", counter_name(k), value[k]);
      if (!readable[k]) {
        std::printf("  not readable (PSLVERR)\n");
        failures++;
        continue;
      }
      bool first = true;
      for (const Row &r : rows)
        if (r.counter == k) {
          std::printf("%s%s %s", first ? "  " : ", ", r.ok ? "ok," : "MISMATCH,", r.rule.c_str());
          first = false;
          failures += !r.ok;
        }
      std::printf("\n");
    }
  }
  return failures;
}

}  // namespace qm
