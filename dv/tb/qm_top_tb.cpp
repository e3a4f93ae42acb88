// =============================================================================
// qm_top_tb.cpp : top-level tests of one, two or four instances
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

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
  RetireProbe probe;

  HarnessKnobs knobs;
  knobs.seed = seed;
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
    job = random_scene(seed, insts, triangles, width, height, format_code);
  } else if (test == "partial") {
    job = random_scene(seed, insts, 1500, 256, 192, kFormatRgba8);
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 240;
  } else if (test == "partial_8k") {
    // One instance owns all 65,536 tiles of the largest target
    job = random_scene(seed, 1, 300, 8192, 8192, kFormatRgba8);
    job.desc.flags = kFlagStoreColor;
    for (InputBeat &beat : job.stream[0]) {
      if (beat.marker) continue;
      for (int k = 1; k < 3; k++) {  // small triangles, one full-target one below
        beat.v[k].x = beat.v[0].x + (beat.v[k].x - beat.v[0].x) / 256;
        beat.v[k].y = beat.v[0].y + (beat.v[k].y - beat.v[0].y) / 256;
      }
    }
    InputBeat &cover = job.stream[0][job.stream[0].size() / 2];
    if (!cover.marker) {
      cover.v[0].x = cover.v[0].y = -8192 * 256;
      cover.v[1].x = 32767 * 256;
      cover.v[1].y = -8192 * 256;
      cover.v[2].x = -8192 * 256;
      cover.v[2].y = 32767 * 256;
      StateEntry plain = job.states[0];
      plain.cull = 0;
      plain.scissor_en = false;
      job.states.push_back(plain);
      job.desc.st_count = (uint16_t)job.states.size();
      cover.state = (uint8_t)(job.states.size() - 1);
    }
    knobs.layout.ring_size = 131072;  // a full-target triangle takes 65,536 blocks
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
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.abort_resp = (seed & 1) ? 2 : 3;
    knobs.shader.latency_min = 1000;
    knobs.shader.latency_max = 2000;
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
  if (test == "blend_latency") {
    probe.discards = [&job](uint8_t state) { return state < job.states.size() && job.states[state].discard; };
    harness.on_sample = [&probe](const TopType &top, int instance, uint64_t cycle) {
      probe.sample(top, instance, cycle);
    };
  }
  bool passed = harness.run();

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
