// =============================================================================
// qm_top_tb.cpp : top-level tests of one, two or four instances
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "qm_cover_probe.h"
#include "qm_directed.h"
#include "qm_harness.h"
#include "qm_scene_gen.h"

#ifdef QM_TB_MOCK
#include "qm_tb_mock_top.h"
using TopType = qm::MockTop;
static TopType *make_top() { return new TopType(); }
#else
#include "Vqm_top.h"
#include "Vqm_top___024root.h"
#include "verilated.h"
using TopType = Vqm_top;
static VerilatedContext *context() {
  static VerilatedContext *ctx = new VerilatedContext;
  return ctx;
}
static TopType *make_top() { return new TopType{context()}; }
#endif

using namespace qm;

// -----------------------------------------------------------------------------
// Return to retire, per quad
// -----------------------------------------------------------------------------
// The retire stream or_rt and the color slot bindings rs_or_bind_* are read
// through a public_flat_rd configuration (dv/tb/qm_top_probe.vlt). A quad
// counts only when no earlier quad at its position was still unretired at
// its return and its tile already held a color slot, as only those must meet
// the blend target. Returns that wait for a color slot are counted apart.
class RetireProbe {
 public:
  struct Figures {
    uint64_t quads = 0;
    uint64_t counted = 0;
    uint64_t slot_waits = 0;
    uint64_t worst = 0;
    uint64_t worst_ahead = 0;  // quads retired between the return and the retire of the worst one
    uint64_t histogram[16] = {};
  };
  Figures figures[2];  // without and with discard
  uint64_t stall_zs = 0;  // retire offered, qm_zs not ready
  uint64_t stall_bl = 0;  // retire offered, qm_blend not ready
  std::function<bool(uint8_t)> discards;

  void sample(const TopType &top, int instance, uint64_t cycle) {
    Instance &state = instances_[instance];
    if (top.m_quad_tvalid && top.m_quad_tready) {
      Quad &q = state.quads[wide_get(top.m_quad_tdata, 0, 8)];
      q.position = wide_get(top.m_quad_tdata, 48, 24);
      q.dispatch = cycle;
      q.returned = 0;
      q.live = true;
      q.state = (uint8_t)wide_get(top.m_quad_tdata, 40, 8);
    }
    if (top.s_ret_tvalid && top.s_ret_tready) {
      Quad &q = state.quads[wide_get(top.s_ret_tdata, 356, 8)];
      if (q.live && !q.returned) {
        q.returned = cycle;
        q.retires_before = state.retires;
        q.clear_path = true;
        for (const Quad &other : state.quads)
          if (&other != &q && other.live && other.position == q.position && other.dispatch < q.dispatch)
            q.clear_path = false;
      }
    }
#ifndef QM_TB_MOCK
    const auto *root = top.rootp;
    if (root->qm_top__DOT__or_rt_valid) {
      stall_zs += !root->qm_top__DOT__zs_rt_ready;
      stall_bl += !root->qm_top__DOT__bl_rt_ready;
    }
    if (root->qm_top__DOT__rs_or_bind_valid) state.bind_cycle[root->qm_top__DOT__rs_or_bind_ctx & 3] = cycle;
    if (root->qm_top__DOT__or_rt_valid && root->qm_top__DOT__zs_rt_ready && root->qm_top__DOT__bl_rt_ready &&
        wide_get(root->qm_top__DOT__or_rt_data, kRtKindLsb, 3) == kKindTri) {
      Quad &q = state.quads[wide_get(root->qm_top__DOT__or_rt_data, kRtTagLsb, 8)];
      state.retires++;
      uint64_t context = wide_get(root->qm_top__DOT__or_rt_data, kRtCtxLsb, 2);
      if (q.live && q.returned && q.clear_path) {
        Figures &f = figures[discards(q.state) ? 1 : 0];
        f.quads++;
        if (state.bind_cycle[context] >= q.returned) {
          f.slot_waits++;
        } else {
          uint64_t wait = cycle - q.returned;
          f.counted++;
          if (wait > f.worst) {
            f.worst = wait;
            f.worst_ahead = state.retires - 1 - q.retires_before;
          }
          f.histogram[std::min<uint64_t>(wait, 15)]++;
        }
      }
      q.live = false;
    }
#endif
  }

 private:
  // QM_RT_KIND_LSB, QM_RT_TAG_LSB, QM_RT_CTX_LSB and QM_KIND_TRI of qm_defs.vh
  static constexpr int kRtKindLsb = 0;
  static constexpr int kRtTagLsb = 3;
  static constexpr int kRtCtxLsb = 11;
  static constexpr uint64_t kKindTri = 0;

  struct Quad {
    uint64_t position = 0;
    uint64_t dispatch = 0;
    uint64_t returned = 0;
    uint64_t retires_before = 0;
    uint8_t  state = 0;
    bool     live = false;
    bool     clear_path = false;
  };
  struct Instance {
    Quad quads[256];
    uint64_t bind_cycle[4] = {};
    uint64_t retires = 0;
  };
  Instance instances_[kMaxInstances];
};

static std::string plusarg(int argc, char **argv, const char *name, const char *fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++)
    if (!std::strncmp(argv[i], prefix.c_str(), prefix.size())) return argv[i] + prefix.size();
  return fallback;
}

int main(int argc, char **argv) {
#ifndef QM_TB_MOCK
  context()->commandArgs(argc, argv);
#endif
  std::string test = plusarg(argc, argv, "test", "random");
  uint64_t seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  int insts = std::atoi(plusarg(argc, argv, "insts", "1").c_str());
  std::string scene = plusarg(argc, argv, "scene", "");
  int triangles = std::atoi(plusarg(argc, argv, "tris", "400").c_str());
  int width = 200, height = 136;
  std::sscanf(plusarg(argc, argv, "target", "200x136").c_str(), "%dx%d", &width, &height);
  std::string format = plusarg(argc, argv, "format", (seed & 1) ? "rgba16f" : "rgba8");
  uint8_t format_code = format == "rgba16f" ? kFormatRgba16f : kFormatRgba8;
  bool want_cover = plusarg(argc, argv, "cover", "0") != "0";
  RetireProbe probe;
  CoverProbe<TopType> cover;

  HarnessKnobs knobs;
  knobs.seed = seed;

  // Memory and shader modes, for any test
  uint32_t latency = (uint32_t)std::atoi(plusarg(argc, argv, "latency", "0").c_str());
  if (latency) knobs.dram.read_latency_min = knobs.dram.read_latency_max = latency;
  double backpressure = std::atof(plusarg(argc, argv, "backpressure", "0").c_str());
  if (backpressure > 0)
    knobs.dram.ar_stall = knobs.dram.aw_stall = knobs.dram.w_stall = knobs.dram.r_gap = backpressure;
  std::string order = plusarg(argc, argv, "order", "random");
  if (order == "reverse") knobs.shader.reverse_batch = 64;
  Job job;
  std::string error;

  // Test selection
  if (test == "scene") {
    if (!load_scene(scene, job, error)) {
      std::printf("FAIL qm_top: %s\n", error.c_str());
      return 1;
    }
    if (scene.find("reverse_return") != std::string::npos) knobs.shader.reverse_batch = 64;

    // A scene with cuts runs with tiny rings, so partial renders happen, and
    // the last instance holds its third beat back, so it still bins then
    if (!job.cuts.empty()) {
      knobs.layout.ring_size = 64;
      knobs.layout.list_wm = 63;
      knobs.layout.prim_blocks = 64;
      knobs.layout.prim_wm = 63;
      knobs.geom.stall_instance = job.desc.insts - 1;
      knobs.geom.stall_beat = 2;
      knobs.geom.stall_until = 4000;
    }
  } else if (test == "random") {
    int guard_one_in = std::atoi(plusarg(argc, argv, "guard", "1").c_str());
    job = random_scene(seed, insts, triangles, width, height, format_code, std::max(guard_one_in, 1));

    // Longer shader latency keeps every tag out in the cover runs
    if (want_cover) knobs.shader.latency_max = 4000;

    // Every Nth triangle moved into tile (1, 1), so its lists chain blocks
    int hot = std::atoi(plusarg(argc, argv, "hot", "0").c_str());
    std::mt19937_64 rng(seed ^ 0x707);
    int count = 0;
    for (auto &stream : job.stream)
      for (InputBeat &beat : stream) {
        if (beat.marker || hot <= 0 || count++ % hot) continue;
        int32_t to_x = 8192 + (int32_t)(rng() % 8192), to_y = 8192 + (int32_t)(rng() % 8192);
        int32_t dx = to_x - beat.v[0].x, dy = to_y - beat.v[0].y;
        for (Vertex &v : beat.v) {
          v.x = (int32_t)std::max<int64_t>(-8388608, std::min<int64_t>(8388607, (int64_t)v.x + dx));
          v.y = (int32_t)std::max<int64_t>(-8388608, std::min<int64_t>(8388607, (int64_t)v.y + dy));
        }
      }
  } else if (test == "partial") {
    job = random_scene(seed, insts, 1500, 256, 192, kFormatRgba8);
    if (insts < 4) {
      // Fewer binners each take more triangles, so the rings are smaller
      knobs.layout.ring_size = 64;
      knobs.layout.list_wm = 60;
    }
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 240;
  } else if (test == "partial_8k") {
    // Four instances own 16,384 tiles each. Every binner lists all 65,536
    // tiles for one triangle, which takes 65,536 list blocks.
    insts = 4;
    job = target_8k_scene(seed, 600);
    knobs.layout.ring_size = 131072;
    knobs.layout.list_wm = 80000;
    knobs.layout.prim_blocks = 64;
    knobs.layout.prim_wm = 40;
    knobs.max_cycles = 200000000;
  } else if (test == "partial_ended" || test == "partial_additive") {
    job = random_scene(seed, 4, 1500, 256, 192, kFormatRgba8);
    insts = 4;
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 240;
    if (test == "partial_ended") {
      // Instance 3 sends a few triangles and ends before the first stop
      std::vector<InputBeat> &early = job.stream[3];
      early.resize(std::min<size_t>(early.size(), 6));
      InputBeat end;
      end.marker = true;
      end.last = true;
      end.seq = early.empty() ? 1 : early.back().seq + 1;
      early.push_back(end);
    } else {
      // Any triangle rendered twice changes an additive image
      for (StateEntry &st : job.states) {
        st.blend_en = true;
        st.srcc = st.dstc = st.srca = st.dsta = 1;
        st.opc = st.opa = 0;
        st.discard = false;
      }
      job.shader.color_min = job.shader.alpha_min = 0.0f;
      job.shader.color_max = job.shader.alpha_max = 0.05f;
    }
  } else if (test == "window" || test == "window_nomarker") {
    // Instance 1 stalls, then jumps far ahead, while instance 0 streams
    job = random_scene(seed, 2, 0, 128, 128, kFormatRgba8);
    insts = 2;
    job.desc.window = 4;
    for (int k = 0; k < 2; k++) job.stream[k].clear();
    std::mt19937_64 rng(seed);
    for (uint32_t seq = 1; seq < 400; seq++) {
      InputBeat t;
      t.seq = seq;
      t.state = (uint8_t)(rng() % job.states.size());
      for (Vertex &v : t.v) v = gen_vertex(rng, (int32_t)(rng() % (128 * 256)), (int32_t)(rng() % (128 * 256)));
      job.stream[seq < 3 ? 1 : 0].push_back(t);
    }
    if (test == "window") {
      InputBeat marker;
      marker.marker = true;
      marker.seq = 4999;
      job.stream[1].push_back(marker);
    }
    InputBeat far = job.stream[1].back();
    far.marker = false;
    far.seq = 5000;
    far.state = 0;
    far.v[0] = gen_vertex(rng, 0, 0);
    far.v[1] = gen_vertex(rng, 100 * 256, 0);
    far.v[2] = gen_vertex(rng, 0, 100 * 256);
    job.stream[1].push_back(far);
    job.stream[1].back().last = true;
    job.stream[0].back().last = true;
    knobs.geom.stall_instance = 1;
    knobs.geom.stall_beat = 2;
    knobs.geom.stall_until = 20000;
  } else if (test == "binner_rate") {
    job = mesh_scene(seed, 512, 256, 16);
    knobs.dram.w_stall = 0.2;
    knobs.geom.gap_rate = 0;
  } else if (test == "tile_gap" || test == "frame_end") {
    // No test or discard, so every covered quad reaches the dispatch port
    job = random_scene(seed, insts, 600, 256, 128, kFormatRgba8);
    for (StateEntry &st : job.states) {
      st.cull = 0;
      st.scissor_en = st.ztest = st.sten = st.discard = st.zout = false;
    }
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 40;

    // The frame-end budget covers the resolved store only. Sample and D24S8
    // stores would add about 1,000 beats per tile.
    if (test == "frame_end") job.desc.flags = kFlagStoreColor;
  } else if (test == "blend_latency") {
    // Short shader latency keeps returns back to back. Half the states
    // discard, and no depth or stencil test removes a quad.
    job = random_scene(seed, 1, 500, 128, 96, format_code);
    for (size_t k = 0; k < job.states.size(); k++) {
      StateEntry &st = job.states[k];
      st.cull = 0;
      st.scissor_en = st.ztest = st.sten = st.zout = false;
      st.discard = k % 2 == 1;
      st.blend_en = true;
    }
    job.shader.discard_rate = 0.3;
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 40;
  } else if (test == "reset_mid") {
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.reset_after = 3000;
    knobs.dram.b_delay_max = 200;
  } else if (test == "axi_error") {
    // Class 2 needs a color load, class 3 a tail cache that evicts
    knobs.abort_class = std::atoi(plusarg(argc, argv, "class", "4").c_str());
    int side = knobs.abort_class == 3 ? 384 : 128;
    job = random_scene(seed, insts, knobs.abort_class == 3 ? 800 : 300, side, side, kFormatRgba8,
                       knobs.abort_class == 3 ? 16 : 1);
    if (knobs.abort_class == 2) job.desc.flags |= kFlagColorLoad;
    knobs.abort_resp = (seed & 1) ? 2 : 3;
    knobs.shader.latency_min = 1000;
    knobs.shader.latency_max = 2000;
  } else if (test == "abort_full") {
    // Software abort with every tag at the shader and some quads returned
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.abort_full = true;
    knobs.shader.latency_min = 3000;
    knobs.shader.latency_max = 6000;
  } else if (test == "watertight" || test == "watertight_blend") {
    job = watertight_scene(seed, insts, test == "watertight_blend");
  } else if (test == "partial_marker") {
    job = marker_jump_scene(seed, std::max(insts, 2), 1500);
    insts = std::max(insts, 2);
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 240;
  } else if (test == "partial_sync") {
    // No random delay anywhere, so the four instances stay in step
    insts = 4;
    job = lockstep_scene(seed, 1500);
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 240;
    knobs.layout.shuffle_ring = false;
    knobs.geom.gap_rate = 0;
    knobs.dram.read_latency_min = knobs.dram.read_latency_max = 60;
    knobs.dram.ar_stall = knobs.dram.aw_stall = knobs.dram.w_stall = knobs.dram.r_gap = 0;
    knobs.dram.b_delay_max = 0;
  } else if (test == "slot_wait") {
    job = slot_wait_scene(seed, 400);
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 4000;
  } else if (test == "bad_tag") {
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.shader.bad_tag_rate = 0.01;
  } else {
    std::printf("FAIL qm_top: unknown test %s\n", test.c_str());
    return 1;
  }
  if (insts > job.desc.insts) job.desc.insts = (uint8_t)insts;

  std::vector<TopType *> tops;
  for (int i = 0; i < std::max<int>(insts, job.desc.insts); i++) tops.push_back(make_top());
  Harness<TopType> harness(tops, job, knobs);
  probe.discards = [&job](uint8_t state) { return state < job.states.size() && job.states[state].discard; };
  bool retire_probe = test == "blend_latency";
  harness.on_sample = [&](const TopType &top, int instance, uint64_t cycle) {
    cover.sample(top, instance);
    if (retire_probe) probe.sample(top, instance, cycle);
  };
  bool passed = harness.run();
  cover.print();

  // Directed checks on the images read back from DRAM
  if (test == "watertight" || test == "watertight_blend") {
    std::vector<std::string> found;
    check_watertight(harness.dram(), harness.job().desc, test == "watertight_blend", found);
    for (const std::string &e : found) std::printf("ERROR: %s\n", e.c_str());
    passed &= found.empty();
  }

  // Cover points that a test exists to reach
  const Measurements &c = harness.measured;
  auto require = [&passed](bool reached, const char *what) {
    if (reached) return;
    std::printf("COVER MISSED: %s\n", what);
    passed = false;
  };
  if (want_cover) {
    require(c.peak_in_flight == 256, "256 quads at the shader");
    require(cover.contexts_seen == 4ull * (uint64_t)insts, "every depth context bound on every instance");
    require(cover.binds_by_slot[0] && cover.binds_by_slot[1], "both color slots bound");
    require(c.remiss_reads > 0 && c.record_writes > c.touched_tiles, "tail cache eviction with a re-miss");
    require(c.chained_lists > 0, "list of two or more blocks");
  }
  if (test == "partial" || test == "partial_marker" || test == "partial_sync" || test == "partial_8k")
    require(c.partial_renders >= 3, "three or more partial renders");
  if (test == "partial_sync") require(c.joint_stops > 0, "four stops raised in one cycle");
  if (test == "partial_marker") require(c.cuts_past_marker > 0, "cut with an instance ahead by a marker");
  if (test == "slot_wait") require(cover.slot_wait_cycles > 0, "return waiting for a color slot");
  if (test == "abort_full") require(c.abort_cycle > 0, "abort with 256 quads at the shader");

  // Targets
  const Measurements &m = harness.measured;
  if (passed && test == "binner_rate" && m.binner_rate < 0.5) {
    std::printf("TARGET MISSED: binner rate %.3f below 0.5 triangles per clock\n", m.binner_rate);
    passed = false;
  }
  if (passed && test == "tile_gap" && m.max_warm_gap > 16) {
    std::printf("TARGET MISSED: tile gap %llu cycles above 16\n", (unsigned long long)m.max_warm_gap);
    passed = false;
  }
  if (passed && test == "frame_end" && m.frame_end > 400) {
    std::printf("TARGET MISSED: frame end %lld cycles above 400\n", (long long)m.frame_end);
    passed = false;
  }

  // The slot write is at least QM_LATE_LAT cycles after the retire
  if (test == "blend_latency") {
    const int late_lat = 3;  // QM_LATE_LAT
    std::printf("retire stalls: %llu cycles by qm_zs, %llu cycles by qm_blend\n", (unsigned long long)probe.stall_zs,
                (unsigned long long)probe.stall_bl);
    for (int d = 0; d < 2; d++) {
      const RetireProbe::Figures &f = probe.figures[d];
      std::printf("return to retire, %s, %s: %llu quads with a clear path, %llu waited for a color slot, "
                  "worst %llu cycles over the other %llu with %llu quads retired meanwhile, write at least %llu "
                  "cycles after the return\n",
                  format.c_str(), d ? "discarding states" : "other states", (unsigned long long)f.quads,
                  (unsigned long long)f.slot_waits, (unsigned long long)f.worst, (unsigned long long)f.counted,
                  (unsigned long long)f.worst_ahead, (unsigned long long)(f.worst + late_lat));
      std::printf("  histogram:");
      for (int k = 0; k < 16; k++)
        if (f.histogram[k]) std::printf(" %d%s:%llu", k, k == 15 ? "+" : "", (unsigned long long)f.histogram[k]);
      std::printf("\n");
      if (f.counted == 0) {
        std::printf("FAIL: no quad with a clear path was retired\n");
        passed = false;
      } else if (f.worst + late_lat > 12) {
        std::printf("TARGET MISSED: blend latency at least %llu cycles above 12, %s\n",
                    (unsigned long long)(f.worst + late_lat), d ? "discarding states" : "other states");
        passed = false;
      }
    }
  }

  for (TopType *top : tops) {
    top->final();
    delete top;
  }
  std::printf("%s qm_top %s: %zu errors\n", passed ? "PASS" : "FAIL", test.c_str(), harness.errors.size());
  return passed ? 0 : 1;
}
