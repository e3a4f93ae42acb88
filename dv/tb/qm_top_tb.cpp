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
#include "verilated.h"
using TopType = Vqm_top;
static VerilatedContext *context() {
  static VerilatedContext *ctx = new VerilatedContext;
  return ctx;
}
static TopType *make_top() { return new TopType{context()}; }
#endif

using namespace qm;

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
    job = random_scene(seed, insts, 400, 200, 136, (seed & 1) ? kFormatRgba16f : kFormatRgba8);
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

  for (TopType *top : tops) {
    top->final();
    delete top;
  }
  std::printf("%s qm_top %s: %zu errors\n", passed ? "PASS" : "FAIL", test.c_str(), harness.errors.size());
  return passed ? 0 : 1;
}
