// =============================================================================
// qm_tb_selftest.cpp : harness components against the mock top
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "qm_abort_writes.h"
#include "qm_harness.h"
#include "qm_stale_tag.h"
#include "qm_stop_bound.h"
#include "qm_store_order.h"
#include "qm_tb_mock_top.h"

using namespace qm;

namespace {

int checks = 0;
int failures = 0;

void expect(bool condition, const std::string &what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

// -----------------------------------------------------------------------------
// Memory images written the way the block writes them
// -----------------------------------------------------------------------------
void put_varint(Dram &dram, uint64_t at, int &pos, uint64_t value) {
  do {
    uint8_t byte = value & 0x7f;
    value >>= 7;
    dram.write8(at + pos++, (uint8_t)(byte | (value ? 0x80 : 0)));
  } while (value);
}

int varint_size(uint64_t value) {
  int size = 1;
  while (value >>= 7) size++;
  return size;
}

void write_binner(Dram &dram, const JobDesc &d, int binner, const BinnerEpoch &be, uint32_t &next_block) {
  const InstanceDesc &inst = d.inst[binner];
  for (size_t k = 0; k < be.blocks.size(); k++) {
    uint8_t bytes[kBlockBytes];
    be.blocks[k].encode(bytes);
    dram.write(inst.prim_base + 128ull * k, bytes, kBlockBytes);
  }
  for (const auto &entry : be.lists) {
    uint32_t tile = entry.first;
    uint32_t head = next_block++, block = head;
    int pos = 0;
    int64_t seq = -1;
    uint32_t ref = 0;
    for (const ListEntry &e : entry.second) {
      uint64_t dseq = (uint64_t)((int64_t)e.seq - seq), dref = e.ref - ref;
      if (pos + varint_size(dseq) + varint_size(dref) > 124) {
        while (pos < 124) dram.write8(((uint64_t)block << 7) + pos++, 0);
        uint32_t next = next_block++;
        dram.write_le(((uint64_t)block << 7) + 124, 4, next);
        block = next;
        pos = 0;
      }
      put_varint(dram, (uint64_t)block << 7, pos, dseq);
      put_varint(dram, (uint64_t)block << 7, pos, dref);
      seq = e.seq;
      ref = e.ref;
    }
    uint64_t rec = inst.rec_base + 32ull * tile;
    dram.write_le(rec + 0, 4, head);
    dram.write_le(rec + 4, 4, block);
    dram.write_le(rec + 8, 2, (uint64_t)pos);
    dram.write_le(rec + 12, 4, entry.second.back().seq);
    dram.write_le(rec + 16, 4, entry.second.back().ref);
    dram.write_le(rec + 20, 4, entry.second.size());

    int tx = (int)(tile & 255), ty = (int)(tile >> 8);
    int owner = tile_owner(d.insts, tx, ty);
    uint32_t order = tile_order(d.insts, tx, ty);
    uint64_t byte = inst.bmp_base + (uint64_t)owner * 8192 / d.insts + order / 8;
    dram.write8(byte, (uint8_t)(dram.read8(byte) | (1u << (order % 8))));
  }
}

void write_surfaces(Dram &dram, const JobDesc &d, const RefModel &model) {
  uint32_t bpp = d.format == kFormatRgba8 ? 4 : 8, tile_bytes = d.format == kFormatRgba8 ? 16384 : 32768;
  for (int y = 0; y < d.height; y++)
    for (int x = 0; x < d.width; x++) {
      dram.write_le(d.color_addr + (uint64_t)y * d.pitch + (uint64_t)x * bpp, (int)bpp, model.resolved(x, y));
      uint64_t tile = 256ull * (y >> 5) + (x >> 5);
      for (int s = 0; s < 4; s++) {
        uint64_t element = 4ull * (32 * (y & 31) + (x & 31)) + s;
        dram.write_le(d.samp_addr + tile * tile_bytes + element * bpp, (int)bpp, model.color_sample(x, y, s));
        dram.write_le(d.zs_addr + tile * 16384 + element * 4, 4, model.zs_sample(x, y, s));
      }
    }
}

Job scene_job(const char *name) {
  Job job;
  std::string error;
  if (!load_scene(std::string("dv/tests/cases/") + name, job, error)) std::printf("%s\n", error.c_str());
  return job;
}

void test_decoders(const char *scene) {
  Job job = scene_job(scene);
  job.desc.flags |= kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;
  Dram dram;
  LayoutKnobs layout;
  random_loads(job, 3);
  place_job(dram, job, layout, 5);
  RefModel model(job);
  model.run();

  std::vector<std::string> errors;
  uint32_t next_block = (uint32_t)(0x2000000000ull >> 7);
  for (int b = 0; b < job.desc.insts; b++) {
    const BinnerEpoch &be = model.binned(b, 0);
    write_binner(dram, job.desc, b, be, next_block);
    compare_lists(decode_lists(dram, job.desc, b), be, b, 0, errors);
    check_prim_blocks(dram, job.desc, b, be, errors);
  }
  write_surfaces(dram, job.desc, model);
  compare_images(dram, job.desc, model, layout, errors);
  for (const std::string &e : errors) std::printf("  %s\n", e.c_str());
  expect(errors.empty(), std::string("decoders read back a written image of ") + scene);

  // One wrong byte in each place is found
  std::vector<std::string> planted;
  dram.write8(job.desc.zs_addr + 5, (uint8_t)(dram.read8(job.desc.zs_addr + 5) ^ 1));
  dram.write8(job.desc.color_addr + job.desc.pitch - 1, 0);
  compare_images(dram, job.desc, model, layout, planted);
  expect(planted.size() == 2, std::string("planted image faults are found in ") + scene);

  const auto &lists = model.binned(0, 0).lists;
  if (!lists.empty()) {
    uint32_t tile = lists.begin()->first;
    uint64_t rec = job.desc.inst[0].rec_base + 32ull * tile;
    dram.write_le(rec + 20, 4, dram.read_le(rec + 20, 4) + 1);
    std::vector<std::string> list_errors;
    compare_lists(decode_lists(dram, job.desc, 0), model.binned(0, 0), 0, 0, list_errors);
    expect(!list_errors.empty(), std::string("a wrong record count is found in ") + scene);
  }
}

// -----------------------------------------------------------------------------
// DRAM port against a scripted master
// -----------------------------------------------------------------------------
struct Master {
  MockTop top;
  AxiSlavePort<MockTop> *port;
  uint64_t cycle = 0;

  void step() {
    port->drive(top, cycle);
    port->sample(top);
    cycle++;
  }
};

void test_dram_port() {
  Dram dram;
  DramKnobs knobs;
  knobs.read_latency_max = 40;
  AxiSlavePort<MockTop> port(dram, 0, knobs, 9);
  Master m{MockTop(), &port};
  m.top.m_axi_rready = 1;
  m.top.m_axi_bready = 1;

  // Write four beats, then read them back
  m.top.m_axi_awvalid = 1;
  m.top.m_axi_awaddr = 0x1000000080ull;
  m.top.m_axi_awlen = 3;
  m.top.m_axi_awsize = 5;
  m.top.m_axi_awburst = 1;
  m.top.m_axi_awid = 4;
  int beat = 0;
  while (m.top.m_axi_awvalid || beat < 4) {
    m.top.m_axi_wvalid = beat < 4;
    for (int w = 0; w < 8; w++) m.top.m_axi_wdata[w] = 0x01010101u * (uint32_t)(beat * 8 + w);
    m.top.m_axi_wstrb = 0xffffffffu;
    m.top.m_axi_wlast = beat == 3;
    port.drive(m.top, m.cycle);
    bool aw = m.top.m_axi_awvalid && m.top.m_axi_awready;
    bool w = m.top.m_axi_wvalid && m.top.m_axi_wready;
    port.sample(m.top);
    m.cycle++;
    if (aw) m.top.m_axi_awvalid = 0;
    if (w) beat++;
  }
  m.top.m_axi_wvalid = 0;
  for (int k = 0; k < 40; k++) m.step();
  expect(dram.read_le(0x1000000080ull + 32 * 3 + 4 * 7, 4) == 0x1f1f1f1fu, "write data lands in memory");

  m.top.m_axi_arvalid = 1;
  m.top.m_axi_araddr = 0x1000000080ull;
  m.top.m_axi_arlen = 3;
  m.top.m_axi_arsize = 5;
  m.top.m_axi_arburst = 1;
  m.top.m_axi_arid = 1;
  uint32_t last_word = 0;
  int beats = 0;
  for (int k = 0; k < 300 && beats < 4; k++) {
    port.drive(m.top, m.cycle);
    bool ar = m.top.m_axi_arvalid && m.top.m_axi_arready;
    if (m.top.m_axi_rvalid) {
      last_word = m.top.m_axi_rdata[7];
      beats++;
    }
    port.sample(m.top);
    m.cycle++;
    if (ar) m.top.m_axi_arvalid = 0;
  }
  expect(beats == 4 && last_word == 0x1f1f1f1fu, "read returns the written burst");
  expect(port.errors.empty(), "a legal sequence raises no protocol error");

  // A per-beat read range fails only its own beat, a burst range every beat
  auto read_resps = [&](uint64_t addr) {
    std::vector<int> resps;
    m.top.m_axi_arvalid = 1;
    m.top.m_axi_araddr = addr;
    for (int k = 0; k < 300 && resps.size() < 4; k++) {
      port.drive(m.top, m.cycle);
      bool ar = m.top.m_axi_arvalid && m.top.m_axi_arready;
      if (m.top.m_axi_rvalid) resps.push_back(m.top.m_axi_rresp);
      port.sample(m.top);
      m.cycle++;
      if (ar) m.top.m_axi_arvalid = 0;
    }
    return resps;
  };
  Dram::ErrorRange beat_range{0x1000000080ull + 64, 0x1000000080ull + 96, 2, true, false, 0, 1};
  beat_range.per_beat = true;
  dram.errors.push_back(beat_range);
  expect(read_resps(0x1000000080ull) == std::vector<int>{0, 0, 2, 0}, "a per-beat range fails its beat alone");
  dram.errors.back().per_beat = false;
  expect(read_resps(0x1000000080ull) == std::vector<int>{2, 2, 2, 2}, "a burst range fails every beat");
  dram.errors.clear();
  expect(port.errors.empty(), "error responses raise no protocol error");

  // A write to a line of a read still outstanding, and the line once answered
  const uint64_t under = 0x1000000100ull;
  m.top.m_axi_arvalid = 1;
  m.top.m_axi_araddr = under;
  m.top.m_axi_arlen = 1;
  while (m.top.m_axi_arvalid) {
    port.drive(m.top, m.cycle);
    bool ar = m.top.m_axi_arvalid && m.top.m_axi_arready;
    port.sample(m.top);
    m.cycle++;
    if (ar) m.top.m_axi_arvalid = 0;
  }
  m.top.m_axi_awvalid = 1;
  m.top.m_axi_awaddr = under + 32;
  m.top.m_axi_awlen = 0;
  m.top.m_axi_wvalid = 1;
  m.top.m_axi_wlast = 1;
  bool seen = false, answered = false;
  uint8_t under_id = 0;
  uint64_t since = 0;
  for (int k = 0; k < 300 && !answered; k++) {
    port.drive(m.top, m.cycle);
    bool aw = m.top.m_axi_awvalid && m.top.m_axi_awready;
    bool w = m.top.m_axi_wvalid && m.top.m_axi_wready;
    port.sample(m.top);
    m.cycle++;
    if (aw) {
      m.top.m_axi_awvalid = 0;
      seen = port.new_write_lines.size() == 1 && port.new_write_lines[0].first == (under + 32) >> 5 &&
             port.read_under((under + 32) >> 5, &under_id, &since);
    }
    if (w) m.top.m_axi_wvalid = 0;
    answered = !m.top.m_axi_awvalid && !port.read_under((under + 32) >> 5, &under_id, &since);
  }
  expect(seen && under_id == 1, "a write under an outstanding read is seen");
  expect(answered, "a read answered in full no longer covers its lines");
  expect(port.errors.empty(), "the write under the read raises no protocol error");
  m.top.m_axi_arlen = 3;

  // A burst across a 128-byte boundary and too many reads are flagged
  m.top.m_axi_arvalid = 1;
  m.top.m_axi_araddr = 0x10000000c0ull;
  m.top.m_axi_rready = 0;
  int issued = 0;
  for (int k = 0; k < 2000 && issued < 70; k++) {
    port.drive(m.top, m.cycle);
    m.top.m_axi_rvalid = 0;
    port.sample(m.top);
    if (m.top.m_axi_arready) issued++;
    m.cycle++;
  }
  bool crossing = false, too_many = false;
  for (const std::string &e : port.errors) {
    crossing |= e.find("128-byte") != std::string::npos;
    too_many |= e.find("64 reads") != std::string::npos;
  }
  expect(crossing, "a burst across 128 bytes is flagged");
  expect(too_many, "a 65th outstanding read is flagged");
}

// -----------------------------------------------------------------------------
// Harness against an idle block
// -----------------------------------------------------------------------------
void test_harness_idle() {
  Job job = scene_job("reverse_return.txt");
  HarnessKnobs knobs;
  knobs.max_cycles = 3000;
  knobs.idle_limit = 1000;
  MockTop top;
  std::vector<MockTop *> tops{&top};
  Harness<MockTop> harness(tops, job, knobs);
  bool passed = harness.run();
  expect(!passed && !harness.errors.empty(), "the harness reports a block that never answers");
}

// -----------------------------------------------------------------------------
// stop_bound on fabricated port events
// -----------------------------------------------------------------------------
// One instance stops on the triangle that leaves its primitive region below
// the watermark and takes the cut at its own cutp. Each fault must fail the
// report, and its ERROR lines are expected in this log.
void test_stop_bound() {
  StopBoundPlan plan;
  plan.triangles = 120;
  HarnessKnobs knobs;
  Job job = stop_bound_setup(1, plan, knobs);
  RefModel plain(job);
  plain.run();
  EpochBlocks whole = epoch_blocks(job, plain, 0, 0);
  size_t k = 0;
  while (k < whole.seqs.size() && plan.prim_blocks - whole.prim[k] >= plan.prim_wm) k++;
  expect(k > 3 && k < whole.seqs.size(), "the stop_bound scene crosses the primitive watermark");
  if (k <= 3 || k >= whole.seqs.size()) return;
  uint32_t cut = whole.seqs[k - 1] + 1;

  auto probe_of = [&](uint32_t stop_cutp, uint32_t frozen_cutp, uint64_t write_cycle, uint64_t taken) {
    StopBoundProbe probe(job);
    StopBoundProbe::Stop stop;
    stop.cycle = 100;
    stop.cutp = stop_cutp;
    probe.stops.push_back(stop);
    StopBoundProbe::Catchup c;
    c.cycle = 100;
    c.at_stop[0] = stop_cutp;
    c.at_frozen[0] = c.at_barrier[0] = frozen_cutp;
    c.frozen[0] = c.barrier[0] = true;
    probe.catchups.push_back(c);
    StopBoundProbe::Write w;
    w.cycle = write_cycle;
    w.position = plan.prim_blocks - plan.prim_wm;
    probe.writes[0].push_back(w);
    probe.inputs[0][{0, whole.seqs[0]}] = {40, taken};
    return probe;
  };
  std::printf("stop_bound self-test, ERROR lines of the faulty cases follow\n");
  expect(stop_bound_report(plan, job, probe_of(cut, cut, 120, 40), {cut}), "stop_bound passes a stop at the watermark");
  expect(!stop_bound_report(plan, job, probe_of(whole.seqs[0], cut, 120, 40), {cut}),
         "stop_bound fails a stop at job start");
  expect(!stop_bound_report(plan, job, probe_of(whole.seqs[k - 3] + 1, cut, 120, 40), {cut}),
         "stop_bound fails two triangles accepted between the stop and the freeze");
  expect(!stop_bound_report(plan, job, probe_of(cut, cut, 50, 40), {cut}),
         "stop_bound fails a stop later than a write below the watermark");
  expect(!stop_bound_report(plan, job, probe_of(cut, cut, 120, 10), {cut}),
         "stop_bound fails an input held with room left");
}

// -----------------------------------------------------------------------------
// Window limit on fabricated bundles
// -----------------------------------------------------------------------------
// Two instances with a window of 4, seen from instance 0, whose own bundle
// shows its waiting triangle in winp. The trace gives both bundles and the
// reset mask of a cycle. The cutp of instance 0 shows one triangle from cycle
// shown_at, so that triangle was accepted in shown_at - 2, and its job starts
// again in cycle restart_at when that is nonzero.
using WindowTrace = std::function<void(int, SbSample *, unsigned &)>;

std::string window_case(const WindowTrace &trace, int shown_at, uint32_t seq, int restart_at = 0) {
  WindowCheck check;
  check.start();
  std::string failures;
  for (int c = 0; c < 40; c++) {
    SbSample bundles[2];
    unsigned in_reset = 0;
    bundles[0].active = bundles[1].active = true;
    trace(c, bundles, in_reset);
    if (restart_at && c == restart_at) check.start();
    check.sample(c, bundles, 2, 4, in_reset);
    failures += check.accepted(c, c + 1 >= shown_at ? seq + 1 : 0);
  }
  return failures;
}

void test_window() {
  // winp of instance 1 rises from 10 to 20 in the bundles of cycle 20, so
  // the limit of 14 becomes 24 and triangle 20 may be accepted from cycle 24
  WindowTrace rise = [](int c, SbSample *b, unsigned &) {
    b[0].winp = 20;
    b[1].winp = c < 20 ? 10 : 20;
  };
  expect(window_case(rise, 26, 20).empty(), "window check passes a triangle four cycles after the limit rose");
  expect(!window_case(rise, 25, 20).empty(), "window check fails a limit that rises a cycle early");
  expect(!window_case(rise, 24, 20).empty(), "window check fails a limit that rises two cycles early");
  expect(window_case(rise, 25, 13).empty(), "window check passes a triangle below the old limit");

  // Instance 1 at winp 30 is reset in cycle 20 and captured with bits 1:0 of
  // winp cleared in that edge, so the limit of 34 is 32 in cycle 23 and 4
  // from cycle 24
  WindowTrace reset = [](int c, SbSample *b, unsigned &in_reset) {
    b[0].winp = 33;
    b[1].winp = c < 20 ? 30 : 28;
    if (c > 20) b[1] = SbSample();
    if (c >= 20 && c < 24) in_reset = 2;
  };
  expect(window_case(reset, 24, 32).empty(), "window check passes the old limit up to F + 2");
  expect(window_case(reset, 25, 31).empty(), "window check passes the mixed limit in F + 3");
  expect(!window_case(reset, 25, 32).empty(), "window check fails a limit above the mixed capture in F + 3");
  expect(!window_case(reset, 26, 31).empty(), "window check fails a limit that falls late after a reset");

  // Both frozen from cycle 20 with the largest cutp 50, so the cut of 50 is
  // in force from cycle 23 above a window limit of 14
  WindowTrace cut = [](int c, SbSample *b, unsigned &) {
    b[0].winp = 20;
    b[1].winp = 10;
    b[1].cutp = 50;
    b[0].frozen = b[1].frozen = c >= 20;
  };
  expect(window_case(cut, 25, 40).empty(), "window check passes a triangle below the cut in force");
  expect(!window_case(cut, 24, 40).empty(), "window check fails a cut taken a cycle early");
  expect(!window_case(cut, 25, 50).empty(), "window check fails a triangle at the cut");

  // Instance 1 drops active in cycle 20 without a reset, which ends the rule
  // until the next job start
  WindowTrace drop = [](int c, SbSample *b, unsigned &) {
    b[0].winp = 20;
    b[1].winp = 10;
    b[1].active = c < 20;
  };
  expect(window_case(drop, 22, 30).empty(), "window check passes a triangle from the drop of active on");
  expect(!window_case(drop, 21, 30).empty(), "window check fails a triangle above the limit before the drop");
  expect(!window_case(drop, 32, 30, 25).empty(), "window check applies again after the next job start");
}

// -----------------------------------------------------------------------------
// store_order on fabricated events
// -----------------------------------------------------------------------------
// Tile (1, 0) is stored before tile (0, 0), the first of the scan, which
// passes only while (0, 0) still has a quad to retire when the quad of
// (1, 0) retires. Tags 1 and 3 belong to (0, 0), tag 2 to (1, 0). Every
// retired quad has its late result 3 cycles and its slot write 10 cycles
// after the retire, unless a case changes them for tag 3 or adds a stray one.
struct StoreCase {
  uint64_t first       = 60;   // retire of tag 1
  uint64_t second      = 65;   // retire of tag 3
  uint64_t passing     = 62;   // retire of tag 2
  uint8_t  state       = 0;    // tag 3
  unsigned discard     = 0;
  uint16_t late_pass   = 0xffff;
  bool     late        = true;
  bool     write       = true;
  uint64_t stray_late  = 0;    // a late result with no quad due
  uint64_t stray_write = 0;    // a second slot write of tag 2
};

void test_store_order() {
  Job job = scene_job("hiz_less_greater.txt");
  job.desc.flags = kFlagStoreColor;
  RefModel model(job);
  model.run();
  std::vector<TileCommand> scan = model.tile_commands(0, 0);
  expect(scan.size() == 2 && scan[0].tile == 0 && scan[1].tile == 1, "hiz_less_greater scans (0, 0), then (1, 0)");
  expect(job.states.size() > 2 && !job.states[0].discard && job.states[2].discard,
         "hiz_less_greater state 2 may discard and state 0 may not");

  // Events of one cycle in the order the probe samples them
  enum Step { kRetire, kLate, kLateCheck, kWrite };
  struct Event {
    uint64_t cycle;
    Step     step;
    uint8_t  tag;
    uint16_t pass;
  };

  auto check = [&](const StoreCase &c) {
    StoreOrderProbe probe(LateQuads(), job.states);
    probe.observed = true;
    probe.phase(0, 5, 1);
    probe.dispatch(0, 10, 1, 0, 0xffff, 0);
    probe.dispatch(0, 11, 2, 1, 0xffff, 0);
    probe.dispatch(0, 12, 3, 0, 0xffff, c.state);
    probe.quad_return(0, 50, 2, 0);
    probe.quad_return(0, 52, 3, c.discard);
    probe.quad_return(0, 55, 1, 0);

    std::vector<std::pair<uint64_t, uint8_t>> retires = {{c.first, 1}, {c.second, 3}, {c.passing, 2}};
    std::sort(retires.begin(), retires.end());
    std::vector<Event> events;
    for (const auto &r : retires) {
      bool probed = r.second == 3;
      events.push_back({r.first, kRetire, r.second, 0});
      if (!probed || c.late)
        events.push_back({r.first + BlendProbe::kLateLat, kLate, r.second, probed ? c.late_pass : (uint16_t)0xffff});
      if (!probed || c.write) events.push_back({r.first + BlendProbe::kWriteLat, kWrite, r.second, 0});
    }
    if (c.stray_late) events.push_back({c.stray_late, kLate, 0, 0xffff});
    if (c.stray_write) events.push_back({c.stray_write, kWrite, 2, 0});
    for (uint64_t cycle = 50; cycle < 90; cycle++) events.push_back({cycle, kLateCheck, 0, 0});
    std::stable_sort(events.begin(), events.end(), [](const Event &a, const Event &b) {
      return a.cycle != b.cycle ? a.cycle < b.cycle : a.step < b.step;
    });
    for (const Event &e : events) {
      if (e.step == kRetire) probe.retire(0, e.cycle, e.tag);
      if (e.step == kLate) probe.late_result(0, e.cycle, e.pass);
      if (e.step == kLateCheck) probe.late_check(0, e.cycle);
      if (e.step == kWrite) probe.slot_write(0, e.cycle, e.tag);
    }

    probe.store(0, 90, kSurfaceResolved, 1, 4);
    probe.store(0, 95, kSurfaceResolved, 0, 4);
    probe.store_response(0, 100);
    probe.store_response(0, 105);
    probe.job_done(0, 110);
    bool passed = probe.check(1, model, job.desc);
    for (const std::string &e : probe.errors) std::printf("ERROR: %s\n", e.c_str());
    return passed;
  };
  auto retires = [](uint64_t first, uint64_t second, uint64_t passing) {
    StoreCase c;
    c.first = first;
    c.second = second;
    c.passing = passing;
    return c;
  };
  std::printf("store_order self-test, ERROR lines of the faulty cases follow\n");

  // Completion at the retire handshake
  expect(check(retires(60, 65, 62)),
         "store_order passes a tile whose last quad retires after that of the tile passing it");
  expect(check(retires(70, 58, 62)), "store_order passes a tile whose first quad retires last");
  expect(!check(retires(56, 60, 62)), "store_order fails a tile passed after both its quads retired");
  expect(!check(retires(58, 62, 62)),
         "store_order fails a tile whose last quad retires with that of the tile passing it");

  // Late results and slot writes
  StoreCase c;
  c.stray_late = 61;
  expect(!check(c), "store_order fails a late result with no quad retired 3 cycles before");
  c = StoreCase();
  c.late = false;
  expect(!check(c), "store_order fails a retired quad with no late result");
  c = StoreCase();
  c.stray_write = 78;
  expect(!check(c), "store_order fails a slot write with no retired quad of its tag outstanding");
  c = StoreCase();
  c.write = false;
  expect(!check(c), "store_order fails a quad with samples to write and no slot write");

  // Quads with nothing to write
  c.state = 2;
  c.discard = 15;
  expect(check(c), "store_order passes a quad that discarded every pixel, with no slot write");
  c.discard = 1;
  expect(!check(c), "store_order fails a quad that kept three pixels, with no slot write");
  c.state = 0;
  expect(check(c), "store_order passes a quad with a discard on a state that may not discard, with no slot write");
  c = StoreCase();
  c.write = false;
  c.late_pass = 0;
  expect(check(c), "store_order passes a quad whose samples all failed the late test, with no slot write");
}

// -----------------------------------------------------------------------------
// abort_writes on a fabricated abort
// -----------------------------------------------------------------------------
// STATUS is read without ABORT_DONE at 998 and with it at 1000
void test_abort_done() {
  auto judged = [](uint64_t response, uint64_t irq, uint64_t &done) {
    AbortWatch w;
    w.shown = 900;
    w.status_clear = 998;
    w.status_set = 1000;
    w.irq = irq;
    for (uint64_t cycle = 880; cycle < 1100; cycle++) {
      AbortStep step;
      step.cycle = cycle;
      step.drained = true;
      if (cycle == response) {
        step.flags = AbortStep::kResponse;
        step.port = "fabricated B response";
      }
      w.steps.push_back(step);
    }
    std::vector<std::string> notes;
    judge_abort(w, 880, notes);
    for (const std::string &note : notes) std::printf("ERROR: %s\n", note.c_str());
    done = w.done;
    return notes.empty();
  };
  std::printf("abort_writes self-test, ERROR lines of the faulty cases follow\n");
  uint64_t done = 0;
  expect(judged(999, 1001, done) && done == 1000, "abort_writes takes abort done at 1000 from irq at 1001");
  expect(!judged(1000, 1001, done), "abort_writes fails a response in the cycle before irq rises");
  expect(!judged(999, 1000, done) && done == 999, "abort_writes fails a response in the cycle ABORT_DONE is set");
  expect(!judged(990, 1003, done) && done == 999, "abort_writes fails irq two cycles after the first ABORT_DONE read");
}

}  // namespace

int main() {
  for (const char *scene : {"skewed_streams.txt", "edge_target.txt", "blend_rgba16f.txt", "guard_band.txt"})
    test_decoders(scene);
  test_dram_port();
  test_harness_idle();
  test_stop_bound();
  test_window();
  test_store_order();
  test_abort_done();
  if (failures) {
    std::printf("FAIL qm_tb_selftest: %d of %d checks failed\n", failures, checks);
    return 1;
  }
  std::printf("PASS qm_tb_selftest: %d checks\n", checks);
  return 0;
}
