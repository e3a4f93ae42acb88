// =============================================================================
// qm_top_tb.cpp : top-level tests of one, two or four instances
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <set>
#include <string>
#include <vector>

#include <unistd.h>

#include "qm_abort_restart.h"
#include "qm_abort_writes.h"
#include "qm_counter_timing.h"
#include "qm_cover_probe.h"
#include "qm_directed.h"
#include "qm_error_capture.h"
#include "qm_error_codes.h"
#include "qm_fetch_order.h"
#include "qm_gap_scenes.h"
#include "qm_irq_clear.h"
#include "qm_harness.h"
#include "qm_job_repeat.h"
#include "qm_late_pair.h"
#include "qm_measure.h"
#include "qm_measure_regs.h"
#include "qm_next_frame.h"
#include "qm_partial_8k.h"
#include "qm_read_depth.h"
#include "qm_regs_audit.h"
#include "qm_reserve_catchup.h"
#include "qm_reset_mix.h"
#include "qm_ring_resize.h"
#include "qm_scene_gen.h"
#include "qm_sparse.h"
#include "qm_stale_tag.h"
#include "qm_start_probe.h"
#include "qm_status_phase.h"
#include "qm_stop_bound.h"
#include "qm_store_fair.h"
#include "qm_store_order.h"

#ifdef QM_TB_MOCK
#include "qm_tb_mock_top.h"
using TopType = qm::MockTop;
static TopType *make_top() { return new TopType(); }
#else
#include "Vqm_top.h"
#include "Vqm_top___024root.h"
#include "verilated.h"
#include "verilated_cov.h"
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

// Appends triangles to stream 0 after every other beat, and moves the end
// markers of all streams above them
static void append_tail(Job &job, const std::vector<InputBeat> &beats) {
  uint32_t seq = 0;
  for (int i = 0; i < job.desc.insts; i++) {
    if (job.stream[i].empty()) continue;
    for (const InputBeat &beat : job.stream[i]) seq = std::max(seq, beat.seq);
  }
  InputBeat end = job.stream[0].back();
  job.stream[0].pop_back();
  for (InputBeat beat : beats) {
    if (beat.seq == 0) beat.seq = ++seq;
    job.stream[0].push_back(beat);
  }
  end.seq = ++seq;
  job.stream[0].push_back(end);
  for (int i = 1; i < job.desc.insts; i++)
    if (!job.stream[i].empty()) job.stream[i].back().seq = ++seq;
}

constexpr int kTriSeqLsb = 216;

// Input holds of the window tests, in cycles
constexpr uint64_t kWindowMarkerAt = 6000;
constexpr uint64_t kWindowFarAt    = 20000;

static InputBeat triangle(uint8_t state, int32_t x0, int32_t y0, int32_t x1, int32_t y1, int32_t x2, int32_t y2) {
  InputBeat t;
  t.state = state;
  t.v[0].x = x0;
  t.v[0].y = y0;
  t.v[1].x = x1;
  t.v[1].y = y1;
  t.v[2].x = x2;
  t.v[2].y = y2;
  for (Vertex &v : t.v) v.z = 0x400000;
  return t;
}

int main(int argc, char **argv) {
#ifndef QM_TB_MOCK
  context()->commandArgs(argc, argv);

  // A run can go past failures of the bound checkers, which still fail it
  int error_limit = std::atoi(plusarg(argc, argv, "error_limit", "0").c_str());
  if (error_limit > 0) context()->errorLimit(error_limit);
#endif
  // Line buffered, so a run ended by its time limit keeps its log
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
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
  CoverProbe<TopType> cover;
  std::string shader_latency = plusarg(argc, argv, "shader", "short");
  std::string stores = plusarg(argc, argv, "stores", "color");
  std::string shape = plusarg(argc, argv, "shape", "random");
  bool late_tests = plusarg(argc, argv, "late", "0") != "0";
  size_t fewest_partials = 3;

  HarnessKnobs knobs;
  knobs.seed = seed;

  // Memory and shader modes, for any test
  uint32_t latency = (uint32_t)std::atoi(plusarg(argc, argv, "latency", "0").c_str());
  if (latency) knobs.dram.read_latency_min = knobs.dram.read_latency_max = latency;
  uint32_t b_delay = (uint32_t)std::atoi(plusarg(argc, argv, "bdelay", "0").c_str());
  if (b_delay) knobs.dram.b_delay_min = knobs.dram.b_delay_max = b_delay;
  double backpressure = std::atof(plusarg(argc, argv, "backpressure", "0").c_str());
  if (backpressure > 0)
    knobs.dram.ar_stall = knobs.dram.aw_stall = knobs.dram.w_stall = knobs.dram.r_gap = backpressure;
  knobs.sb_mix = sb_mix_code(plusarg(argc, argv, "sb_mix", "none"));
  if (knobs.sb_mix < 0) {
    std::printf("FAIL qm_top: unknown sideband mix %s\n", plusarg(argc, argv, "sb_mix", "").c_str());
    return 1;
  }
  std::string order = plusarg(argc, argv, "order", "random");
  if (order == "reverse") knobs.shader.reverse_batch = 64;
  Job job;
  int mix_at = kMixAtRender;
  int restart_at = 0;
  int probe_case = kProbeDoneAbort, probe_at = 0;
  bool probe_same = false;
  ProbeSlow probe_slow;
  std::string error;
  std::vector<LatePair> late_pairs;
  std::string fetch_shape;
  ReservePlan reserve;
  StopBoundPlan stop_plan;
  LateQuads late_quads;
  const JobDesc *placed = nullptr;

  // Register, status and interrupt rules on two instances of their own
  if (test == "regs" || test == "regs_capture" || test == "abort_fetch") {
    std::vector<TopType *> pair = {make_top(), make_top()};
    RegsAudit<TopType> audit(pair, seed);
    bool passed = audit.run(test);
    for (TopType *top : pair) {
      top->final();
      delete top;
    }
    std::printf("%s qm_top %s: %zu errors\n", passed ? "PASS" : "FAIL", test.c_str(), audit.errors.size());
    return passed ? 0 : 1;
  }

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

    // Longer shader latency keeps every tag out in the cover runs. Reverse
    // batches hold their quads near the top of the range instead, so they
    // keep the bound of 2,000.
    if (want_cover && !knobs.shader.reverse_batch) knobs.shader.latency_max = 4000;

    // Every Nth triangle moved into tile (1, 1), so its lists chain blocks
    move_hot(job, std::atoi(plusarg(argc, argv, "hot", "0").c_str()), seed);
  } else if (test == "partial") {
    job = random_scene(seed, insts, 1500, 256, 192, kFormatRgba8);
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 240;

    // The last instance ends halfway through its stream, so the later stops
    // are raised while it waits at its final barrier. Its end marker takes
    // the sequence number of the first beat left out, which no other
    // instance uses.
    if (insts > 1) {
      std::vector<InputBeat> &early = job.stream[insts - 1];
      InputBeat end = early[early.size() / 2];
      end.marker = true;
      end.last = true;
      early.resize(early.size() / 2);
      early.push_back(end);
    }
  } else if (test == "partial_8k") {
    // Four instances own 16,384 tiles each, or one owns all 65,536 with
    // +insts=1. Binner 0 lists all 65,536 tiles for one triangle, which takes
    // 65,536 list blocks, so the list watermark is set out of reach and the
    // primitive watermark makes the cuts.
    insts = std::atoi(plusarg(argc, argv, "insts", "4").c_str());
    if (insts != 1 && insts != 4) {
      std::printf("FAIL qm_top: partial_8k runs one or four instances\n");
      return 1;
    }
    job = insts == 1 ? target_8k_one(seed, 200) : target_8k_scene(seed, 600);
    knobs.layout.ring_size = 131072;
    knobs.layout.list_wm = 1024;
    knobs.layout.prim_blocks = 64;
    knobs.layout.prim_wm = 56;
    knobs.max_cycles = insts == 1 ? 20000000 : 8000000;

    // The 65,536 resolved stores of the final render bound the run time, so
    // WREADY is held low less often than by default
    knobs.dram.w_stall = 0.05;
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
        st.wmask = 0xf;
        st.discard = false;
        st.ztest = st.sten = st.zout = false;
      }
      job.shader.discard_rate = 0;
      job.shader.color_min = job.shader.alpha_min = 0.0f;
      job.shader.color_max = job.shader.alpha_max = 0.05f;
    }
  } else if (test == "window" || test == "window_nomarker") {
    // Instance 1 sends two triangles and is then held back, while instance 0
    // streams and runs into the window. With the marker, instance 1 publishes
    // its progress early and instance 0 runs on. Without it, only the far
    // triangle reaching the input of instance 1 releases instance 0.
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
    // With the marker, the far triangle is held until 20,000 as well, so
    // only the marker can release instance 0 at 6,000
    knobs.geom.stall_instance = 1;
    knobs.geom.stall_beat = 2;
    knobs.geom.stall_until = test == "window" ? kWindowMarkerAt : kWindowFarAt;
    knobs.geom.late_beat = 3;
    knobs.geom.late_until = kWindowFarAt;
  } else if (test == "binner_rate") {
    job = mesh_scene(seed, 512, 256, 16);
    knobs.dram.w_stall = 0.2;
    knobs.geom.gap_rate = 0;
  } else if (test == "tile_gap" || test == "frame_end") {
    // No test or discard, so every covered quad reaches the dispatch port
    width = 256;
    height = 128;
    job = random_scene(seed, insts, 600, width, height, kFormatRgba8);
    for (StateEntry &st : job.states) {
      st.cull = 0;
      st.scissor_en = st.ztest = st.sten = st.discard = st.zout = false;
    }
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 40;

    // The frame-end target covers the resolved store only. With sample and
    // D24S8 stores the figure is reported beside it.
    if (test == "frame_end")
      job.desc.flags = stores == "all" ? kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs : kFlagStoreColor;

    // The last two tiles of every owner finish together: the triangles that
    // reach the last tile are collapsed to zero area, and the stream ends with
    // two triangles filling the tile before it and a small one in it. Both
    // tiles then still need their full resolve after the last return.
    if (shape == "last2") {
      RefModel plain(job);
      plain.run();
      std::set<uint32_t> last;
      std::vector<std::pair<uint32_t, uint32_t>> pairs;
      for (int i = 0; i < job.desc.insts; i++) {
        std::vector<TileCommand> order = plain.tile_commands(i, 0);
        if (order.size() < 2) continue;
        last.insert(order.back().tile);
        pairs.push_back({order[order.size() - 2].tile, order.back().tile});
      }
      for (int i = 0; i < job.desc.insts; i++)
        for (InputBeat &beat : job.stream[i]) {
          if (beat.marker || beat.state >= job.states.size()) continue;
          Setup setup = triangle_setup(beat, job.states[beat.state], width, height);
          if (setup.culled) continue;
          bool reaches = false;
          for (uint32_t tile : last) {
            int tx = (int)(tile & 255), ty = (int)(tile >> 8);
            reaches |= tx >= setup.tile_box.x0 && tx <= setup.tile_box.x1 && ty >= setup.tile_box.y0 &&
                       ty <= setup.tile_box.y1;
          }
          if (reaches) beat.v[1] = beat.v[2] = beat.v[0];
        }
      std::vector<InputBeat> tail;
      for (const auto &pair : pairs) {
        int32_t x = 8192 * (int32_t)(pair.first & 255), y = 8192 * (int32_t)(pair.first >> 8);
        tail.push_back(triangle(0, x, y, x + 8192, y, x, y + 8192));
        tail.push_back(triangle(0, x + 8192, y, x + 8192, y + 8192, x, y + 8192));
        x = 8192 * (int32_t)(pair.second & 255);
        y = 8192 * (int32_t)(pair.second >> 8);
        tail.push_back(triangle(0, x + 256, y + 256, x + 1280, y + 256, x + 256, y + 1280));
      }
      append_tail(job, tail);
    }
  } else if (test == "blend_latency") {
    // Blending states, some discarding, some writing depth by the plane or by
    // the shader. The depth test passes always, so no quad is removed early.
    // A table of 32 states applies every blend operation and factor.
    job = random_scene(seed, insts, 500, 128, 96, format_code, 1, 32);
    for (size_t k = 0; k < job.states.size(); k++) {
      StateEntry &st = job.states[k];
      st.cull = 0;
      st.scissor_en = st.sten = false;
      st.blend_en = true;
      st.discard = k % 4 == 1;
      st.ztest = st.zwrite = k % 4 >= 2;
      st.zfunc = 7;
      st.zout = k % 4 == 3;

      // With +late=1 the discarding state tests depth as well, the depth
      // tests can fail, and two states test stencil with one value passing
      // and the next failing, so whole quads fail the late test and the quads
      // behind them are measured
      if (!late_tests) continue;
      static const uint8_t kZfunc[8] = {7, 1, 3, 1, 7, 3, 1, 4};
      st.ztest = st.zwrite = k % 4 != 0;
      st.zfunc = kZfunc[k % 8];
      st.sten = k == 4 || k == 6;
      for (StencilFace *f : {&st.sfront, &st.sback}) {
        f->func = 2;
        f->ref = job.desc.sclear;
        f->rmask = f->wmask = 0xff;
        f->fail = 4;
        f->zfail = 0;
        f->zpass = 6;
      }
    }
    job.shader.discard_rate = 0.3;
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = shader_latency == "long" ? 2000 : 40;
  } else if (test == "counters") {
    // One triangle per cull reason, one drop per cause, loads on some seeds
    // and every store kind. Even seeds use small rings, so partial renders
    // happen.
    job = random_scene(seed, insts, 600, 160, 96, format_code);
    uint8_t loads[3] = {0, kFlagZsLoad, kFlagColorLoad | kFlagZsLoad};
    job.desc.flags = kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs | loads[seed % 3];
    StateEntry back, scissor;
    back.cull = 1;
    scissor.scissor_en = true;
    scissor.sx1 = scissor.sy1 = 16;
    job.states.push_back(back);
    job.states.push_back(scissor);
    job.desc.st_count = (uint16_t)job.states.size();
    uint8_t cull_back = (uint8_t)(job.states.size() - 2), cut_off = (uint8_t)(job.states.size() - 1);
    std::vector<InputBeat> tail;
    tail.push_back(triangle(0, 2560, 2560, 5120, 5120, 7680, 7680));                       // zero area
    tail.push_back(triangle(cull_back, 2560, 2560, 7680, 2560, 2560, 7680));               // back facing
    tail.push_back(triangle(0, -25600, 2560, -12800, 2560, -12800, 7680));                 // outside the target
    tail.push_back(triangle(cut_off, 12800, 12800, 20480, 12800, 12800, 20480));           // outside the scissor
    tail.push_back(triangle((uint8_t)job.desc.st_count, 2560, 2560, 7680, 2560, 2560, 7680));  // bad state
    append_tail(job, tail);
    InputBeat late = job.stream[0][job.stream[0].size() - 2];
    late.seq = job.stream[0][job.stream[0].size() - 3].seq;                                   // sequence repeat
    job.stream[0].insert(job.stream[0].end() - 1, late);
    // A few pixels of the non-discarding states discard, and every shader
    // returns one tag that is not in flight
    job.shader.bad_discard_rate = 0.0005;
    knobs.shader.bad_tag_rate = 0.001;
    knobs.shader.bad_tag_limit = 1;
    if (seed % 2 == 0) {
      knobs.layout.ring_size = 128;
      knobs.layout.list_wm = 100;
      knobs.layout.prim_blocks = 256;
      knobs.layout.prim_wm = 240;
    }
  } else if (test == "reset_mid") {
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.reset_after = 3000;
    knobs.dram.b_delay_max = 200;
  } else if (test == "reset_sweep") {
    // Loads and every store kind, and small rings on even seeds and for
    // +at=partial, so that partial renders happen
    std::string at = plusarg(argc, argv, "at", "any");
    knobs.sweep_at = -1;
    for (int a = 0; a < kAtCount; a++)
      if (at == sweep_name(a)) knobs.sweep_at = a;
    if (knobs.sweep_at < 0) {
      std::printf("FAIL qm_top: unknown reset point %s\n", at.c_str());
      return 1;
    }
    knobs.sweep_one = plusarg(argc, argv, "scope", "all") == "one";
    knobs.sweep_idle = std::atoi(plusarg(argc, argv, "idle", "0").c_str());

    // A partial render needs a stop while no instance has ended. At a
    // partial render every binner gets about 150 triangles and, with two or
    // four, a stop after 8 primitive blocks.
    bool partial = knobs.sweep_at == kAtPartial;
    job = random_scene(seed, insts, partial ? 150 * std::max(insts, 2) : 300, 128, 96, format_code);
    job.desc.flags = kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs | kFlagColorLoad | kFlagZsLoad;
    if (seed % 2 == 0 || partial) {
      knobs.layout.ring_size = 128;
      knobs.layout.list_wm = 100;
      knobs.layout.prim_blocks = 256;
      knobs.layout.prim_wm = partial && insts > 1 ? 248 : 240;
    }
    knobs.dram.b_delay_max = 200;
  } else if (test == "abort_stale") {
    // Fixed reads of 200 to 400 cycles by seed, unless +latency is given,
    // so every response due at the abort arrives after it. The load point
    // loads color and D24S8.
    std::string at = plusarg(argc, argv, "at", "fetch");
    knobs.stale_at = -1;
    for (int a = 0; a < kStaleCount; a++)
      if (at == stale_name(a)) knobs.stale_at = a;
    if (knobs.stale_at < 0) {
      std::printf("FAIL qm_top: unknown abort point %s\n", at.c_str());
      return 1;
    }
    knobs.stale_one = plusarg(argc, argv, "scope", "all") == "one";
    job = random_scene(seed, insts, 300, 128, 96, format_code);
    if (knobs.stale_at == kStaleLoad) job.desc.flags |= kFlagColorLoad | kFlagZsLoad;
    if (!latency) knobs.dram.read_latency_min = knobs.dram.read_latency_max = 200 + 40 * (uint32_t)((seed + 5) % 6);
    knobs.dram.b_delay_max = 200;

    // Small rings from seed 4 on, so that partial renders fetch and load
    // while an input is still open, and the abort must then drain it
    if (seed >= 4) {
      knobs.layout.ring_size = 128;
      knobs.layout.list_wm = 100;
      knobs.layout.prim_blocks = 256;
      knobs.layout.prim_wm = 240;
      knobs.stale_open = true;
    }
  } else if (test == "abort_writes") {
    // Fixed B delay of 200 to 400 cycles by seed, unless +bdelay is given,
    // so the writes outstanding at the abort are answered after it
    std::string at = plusarg(argc, argv, "at", "store");
    knobs.writes_at = -1;
    for (int a = 0; a < kWritesCount; a++)
      if (at == writes_name(a)) knobs.writes_at = a;
    if (knobs.writes_at < 0) {
      std::printf("FAIL qm_top: unknown abort point %s\n", at.c_str());
      return 1;
    }
    knobs.writes_one = plusarg(argc, argv, "scope", "all") == "one";
    job = random_scene(seed, insts, 300, 128, 96, format_code);
    if (knobs.writes_at == kWritesStore) job.desc.flags |= kFlagStoreSamp | kFlagStoreZs;
    if (!b_delay) knobs.dram.b_delay_min = knobs.dram.b_delay_max = 200 + 40 * (uint32_t)((seed + 5) % 6);
  } else if (test == "stale_tag") {
    insts = 4;
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.stale_tag = true;
  } else if (test == "abort_restart") {
    // DESC_LO of instance 0 in cycle F + at, F the first cycle in which
    // STATUS of instance 1 reads BUSY low at the end of its remote abort
    std::string at = plusarg(argc, argv, "at", "0");
    restart_at = std::atoi(at.c_str());
    if (at.empty() || at.find_first_not_of("0123456789") != std::string::npos || restart_at > 8) {
      std::printf("FAIL qm_top: offset %s from F not 0 to 8\n", at.c_str());
      return 1;
    }
    insts = 2;
    job = abort_restart_setup(seed, knobs, placed);
  } else if (test == "axi_error") {
    // Class 2 needs a color load, class 3 a tail cache that evicts. Each
    // binner of class 3 takes 400 triangles, so instance 0 re-misses too.
    knobs.abort_class = std::atoi(plusarg(argc, argv, "class", "4").c_str());
    int side = knobs.abort_class == 3 ? 384 : 128;
    job = random_scene(seed, insts, knobs.abort_class == 3 ? 400 * std::max(insts, 2) : 300, side, side, kFormatRgba8,
                       knobs.abort_class == 3 ? 16 : 1);
    if (knobs.abort_class == 2) job.desc.flags |= kFlagColorLoad;
    // SLVERR and DECERR alternate over the classes and the seeds, so each
    // seed has both responses on reads and on writes
    knobs.abort_resp = ((seed + (uint64_t)knobs.abort_class) & 1) ? 2 : 3;
    knobs.shader.latency_min = 1000;
    knobs.shader.latency_max = 2000;
  } else if (test == "abort_full") {
    // Software abort with every tag at the shader and some quads returned
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.abort_full = true;
    knobs.shader.latency_min = 3000;
    knobs.shader.latency_max = 6000;
  } else if (test == "abort_start") {
    // Instance 0 is aborted once instance 1 reads STATUS.FETCH high
    // (+when=fetch), or instance 1 is started while instance 0 shows the
    // abort (+when=shown). Reads of 100 cycles and more keep instance 1
    // fetching its descriptor when the abort rises.
    job = random_scene(seed, std::max(insts, 2), 300, 128, 128, kFormatRgba8);
    insts = std::max(insts, 2);
    knobs.abort_start = plusarg(argc, argv, "when", "fetch") == "shown" ? 2 : 1;
    knobs.dram.read_latency_min = std::max<uint32_t>(knobs.dram.read_latency_min, 100);
    knobs.dram.read_latency_max = std::max(knobs.dram.read_latency_max, knobs.dram.read_latency_min);
  } else if (test == "abort_late") {
    // The descriptor read of instance 0 fails, and the last of four
    // instances is started only once the others show abort done
    insts = 4;
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.abort_late = true;
  } else if (test == "abort_stop") {
    // A job on four instances fails and instance 1 is never started for
    // it. The next job runs on instances 0 and 1 with the streams of a
    // four-instance scene, and streams 2 and 3 feed the failed job.
    insts = 4;
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.abort_stop = true;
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
    // No random delay anywhere, so the four instances stay in step. A short
    // scene (+tris) is cut only once or twice and must show one partial
    // render instead of three.
    insts = 4;
    bool short_scene = !plusarg(argc, argv, "tris", "").empty();
    if (plusarg(argc, argv, "target", "").empty()) {
      width = 256;
      height = 192;
    }
    job = lockstep_scene(seed, short_scene ? triangles : 1500, width, height);
    if (short_scene) fewest_partials = 1;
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
  } else if (test == "read_depth") {
    // Fixed read latency of 200 with AR and R never stalled. The D24S8 load
    // reads two-beat bursts, so the tile-load class can hold 32 of them in its
    // 64-beat buffer beside the render fetch of the tiles ahead. +fetch_only=1
    // leaves the descriptor loads out, so that the render fetch reads alone.
    job = random_scene(seed, insts, triangles, width, height, kFormatRgba8);
    if (plusarg(argc, argv, "fetch_only", "0") == "0") job.desc.flags |= kFlagColorLoad | kFlagZsLoad;
    knobs.dram.read_latency_min = knobs.dram.read_latency_max = 200;
    knobs.dram.ar_stall = knobs.dram.r_gap = 0;
  } else if (test == "store_fair") {
    // Small rings, so partial renders store samples and D24S8 of every
    // rendered tile, and slow B responses, so the store kinds compete
    if (plusarg(argc, argv, "target", "").empty()) width = height = 128;
    job = random_scene(seed, insts, triangles, width, height, format_code);
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 240;
    if (!b_delay) knobs.dram.b_delay_min = knobs.dram.b_delay_max = 360;
  } else if (test == "sparse") {
    // One list block per touched tile and binner, so the rings hold the
    // whole frame and no partial render is taken
    if (plusarg(argc, argv, "target", "").empty()) width = height = 2048;
    job = sparse_scene(seed, insts, width, height);
    if (stores == "none") job.desc.flags = 0;
    knobs.layout.ring_size = 8192;
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 40;
  } else if (test == "input_rules") {
    job = input_rules_scene(seed, insts, format_code);
    knobs.geom.marker_fill = true;
    knobs.shader.pad_fill = true;
  } else if (test == "state_count") {
    // Every handle of a full table, and with +count above 256 a descriptor
    // count that must be taken as 256
    job = random_scene(seed, insts, 300, 128, 96, format_code, 1, 256);
    knobs.layout.st_count = (uint16_t)std::atoi(plusarg(argc, argv, "count", "256").c_str());

    // +reserved=1: every other state blends with the reserved factor code
    // 15 and operation codes 5 to 7, which act as ZERO and add
    if (plusarg(argc, argv, "reserved", "0") != "0")
      for (size_t k = 0; k < job.states.size(); k += 2) {
        StateEntry &st = job.states[k];
        st.blend_en = true;
        st.opc = (uint8_t)(5 + (k / 2) % 3);
        st.opa = (uint8_t)(5 + (k / 2 + 1) % 3);
        if (k % 4 == 0) {
          st.srcc = 15;
          st.dsta = 15;
        } else {
          st.dstc = 15;
          st.srca = 15;
        }
      }
  } else if (test == "seq_top") {
    // +at=top ends at 2^32 - 2 with a window of 2^32 - 1, +at=sign crosses
    // 2^31 with the rings of partial
    job = random_scene(seed, insts, 600, 128, 128, format_code);
    if (plusarg(argc, argv, "at", "top") == "top") {
      job.desc.window = 0xffffffffu;
      move_sequences(job, 0);
    } else {
      uint32_t top = 0;
      for (int i = 0; i < job.desc.insts; i++) top = std::max(top, job.stream[i].back().seq);
      move_sequences(job, 0x80000000u - kSeqSpread * top / 2);
      knobs.layout.ring_size = 128;
      knobs.layout.list_wm = 100;
      knobs.layout.prim_blocks = 256;
      knobs.layout.prim_wm = 240;
    }
  } else if (test == "error_codes") {
    // No guard-band triangles and resolved color only, to keep the final
    // job short. Each binner still lists most of the 96 tiles.
    job = random_scene(seed, insts, 800, 384, 256, format_code, 1000);
    job.desc.flags = kFlagStoreColor;

    // +race=1 places accesses and responses to the cycle. Reads, B responses
    // and returns take a fixed time, and no port stalls, so that a job run
    // again after a reset repeats every cycle.
    if (plusarg(argc, argv, "race", "0") != "0") {
      knobs.dram.read_latency_min = knobs.dram.read_latency_max = latency ? latency : 80;
      knobs.dram.b_delay_min = knobs.dram.b_delay_max = b_delay ? b_delay : 16;
      knobs.dram.ar_stall = knobs.dram.aw_stall = knobs.dram.w_stall = knobs.dram.r_gap = 0;
      knobs.shader.latency_min = knobs.shader.latency_max = 40;
      knobs.geom.gap_rate = 0;
    }
  } else if (test == "error_capture") {
    // A target whose edge tiles are clipped, with loads and every store, so
    // that every class but the re-miss reads can fail
    job = random_scene(seed, insts, 60, 72, 40, format_code);
    job.desc.flags = kFlagColorLoad | kFlagZsLoad | kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;
  } else if (test == "counter_timing") {
    job = random_scene(seed, insts, 60 * std::max(insts, 2), 96, 64, format_code);
    job.desc.flags = kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;

    // Dispatch stalls, so that CNT_WAIT_SHADER counts
    knobs.shader.dispatch_stall = 0.3;
  } else if (test == "irq_clear") {
    job = random_scene(seed, insts, 60, 64, 64, format_code);
  } else if (test == "next_frame") {
    job = random_scene(seed, insts, 40 * std::max(insts, 2), 96, 64, format_code);
  } else if (test == "status_phase") {
    // The primitive watermark stops binning after 6 blocks, so the job
    // takes partial renders and passes every phase
    job = random_scene(seed, insts, 80 * std::max(insts, 2), 64, 64, format_code);
    knobs.layout.ring_size = 128;
    knobs.layout.list_wm = 100;
    knobs.layout.prim_blocks = 256;
    knobs.layout.prim_wm = 250;
  } else if (test == "job_repeat") {
    // On even seeds the primitive watermark stops binning after 8 blocks,
    // so both jobs take partial renders
    job = random_scene(seed, insts, 150 * std::max(insts, 2), 128, 96, format_code);

    // A fixed B delay, so that the third job can place CTRL.ABORT in the
    // completion cycle from the last WLAST of the final render
    if (!b_delay) knobs.dram.b_delay_min = knobs.dram.b_delay_max = 12;
    if (seed % 2 == 0) {
      knobs.layout.ring_size = 128;
      knobs.layout.list_wm = 100;
      knobs.layout.prim_blocks = 256;
      knobs.layout.prim_wm = 248;
    }
  } else if (test == "late_pair") {
    LatePairScene scene = late_pair_scene(seed, insts, format_code);
    job = scene.job;
    late_pairs = scene.pairs;
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 40;
  } else if (test == "fetch_order") {
    // Fixed read latency. On the heavy tiles AR is never stalled, and the
    // records of the one-triangle tiles wait behind the primitive blocks.
    // +shape=even holds ARREADY low in 95% of cycles, so the AR channel
    // paces the fetch at about one read in 20 cycles, and the back end keeps
    // the pending queue short.
    insts = 1;
    fetch_shape = plusarg(argc, argv, "shape", "heavy");
    if (fetch_shape == "even") {
      if (plusarg(argc, argv, "target", "").empty()) {
        width = 1024;
        height = 512;
      }
      job = fetch_order_even_scene(seed, width, height);
    } else if (fetch_shape == "heavy") {
      job = fetch_order_scene(seed);
    } else {
      std::printf("FAIL qm_top: unknown fetch_order shape %s\n", fetch_shape.c_str());
      return 1;
    }
    knobs.dram.read_latency_min = knobs.dram.read_latency_max =
        latency ? latency : fetch_shape == "even" ? 100 : 300;
    knobs.dram.ar_stall = fetch_shape == "even" ? 0.95 : 0;
    knobs.dram.r_gap = 0;
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 40;
  } else if (test == "reserve_catchup") {
    reserve = reserve_plan(seed, [&](const char *name, const char *fallback) {
      return plusarg(argc, argv, name, fallback);
    });
    job = reserve_setup(seed, reserve, knobs);
    insts = reserve.insts;
  } else if (test == "stop_bound") {
    stop_plan = stop_bound_plan([&](const char *name, const char *fallback) {
      return plusarg(argc, argv, name, fallback);
    });
    job = stop_bound_setup(seed, stop_plan, knobs);
    insts = stop_plan.insts;
  } else if (test == "ring_resize") {
    // 150 triangles per instance (at least 300) on 128x96 unless +tris and
    // +target are given. With a window of 4 the list watermark of 62 is
    // above the full reserve of 12 tiles, so the smallest ring never runs
    // out.
    bool sized = !plusarg(argc, argv, "target", "").empty();
    job = random_scene(seed, insts, plusarg(argc, argv, "tris", "").empty() ? 150 * std::max(insts, 2) : triangles,
                       sized ? width : 128, sized ? height : 96, format_code);
    job.desc.window = 4;
  } else if (test == "reset_mix") {
    mix_at = -1;
    for (int a = 0; a < kMixAtCount; a++)
      if (plusarg(argc, argv, "at", "render") == mix_at_name(a)) mix_at = a;
    if (mix_at < 0) {
      std::printf("FAIL qm_top: unknown reset point %s\n", plusarg(argc, argv, "at", "").c_str());
      return 1;
    }
    insts = reset_mix_setup(mix_at, seed, format_code, job, knobs);
  } else if (test == "start_probe") {
    probe_case = probe_case_code(plusarg(argc, argv, "case", "done_abort"));
    if (probe_case < 0) {
      std::printf("FAIL qm_top: unknown start probe case %s\n", plusarg(argc, argv, "case", "").c_str());
      return 1;
    }
    probe_at = std::atoi(plusarg(argc, argv, "at", "0").c_str());
    probe_same = plusarg(argc, argv, "tag", "new") == "same";
    insts = start_probe_setup(probe_case, seed, format_code, job, knobs, probe_slow);
    knobs.dram.b_floor = [&probe_slow](uint64_t addr) { return probe_slow.floor(addr); };
  } else if (test == "store_order") {
    // Every store kind unless +stores says otherwise, and short shader
    // latencies, so that the held quads decide which tiles complete late.
    // +slow=color, samples or zs answers the writes of one surface after
    // 600 cycles.
    if (plusarg(argc, argv, "target", "").empty()) {
      width = 256;
      height = 192;
    }
    job = random_scene(seed, insts, triangles, width, height, format_code);
    std::string kinds = plusarg(argc, argv, "stores", "all");
    job.desc.flags = kinds == "color"    ? kFlagStoreColor
                     : kinds == "copies" ? kFlagStoreSamp | kFlagStoreZs
                                         : kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;
    knobs.shader.latency_min = 20;
    knobs.shader.latency_max = 200;
    late_quads.seed = seed;
    late_quads.hold_max = (uint32_t)std::atoi(plusarg(argc, argv, "hold", "10000").c_str());
    late_quads.hold_min = late_quads.hold_max / 5;
    std::string slow = plusarg(argc, argv, "slow", "none");
    int surface = slow == "samples" ? kSurfaceSamples : slow == "zs" ? kSurfaceZs : kSurfaceResolved;
    if (slow != "none")
      knobs.dram.b_floor = [&placed, surface](uint64_t addr) -> uint32_t {
        return placed && store_surface(*placed, surface).holds(addr) ? 600 : 0;
      };
  } else if (test == "bad_tag") {
    job = random_scene(seed, insts, 300, 128, 128, kFormatRgba8);
    knobs.shader.bad_tag_rate = 0.01;
  } else {
    std::printf("FAIL qm_top: unknown test %s\n", test.c_str());
    return 1;
  }

  // Shader latency bounds over those of the test
  int shader_min = std::atoi(plusarg(argc, argv, "shader_min", "0").c_str());
  int shader_max = std::atoi(plusarg(argc, argv, "shader_max", "0").c_str());
  if (shader_min > 0) knobs.shader.latency_min = (uint32_t)shader_min;
  if (shader_max > 0) knobs.shader.latency_max = (uint32_t)shader_max;
  if (knobs.shader.latency_max < knobs.shader.latency_min) knobs.shader.latency_max = knobs.shader.latency_min;
  uint64_t max_cycles = std::strtoull(plusarg(argc, argv, "max_cycles", "0").c_str(), nullptr, 0);
  if (max_cycles) knobs.max_cycles = max_cycles;
  if (insts > job.desc.insts) job.desc.insts = (uint8_t)insts;
  if (test == "abort_stop") job.desc.insts = 2;

  // Pair returns placed by the probe
  LatePairProbe pairs(late_pairs, knobs.shader.latency_min);
  if (test == "late_pair")
    knobs.shader.retime = [&pairs](int instance, const QuadDispatch &q, uint64_t due) {
      return pairs.retime(instance, q, due);
    };
  StoreOrderProbe store_order(late_quads, job.states);
  if (test == "store_order")
    knobs.shader.retime = [&store_order](int instance, const QuadDispatch &q, uint64_t due) {
      return store_order.retime(instance, q, due);
    };

  std::vector<TopType *> tops;
  for (int i = 0; i < std::max<int>(insts, job.desc.insts); i++) tops.push_back(make_top());
  Harness<TopType> harness(tops, job, knobs);
  placed = &harness.job().desc;
  probe_slow.desc = placed;
  int active = job.desc.insts;
  BlendProbe blend(job, active, late_tests);
  ReadDepthProbe reads;
  FrameEndProbe frame;
  StoreFairProbe fair;
  StoredTileProbe stored;
  FetchOrderProbe fetch_order;
  TileGapProbe gaps;
  SparseWork sparse_work;
  SidebandProbe sideband(active, job.desc.window);
  PortEvents port_events[kMaxInstances];
  ReserveProbe reserve_probe;
  StopBoundProbe stop_probe(job);

  // Cycles ahead of the window on the sideband with no triangle waiting, so
  // that winp is the last marker or cutp. The counter does not count these.
  // A triangle may wait while one is at the port or one taken at the port
  // has a sequence number at or above cutp.
  uint8_t presented[kMaxInstances] = {};
  uint64_t last_taken[kMaxInstances] = {};  // one above the last triangle taken at the port
  uint64_t ahead_unwaited[kMaxInstances] = {};
  uint64_t fetch_span[kMaxInstances] = {};  // job start to the first bundle showing active
#ifndef QM_TB_MOCK
  uint64_t first_assertion = 0;
#endif
  harness.on_sample = [&](const TopType &top, int instance, uint64_t cycle) {
    // The counters restart at a reset, and so do their references. The
    // second job of job_repeat restarts them with its DESC_LO write.
    bool restart = test == "job_repeat" && instance == 0 && top.psel && top.penable && top.pwrite && top.pready &&
                   top.paddr == QM_REG_DESC_LO;
    if (restart) {
      sideband = SidebandProbe(active, job.desc.window);
      for (int i = 0; i < kMaxInstances; i++) {
        presented[i] = 0;
        last_taken[i] = 0;
        ahead_unwaited[i] = 0;
      }
    }
    if (!top.rst_n) {
      sideband = SidebandProbe(active, job.desc.window);
      if (instance < kMaxInstances) {
        port_events[instance] = PortEvents();
        presented[instance] = 0;
        last_taken[instance] = 0;
        ahead_unwaited[instance] = 0;
      }
    }
    cover.sample(top, instance);
#ifndef QM_TB_MOCK
    // Only a run with +verilator+error+limit gets past its first assertion
    if (!first_assertion && context()->errorCount()) {
      first_assertion = cycle;
      std::printf("first assertion failure by cycle %llu\n", (unsigned long long)cycle);
    }
#endif
    if (test == "blend_latency") blend.sample(top, instance, cycle);
    if (test == "read_depth") reads.sample(top, instance, cycle);
    if (test == "store_fair") fair.sample(top, instance, cycle, harness.job().desc);
    if (test == "store_order") store_order.sample(top, instance, cycle, harness.job().desc);
    if (test == "partial_8k") stored.sample(top, instance, cycle, harness.job().desc);
    if (test == "sparse") {
      gaps.sample(top, instance, cycle);
      sparse_work.sample(top, instance, cycle);
    }
    if (instance < kMaxInstances) {
      bool fresh = !port_events[instance].started;
      count_port_events(top, port_events[instance], cycle);
      if (fresh || port_events[instance].start_cycle == cycle) fetch_span[instance] = 0;
      if (port_events[instance].started && !fetch_span[instance] && wide_get(top.sb_out, kSbActive, 1))
        fetch_span[instance] = cycle - port_events[instance].start_cycle;
    }
    frame.sample(top, instance, cycle);
    if (test == "late_pair") pairs.sample(top, instance, cycle);
    if (test == "reserve_catchup" && instance == (int)tops.size() - 1) reserve_probe.sample(tops, active);
    if (test == "stop_bound" && instance == (int)tops.size() - 1)
      stop_probe.sample(tops, active, harness.dram(), harness.job().desc);
    if (test == "fetch_order") fetch_order.sample(top, instance, cycle, harness.dram(), frame.desc_addr);
    if (instance < kMaxInstances) {
      bool triangle = top.s_tri_tvalid && !top.s_tri_tuser;
      presented[instance] = (uint8_t)(presented[instance] << 1 | triangle);
      if (triangle && top.s_tri_tready) last_taken[instance] = wide_get(top.s_tri_tdata, kTriSeqLsb, 32) + 1;
    }
    if (instance == (int)tops.size() - 1) {
      uint64_t before[kMaxInstances];
      std::copy(sideband.ahead, sideband.ahead + kMaxInstances, before);
      sideband.sample(tops);
      for (int i = 0; i < active && i < kMaxInstances; i++) {
        uint64_t cutp = wide_get(tops[i]->sb_out, kSbFieldCutp, 32);
        bool waiting = (presented[i] & 7) || last_taken[i] > cutp;
        ahead_unwaited[i] += sideband.ahead[i] > before[i] && !waiting;
      }
    }
  };
  bool passed = test == "error_codes"  ? ErrorCodes<TopType>(harness, plusarg(argc, argv, "race", "0") != "0").run()
                : test == "error_capture" ? ErrorCapture<TopType>(harness).run()
                : test == "counter_timing" ? CounterTiming<TopType>(harness).run()
                : test == "status_phase" ? StatusPhase<TopType>(harness).run()
                : test == "next_frame" ? NextFrame<TopType>(harness).run()
                : test == "irq_clear" ? IrqClear<TopType>(harness).run()
                : test == "job_repeat" ? JobRepeat<TopType>(harness).run()
                : test == "ring_resize" ? RingResize<TopType>(harness).run()
                : test == "reset_mix"   ? ResetMix<TopType>(harness, mix_at).run()
                : test == "abort_restart" ? AbortRestart<TopType>(harness, restart_at).run()
                : test == "start_probe"
                    ? StartProbe<TopType>(harness, probe_case, probe_at, probe_same, probe_slow).run()
                                       : harness.run();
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
    // The model's lists of the same epochs tell whether the scene holds a
    // list of two or more blocks at all
    Job cut_job = job;
    cut_job.cuts = sideband.cuts;
    RefModel model(cut_job);
    model.run();
    uint32_t hot_tile = 256 + 1;
    std::printf("model lists of two or more blocks by binner:");
    uint64_t model_chained = 0;
    for (int b = 0; b < active; b++) {
      uint64_t chained = 0, hot_entries = 0, hot_blocks = 0, longest = 0;
      for (int e = 0; e < model.epochs(); e++)
        for (const auto &list : model.binned(b, e).lists) {
          uint32_t blocks = list_blocks_of(list.second);
          chained += blocks >= 2;
          longest = std::max<uint64_t>(longest, blocks);
          if (list.first != hot_tile) continue;
          hot_entries += list.second.size();
          hot_blocks += blocks;
        }
      model_chained += chained;
      std::printf(" [%d] %llu (longest %llu, tile (1, 1) %llu entries in %llu blocks)", b, (unsigned long long)chained,
                  (unsigned long long)longest, (unsigned long long)hot_entries, (unsigned long long)hot_blocks);
    }
    std::printf("\n");
    if (!c.chained_lists && !model_chained)
      std::printf("no list of two or more blocks in the model either, so the scene has none\n");
    require(c.peak_in_flight == 256, "256 quads at the shader");
    require(cover.contexts_seen == 4ull * (uint64_t)insts, "every depth context bound on every instance");
    require(cover.binds_by_slot[0] && cover.binds_by_slot[1], "both color slots bound");
    require(c.remiss_reads > 0 && c.record_writes > c.touched_tiles, "tail cache eviction with a re-miss");
    require(c.chained_lists > 0, "list of two or more blocks");
  }
  if (plusarg(argc, argv, "straddle", "0") != "0")
    require(c.straddles > 0, "list entry moved past the bytes left in a block");

  // Premises of the review scenes
  if (test == "scene" && scene.find("hiz_less_greater") != std::string::npos) {
    for (int i = 0; i < active; i++) {
      uint32_t rejects = 0;
      bool read = apb_read_after(tops, i, (uint16_t)(kCounterBase + 4 * kCntHizRejects), rejects);
      std::printf("hiz_less_greater: instance %d CNT_HIZ_REJECTS %u%s\n", i, rejects, read ? "" : ", not readable");
      require(read && rejects > 0, "8x8 block rejected by HiZ (CNT_HIZ_REJECTS)");
    }
  }
  if (test == "scene" && scene.find("untouched_stored") != std::string::npos) {
    Job cut_job = job;
    cut_job.cuts = sideband.cuts;
    RefModel model(cut_job);
    model.run();
    bool skipped = true, loaded = false;
    for (int e = 1; e < model.epochs(); e++)
      for (const TileCommand &command : model.tile_commands(0, e)) {
        if (command.tile != 0) continue;
        if (e < model.epochs() - 1) skipped &= !command.touched;
        else loaded = command.color_load;
      }
    std::printf("untouched_stored: %zu partial renders, tile (0, 0) %s the later partial renders and %s in the "
                "final render\n",
                c.partial_renders, skipped ? "left out of" : "drawn in", loaded ? "loaded" : "not loaded");
    require(c.partial_renders >= 3, "three or more partial renders");
    require(skipped && loaded, "tile (0, 0) left out of the later partial renders and loaded in the final render");
  }
  if (test == "partial" || test == "partial_marker" || test == "partial_sync" || test == "partial_8k")
    require(c.partial_renders >= fewest_partials,
            fewest_partials > 1 ? "three or more partial renders" : "a partial render");
  if (test == "partial_sync") require(c.joint_stops > 0, "four stops raised in one cycle");
  if (test == "partial_8k") {
    uint64_t far = 0;
    for (const Traffic &t : harness.traffic) far += t.far_loads;
    require(far > 0, "tile at owner order index 4,096 or above loaded after a partial store");

    // Stored tiles in every quarter of the 65,536-bit RAM of one instance
    stored.finish(active, harness.dram(), harness.job().desc);
    stored.print(active);
    for (const std::string &e : stored.errors) std::printf("ERROR: %s\n", e.c_str());
    passed &= stored.errors.empty();
    if (active == 1) {
      const StoredTileProbe::Lane &lane = stored.lane(0);
      require(lane.drawn[1] > 0, "drawn tile at owner order index 16,384 to 32,767 loaded after a partial store");
      require(lane.drawn[2] > 0, "drawn tile at owner order index 32,768 to 49,151 loaded after a partial store");
      require(lane.drawn[3] > 0, "drawn tile at owner order index 49,152 or above loaded after a partial store");
    }
  }
  if (test == "partial_marker") require(c.cuts_past_marker > 0, "cut with an instance ahead by a marker");
  if (test == "seq_top") {
    std::printf("seq_top: window 0x%x, cuts:", job.desc.window);
    for (uint32_t cut : sideband.cuts) std::printf(" 0x%08x", cut);
    std::printf("\n");
    if (plusarg(argc, argv, "at", "top") != "top") require(c.partial_renders >= 1, "partial render near 2^31");
  }
  if (test == "slot_wait") require(cover.slot_wait_cycles > 0, "return waiting for a color slot");
  if (test == "abort_full") require(c.abort_cycle > 0, "abort with 256 quads at the shader");
  if (test == "abort_start" && knobs.abort_start == 1)
    require(c.late_in_fetch, "abort shown while instance 1 fetches its descriptor");
  if (test == "abort_start" && knobs.abort_start == 2)
    require(c.late_in_abort, "DESC_LO of instance 1 written while instance 0 shows the abort");
  if (test == "abort_late") {
    require(c.mid_in_abort, "DESC_LO of instance 2 written while instance 0 shows the abort");
    require(c.last_by_owe, "DESC_LO of instance 3 written with an owe bit and no abort shown");
  }
  if (test == "abort_stop") require(c.stale_owe, "owe bit for instance 1 left at the start of the next job");

  if (test == "read_depth") {
    reads.print(active);
    for (const std::string &e : reads.errors) std::printf("ERROR: %s\n", e.c_str());
    passed &= reads.errors.empty();
    uint32_t peak = 0, fetch_peak = 0;
    for (int i = 0; i < active; i++) {
      peak = std::max(peak, reads.figures(i).peak);
      fetch_peak = std::max(fetch_peak, reads.figures(i).id_peak[ReadDepthProbe::kFetchId]);
    }
    require(peak == ReadDepthProbe::kLimit, "64 reads outstanding on one instance");
    require(fetch_peak == ReadDepthProbe::kLimit, "64 render-fetch reads outstanding on one instance");
  }

  // Store order across kinds
  if (test == "store_fair") {
    fair.print(active);
    bool in_order = fair.check(active, harness.job().desc);
    for (const std::string &e : fair.errors) std::printf("ERROR: %s\n", e.c_str());
    if (fair.worst_lag() > StoreFairProbe::kWindowTiles)
      std::printf("FAIL: a store burst came %llu tiles behind the latest tile storing, window %llu\n",
                  (unsigned long long)fair.worst_lag(), (unsigned long long)StoreFairProbe::kWindowTiles);
    passed &= in_order;
    require(c.partial_renders >= 1, "partial render");
  }

  // Store order against completion
  if (test == "store_order") {
    Job cut_job = job;
    cut_job.cuts = sideband.cuts;
    RefModel model(cut_job);
    model.run();
    bool in_order = store_order.check(active, model, harness.job().desc);
    store_order.print(active);
    for (const std::string &e : store_order.errors) std::printf("ERROR: %s\n", e.c_str());
    passed &= in_order;
    bool every = true;
    for (int i = 0; i < active; i++) every &= store_order.figures(i).overtaken > 0;
    require(every, "tile stored after a later tile on every instance");
  }

  // Late pairs ending their tiles
  if (test == "late_pair") {
    LatePairProbe::Counts n = pairs.count();
    std::printf("late pairs: %zu planned, %zu with B 1 to 3 cycles after A (%zu, %zu and %zu), %zu reversed, "
                "%zu tiles ending otherwise, third-last return at least %llu cycles before the pair\n",
                n.planned, n.in_order, n.by_gap[1], n.by_gap[2], n.by_gap[3], n.reversed, n.missed,
                (unsigned long long)n.least_lead);
    require(n.in_order >= LatePairProbe::kWanted, "50 late pairs with B 1 to 3 cycles after A at a tile end");
    require(n.reversed > 0, "late pair with A 1 to 3 cycles after B at a tile end");
  }

  // Render-fetch priority
  if (test == "fetch_order") {
    fetch_order.print();
    for (const std::string &e : fetch_order.errors) std::printf("ERROR: %s\n", e.c_str());
    passed &= fetch_order.errors.empty();
    require(fetch_order.ars[FetchOrderProbe::kPrim] > 64, "more than 64 primitive block reads");
    require(fetch_order.records_checked >= 100, "100 record reads checked");
    if (fetch_shape == "even")
      require(fetch_order.heads_due * 10 >= fetch_order.blocks_seen() * 9,
              "nine in ten primitive blocks made due in merge order");
  }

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

  // Tile gaps of the sparse frame
  if (test == "sparse") {
    gaps.print(active);
    RefModel plain(job);
    plain.run();
    sparse_work.print(active, plain);
    TileGapProbe::Summary warm = gaps.summary(true);
    if (!warm.count) {
      std::printf("FAIL: no tile boundary after the first four tiles\n");
      passed = false;
    } else if (warm.over) {
      std::printf("TARGET MISSED: %zu tile gaps above 16 cycles, worst %llu\n", warm.over,
                  (unsigned long long)warm.worst);
      passed = false;
    }
  }

  // Frame end on the resolved-color store
  if (test == "frame_end") {
    uint8_t bytes[kDescBytes];
    harness.dram().read(frame.desc_addr, bytes, kDescBytes);
    FrameEndProbe::Figures f = frame.figures(JobDesc::decode(bytes));
    std::printf("frame end, %s stores, %d instances: last return at %llu, resolved-color AW %lld cycles after it "
                "(%zu resolved stores), last store of any kind %lld cycles after it (%zu other stores)\n",
                stores.c_str(), active, (unsigned long long)f.last_return, (long long)f.color_end, f.color_stores,
                (long long)f.store_end, f.other_stores);
    RefModel plain(job);
    plain.run();
    for (int i = 0; i < active; i++) {
      std::vector<TileCommand> order = plain.tile_commands(i, 0);
      if (order.size() < 2) continue;
      auto last_of = [&](uint32_t tile) -> long long {
        auto it = frame.tile_last_return[i].find(tile);
        return it == frame.tile_last_return[i].end() ? -1 : (long long)it->second;
      };
      long long a = last_of(order[order.size() - 2].tile), b = last_of(order.back().tile);
      std::printf("  instance %d: last two tiles (%u, %u) and (%u, %u) last returned at %lld and %lld\n", i,
                  order[order.size() - 2].tile & 255, order[order.size() - 2].tile >> 8, order.back().tile & 255,
                  order.back().tile >> 8, a, b);
    }
    if (!f.color_stores) {
      std::printf("FAIL: no resolved-color store seen\n");
      passed = false;
    } else if (passed && stores == "color" && f.color_end > 400) {
      std::printf("TARGET MISSED: frame end %lld cycles above 400\n", (long long)f.color_end);
      passed = false;
    }
  }

  // Return to color-slot write
  if (test == "blend_latency") {
    blend.finish(m.partial_renders);
    for (const std::string &e : blend.errors) std::printf("ERROR: %s\n", e.c_str());
    if (!blend.errors.empty()) passed = false;
    if (!blend.observed_write) {
      std::printf("FAIL: bl_obs_write_valid and bl_obs_write_tag are not in this build of qm_top\n");
      passed = false;
    }
    std::printf("slot waits: or_ax_slot_wait high in %llu instance-cycles, returns marked as waiting for their slot "
                "unretired in %llu\n",
                (unsigned long long)blend.slot_wait_cycles, (unsigned long long)blend.slot_wait_seen);
    std::printf("interlock buffer: %llu quads parked, %llu withdrawn from s1, %llu replays, %llu of them holding "
                "a retire beat\n",
                (unsigned long long)blend.parks, (unsigned long long)blend.withdrawals,
                (unsigned long long)blend.replays, (unsigned long long)blend.forced_replays);
    auto print_group = [](const char *what, const BlendProbe::Group &g) {
      std::printf("  %s: %llu quads, %llu above 12, worst %llu\n  histogram:", what, (unsigned long long)g.quads,
                  (unsigned long long)g.late, (unsigned long long)g.worst);
      for (int b = 0; b < BlendProbe::kBuckets; b++)
        if (g.histogram[b])
          std::printf(" %d%s:%llu", b, b == BlendProbe::kBuckets - 1 ? "+" : "", (unsigned long long)g.histogram[b]);
      std::printf("\n");
      if (!g.worst_text.empty()) std::printf("  worst: %s\n", g.worst_text.c_str());
    };
    for (int k = 0; k <= BlendProbe::kKinds; k++) {
      const BlendProbe::Figures &f = k < BlendProbe::kKinds ? blend.figures[k] : blend.total;
      std::printf("return to write, %s, latency %s, %d instances, %s: %llu returned, %llu waited for a color slot "
                  "(worst %llu), %llu without a write\n",
                  format.c_str(), shader_latency.c_str(), active,
                  k < BlendProbe::kKinds ? BlendProbe::kind_name(k) : "all states", (unsigned long long)f.returned,
                  (unsigned long long)f.slot_waits, (unsigned long long)f.slot_wait_worst,
                  (unsigned long long)f.unwritten);
      print_group("counted, return to write", f.counted);
      print_group("behind a pending quad, its end to write", f.waited);
      if (late_tests) {
        std::printf("  returned quads failing every late test: %llu\n", (unsigned long long)f.killed);
        print_group("counted, returned 12 cycles or less after a quad failing the late test", f.after_kill);
      }
      if (!blend.observed_write) continue;
      if (k < BlendProbe::kKinds && f.counted.quads == 0) {
        std::printf("FAIL: no counted quad for %s\n", BlendProbe::kind_name(k));
        passed = false;
      }
      if (k == BlendProbe::kKinds && f.unwritten) {
        std::printf("FAIL: %llu returned quads without a color-slot write\n", (unsigned long long)f.unwritten);
        passed = false;
      }
    }
    if (late_tests && blend.observed_write && !blend.total.after_kill.quads) {
      std::printf("FAIL: no counted quad returned 12 cycles or less after a quad failing the late test\n");
      passed = false;
    }
    for (const std::string &miss : blend.misses) std::printf("MISS: %s\n", miss.c_str());
    if (blend.observed_write && blend.total.counted.late) {
      std::printf("TARGET MISSED: blend latency of %llu counted quads above 12 cycles, worst %llu\n",
                  (unsigned long long)blend.total.counted.late, (unsigned long long)blend.total.counted.worst);
      passed = false;
    }
  }

  if (test == "reserve_catchup") passed &= reserve_report(reserve, job, reserve_probe, sideband.cuts);
  if (test == "stop_bound") passed &= stop_bound_report(stop_plan, job, stop_probe, sideband.cuts);

  // Window and partial paths
  if (test == "window" || test == "window_nomarker") {
    for (int i = 0; i < active; i++)
      std::printf("instance %d: %llu cycles ahead of the window limit (longest %llu, %llu with no triangle at the "
                  "input), winp above cutp for %llu cycles\n",
                  i, (unsigned long long)sideband.ahead[i], (unsigned long long)sideband.longest_ahead[i],
                  (unsigned long long)ahead_unwaited[i], (unsigned long long)sideband.raised[i]);
    for (int i = 0; i < active; i++) {
      std::printf("instance %d: job start at %llu, active from %llu, first accept at %llu, first holds (cycle, "
                  "length):",
                  i, (unsigned long long)port_events[i].start_cycle, (unsigned long long)sideband.active_from[i],
                  (unsigned long long)sideband.first_accept[i]);
      for (const auto &run : sideband.run_starts[i]) std::printf(" %llu/%u", (unsigned long long)run.first, run.second);
      std::printf("\n");
    }
    std::printf("largest cutp above the lowest winp: %u, window %u, instance 0 released when the lowest winp "
                "of the others reached %u\n",
                sideband.max_lead, job.desc.window, sideband.released_at[0]);
    if (sideband.ahead[0] < 1000) {
      std::printf("FAIL: instance 0 was not held by the window\n");
      passed = false;
    }
  }
  if (test == "partial" || test == "partial_additive") {
    Job cut_job = job;
    cut_job.cuts = sideband.cuts;
    RefModel model(cut_job);
    model.run();
    uint32_t reloaded = 0;
    for (int i = 0; i < active; i++)
      for (int e = 1; e < model.epochs(); e++)
        for (const TileCommand &c : model.tile_commands(i, e)) reloaded += c.touched && c.color_load;
    std::printf("partial renders %zu, touched tiles loaded back after a partial store %u\n", sideband.cuts.size(),
                reloaded);
    if (sideband.cuts.empty() || !reloaded) {
      std::printf("FAIL: no tile was rendered across a partial render\n");
      passed = false;
    }
  }

  // Event counters against the model with the cuts seen, and the ports
  bool counted_test = test == "counters" || test == "blend_latency" || test == "frame_end" || test == "tile_gap" ||
                      test == "binner_rate" || test == "window" || test == "window_nomarker" ||
                      test == "partial" || test == "partial_additive" || test == "reset_sweep" ||
                      test == "input_rules" || test == "state_count" || test == "seq_top" ||
                      test == "job_repeat" || test == "store_order";
  if (counted_test && !kCountersInMap) {
    std::printf("event counters are not in this register map, so they are not checked\n");
    if (test == "counters") {
      std::printf("FAIL: no event counters to check\n");
      passed = false;
    }
  } else if (counted_test) {
    Job cut_job = job;
    cut_job.cuts = sideband.cuts;
    RefModel model(cut_job);
    model.run();
    CounterInputs in;
    in.model = &model;
    in.insts = active;
    for (int i = 0; i < active && i < kMaxInstances; i++) {
      in.ports[i] = port_events[i];
      in.window_ahead[i] = sideband.ahead[i] - ahead_unwaited[i];
      in.window_ahead_lagged[i] = sideband.ahead_lagged[i];
      in.window_episodes[i] = sideband.episodes[i];
    }
    for (const StateEntry &st : job.states) in.early_tests |= st.ztest || st.sten;
    in.window_check = test == "window" || test == "window_nomarker";
    if (m.peak_in_flight >= 256 && test != "reset_sweep" && test != "job_repeat") in.tag_wait_expected = 1;

    // A full state table takes longer to fetch than the usual slack allows
    if (test == "state_count")
      for (int i = 0; i < active && i < kMaxInstances; i++)
        in.phase_slack = std::max<uint64_t>(in.phase_slack, 2000 + fetch_span[i]);
    uint32_t counted[kMaxInstances][kCounters] = {};
    int failures = check_counters(tops, in, counted);
    if (failures) {
      std::printf("FAIL: %d event counter checks failed\n", failures);
      passed = false;
    }

    // The path each test is named for, as the counters show it. Instance 0
    // waits for the window from its start until instance 1 raises winp, by
    // the marker at 6,000 or by the far triangle waiting at its input from
    // 20,000. Without the marker the far triangle itself waits for the
    // window, because instance 0 is still far behind it.
    uint64_t midway = (kWindowMarkerAt + kWindowFarAt) / 2;
    if (test == "window") {
      require(counted[0][kCntWaitWindow] >= 1000 && counted[0][kCntWaitWindow] < midway,
              "CNT_WAIT_WINDOW of instance 0 from 1,000 to 12,999 (held until the marker)");
    }
    if (test == "window_nomarker") {
      require(counted[0][kCntWaitWindow] >= midway, "CNT_WAIT_WINDOW of instance 0 at 13,000 or more (held until "
                                                    "the far triangle waits)");
      require(counted[1][kCntWaitWindow] > 0, "CNT_WAIT_WINDOW of instance 1 nonzero (far triangle held by the "
                                              "window while its winp released instance 0)");
    }
    if (test == "store_order")
      for (int i = 0; i < active; i++)
        if (counted[i][kCntTilesStored] != store_order.figures(i).tiles_stored) {
          std::printf("ERROR: instance %d CNT_TILES_STORED %u, %llu tiles stored at the port\n", i,
                      counted[i][kCntTilesStored], (unsigned long long)store_order.figures(i).tiles_stored);
          passed = false;
        }
    if (test == "partial" || test == "partial_additive") {
      uint32_t fewest = ~0u, loaded = 0;
      for (int i = 0; i < active; i++) {
        fewest = std::min(fewest, counted[i][kCntPartials]);
        loaded += counted[i][kCntTilesLoaded];
      }
      std::printf("counters: fewest partial renders of an instance %u, tiles loaded %u\n", fewest, loaded);
      require(fewest >= (test == "partial" ? 3u : 1u), test == "partial" ? "CNT_PARTIALS of 3 or more on every instance"
                                                                          : "CNT_PARTIALS nonzero on every instance");
      require(loaded > 0, "CNT_TILES_LOADED nonzero (a tile loaded back after a partial store)");
    }
  }

  // Coverage of every instance, written before the models go
#if !defined(QM_TB_MOCK) && VM_COVERAGE
  if (const char *dir = std::getenv("QM_COVERAGE_DIR"))
    context()->coveragep()->write(std::string(dir) + "/top_" + std::to_string((long)getpid()) + ".dat");
#endif
  for (TopType *top : tops) {
    top->final();
    delete top;
  }
#ifndef QM_TB_MOCK
  if (context()->errorCount()) {
    std::printf("ERROR: %llu bound checker failures\n", (unsigned long long)context()->errorCount());
    passed = false;
  }
#endif
  std::printf("%s qm_top %s: %zu errors\n", passed ? "PASS" : "FAIL", test.c_str(), harness.errors.size());
  return passed ? 0 : 1;
}
