// =============================================================================
// qm_regs_audit.h : directed register, status and interrupt checks
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "qm_apb_tb.h"
#include "qm_axi_dram.h"
#include "qm_geom_tb.h"
#include "qm_harness.h"
#include "qm_job_builder.h"
#include "qm_ref.h"
#include "qm_regs.h"
#include "qm_shader_tb.h"
#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Register map of the interface specification
// -----------------------------------------------------------------------------
struct RegInfo {
  uint16_t    offset;
  const char *name;
  uint32_t    reset;
  bool        writable;  // RW
};

inline const std::vector<RegInfo> &mapped_registers() {
  static const std::vector<RegInfo> regs = [] {
    std::vector<RegInfo> r = {
        {QM_REG_INFO, "INFO", QM_INFO_RESET, false},
        {QM_REG_CTRL, "CTRL", QM_CTRL_RESET, false},
        {QM_REG_STATUS, "STATUS", QM_STATUS_RESET, false},
        {QM_REG_ERR, "ERR", QM_ERR_RESET, false},
        {QM_REG_DESC_LO, "DESC_LO", QM_DESC_LO_RESET, true},
        {QM_REG_DESC_HI, "DESC_HI", QM_DESC_HI_RESET, true},
        {QM_REG_IRQ_STATUS, "IRQ_STATUS", QM_IRQ_STATUS_RESET, false},
        {QM_REG_IRQ_ENABLE, "IRQ_ENABLE", QM_IRQ_ENABLE_RESET, true},
        {QM_REG_IRQ_CLEAR, "IRQ_CLEAR", QM_IRQ_CLEAR_RESET, false},
        {QM_REG_ERR_INFO, "ERR_INFO", QM_ERR_INFO_RESET, false},
        {QM_REG_ERR_ADDR_LO, "ERR_ADDR_LO", QM_ERR_ADDR_LO_RESET, false},
        {QM_REG_ERR_ADDR_HI, "ERR_ADDR_HI", QM_ERR_ADDR_HI_RESET, false},
    };
    static const char *const counters[] = {
        "CNT_TRIANGLES",   "CNT_CULL_ZERO",     "CNT_CULL_FACE",    "CNT_CULL_GUARD",  "CNT_CULL_SCISSOR",
        "CNT_TILE_REFS",   "CNT_LIST_BLOCKS",   "CNT_PRIM_BLOCKS",  "CNT_PARTIALS",    "CNT_TILES",
        "CNT_TILES_CLEARED", "CNT_TILES_LOADED", "CNT_TILES_STORED", "CNT_QUADS",       "CNT_HIZ_REJECTS",
        "CNT_EARLY_KILLS", "CNT_LATE_KILLS",    "CNT_WAIT_SHADER",  "CNT_WAIT_TAG",    "CNT_WAIT_SLOT",
        "CNT_WAIT_WINDOW", "CNT_READ_BEATS",    "CNT_WRITE_BEATS",  "CNT_BIN_CYCLES",  "CNT_RENDER_CYCLES"};
    for (int k = 0; k < 25; k++) r.push_back({(uint16_t)(0x100 + 4 * k), counters[k], 0, false});
    return r;
  }();
  return regs;
}

// Counters whose count depends only on the job, not on timing
constexpr uint16_t kRepeatableCounters[] = {0x100, 0x104, 0x108, 0x10C, 0x110, 0x114,
                                            0x118, 0x11C, 0x124, 0x128, 0x130};

// -----------------------------------------------------------------------------
// Directed register test on one or two instances
// -----------------------------------------------------------------------------
template <class Top>
class RegsAudit {
 public:
  RegsAudit(const std::vector<Top *> &tops, uint64_t seed) : tops_(tops), seed_(seed) {
    for (size_t i = 0; i < tops_.size(); i++) {
      tops_[i]->strap_inst = (uint8_t)i;
      apbs_.emplace_back(new ApbTb<Top>());
    }
    dram_knobs_.read_latency_min = 50;
    dram_knobs_.read_latency_max = 200;
    shader_knobs_.latency_min = 20;
    shader_knobs_.latency_max = 400;
  }

  std::vector<std::string> errors;
  std::vector<std::string> notes;

  bool run(const std::string &test) {
    single_ = random_scene(seed_, 1, 150, 96, 64, kFormatRgba8);
    pair_ = random_scene(seed_ + 100, 2, 150, 96, 64, kFormatRgba8);
    check_pready_ = test == "regs";
    if (test != "regs") {
      bind(single_);
      apply_reset(8);
      write(0, QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
      if (test == "regs_capture")
        error_capture();
      else
        repeated_aborts();
      return finish();
    }

    bind(single_);
    reset_entry();
    reset_values(0x3);
    map_sweep();
    unmapped_writes();
    read_only_writes();
    refusals_idle();
    idle_abort();

    apply_reset(8);
    write(0, QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
    jobs();
    reset_after_jobs();

    bind(pair_);
    apply_reset(8);
    for (int i = 0; i < 2; i++) write(i, QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
    abort_unstarted();
    return finish();
  }

 private:
  bool finish() {
    for (size_t i = 0; i < tops_.size(); i++)
      if (late_requests_[i])
        std::printf("instance %zu: %llu AXI requests accepted between the end of a job and the next start\n", i,
                    (unsigned long long)late_requests_[i]);
    for (auto &port : ports_)
      for (const std::string &e : port->errors) note("AXI " + e);
    for (auto &shader : shaders_)
      for (const std::string &e : shader->errors) note("quad " + e);
    for (auto &geom : geoms_)
      for (const std::string &e : geom->errors) note("input " + e);
    return errors.empty();
  }

  // ---------------------------------------------------------------------------
  // Components
  // ---------------------------------------------------------------------------
  void bind(Job &job) {
    job_ = &job;
    ports_.clear();
    shaders_.clear();
    geoms_.clear();
    dram_.clear();
    placed_ = place_job(dram_, job, LayoutKnobs(), seed_);
    for (size_t i = 0; i < tops_.size(); i++) {
      ports_.emplace_back(new AxiSlavePort<Top>(dram_, (int)i, dram_knobs_, seed_ * 16 + i));
      shaders_.emplace_back(new ShaderTb<Top>(job, (int)i, shader_knobs_, seed_ * 16 + 4 + i));
      geoms_.emplace_back(new GeomTb<Top>(job.stream[i], GeomKnobs(), (int)i, seed_ * 16 + 8 + i));
    }
    for (auto &port : ports_)
      for (int i = 0; i < job.desc.insts; i++)
        port->rewrite_ok.push_back({job.desc.inst[i].rec_base, job.desc.inst[i].rec_base + (2ull << 20)});
  }

  uint32_t desc_lo(uint32_t insts) const {
    return ((uint32_t)placed_.desc_addr & QM_DESC_LO_ADDR_MASK) | (insts << QM_DESC_LO_INSTS_SHIFT);
  }
  uint32_t desc_hi() const { return (uint32_t)(placed_.desc_addr >> 32) & QM_DESC_HI_ADDR_MASK; }

  void note(const std::string &what) {
    if (errors.size() < 200) errors.push_back(what);
    std::printf("ERROR: %s\n", what.c_str());
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%x", value);
    return text;
  }

  // ---------------------------------------------------------------------------
  // Clock and monitors
  // ---------------------------------------------------------------------------
  void clock() {
    for (size_t i = 0; i < tops_.size(); i++) {
      Top &top = *tops_[i];
      ports_[i]->drive(top, cycle_);
      shaders_[i]->drive(top, cycle_);
      geoms_[i]->drive(top, cycle_);
      apbs_[i]->drive(top, cycle_);
    }
    for (Top *top : tops_) {
      for (int w = 0; w < 10; w++) top->sb_in[w] = 0;
      for (size_t k = 0; k < tops_.size(); k++) copy_sideband(*top, *tops_[k], (int)k);
      top->clk = 0;
      top->eval();
    }
    for (size_t i = 0; i < tops_.size(); i++) {
      Top &top = *tops_[i];
      monitor(top, (int)i);
      ports_[i]->sample(top);
      shaders_[i]->sample(top);
      geoms_[i]->sample(top);
      apbs_[i]->sample(top);
    }
    for (Top *top : tops_) {
      top->clk = 1;
      top->eval();
    }
    if (quiet_ > 0) quiet_--;
    cycle_++;
  }

  void monitor(const Top &top, int i) {
    std::string who = "instance " + std::to_string(i) + " cycle " + std::to_string(cycle_) + ": ";
    bool bundle = false;
    for (int b = 0; b < kSbWidth; b++) bundle |= wide_get(top.sb_out, b, 1) != 0;
    if (quiet_) {
      if (top.s_tri_tready || top.s_ret_tready || top.m_quad_tvalid || top.m_axi_arvalid || top.m_axi_awvalid ||
          top.m_axi_wvalid || top.pready || top.irq || bundle)
        note(who + "not quiet in reset or in cycles R to R + 2 (11.2)");
      return;
    }
    if (check_pready_ && !top.pready && !pready_noted_[i]++) note(who + "pready low outside reset (12.1, no wait states)");
    if (unstarted_[i] && top.s_tri_tready && !tready_noted_[i]++)
      note(who + "s_tri_tready high before the first job start (2.3)");
    if (wide_get(top.sb_out, kSbAbort, 1)) abort_shown_[i]++;
    if (top.m_axi_arvalid || top.m_axi_awvalid) axi_valid_[i]++;

    // After job done or abort done and before the next start, no request
    bool request = (top.m_axi_arvalid && top.m_axi_arready) || (top.m_axi_awvalid && top.m_axi_awready);
    if (ended_[i] && request && late_requests_[i]++ < 10) {
      char text[160];
      std::snprintf(text, sizeof text, "%s with ID %u to 0x%llx accepted %llu cycles after the job ended (12.4, 11.3)",
                    top.m_axi_arvalid ? "read" : "write", top.m_axi_arvalid ? top.m_axi_arid : top.m_axi_awid,
                    (unsigned long long)(top.m_axi_arvalid ? top.m_axi_araddr : top.m_axi_awaddr),
                    (unsigned long long)(cycle_ - ended_at_[i]));
      note(who + text);
    }
    if (top.irq != irq_prev_[i]) irq_change_[i] = cycle_;
    irq_prev_[i] = top.irq;
    if (i == 0) watch_errors(top);
  }

  // First error response of instance 0, with the start address of its burst
  struct Failure {
    bool     seen = false;
    uint32_t id = 0, resp = 0;
    uint64_t addr = 0;
    uint64_t count = 0;
  };

  void watch_errors(const Top &top) {
    if (top.m_axi_arvalid && top.m_axi_arready) ar_addr_[top.m_axi_arid & 15].push_back(top.m_axi_araddr);
    if (top.m_axi_awvalid && top.m_axi_awready) aw_addr_[top.m_axi_awid & 15].push_back(top.m_axi_awaddr);
    if (top.m_axi_rvalid && top.m_axi_rready) {
      std::deque<uint64_t> &queue = ar_addr_[top.m_axi_rid & 15];
      if (top.m_axi_rresp >= 2) record(top.m_axi_rid, top.m_axi_rresp, queue.empty() ? ~0ull : queue.front());
      if (top.m_axi_rlast && !queue.empty()) queue.pop_front();
    }
    if (top.m_axi_bvalid && top.m_axi_bready) {
      std::deque<uint64_t> &queue = aw_addr_[top.m_axi_bid & 15];
      if (top.m_axi_bresp >= 2) record(top.m_axi_bid, top.m_axi_bresp, queue.empty() ? ~0ull : queue.front());
      if (!queue.empty()) queue.pop_front();
    }
  }

  void record(uint32_t id, uint32_t resp, uint64_t addr) {
    failure_.count++;
    if (failure_.seen) return;
    failure_.seen = true;
    failure_.id = id & 15;
    failure_.resp = resp;
    failure_.addr = addr;
  }

  // Reset of every instance, rst_n low for the given cycles. Returns with
  // the next cycle R, the first with rst_n high, and the quiet check armed
  // for R to R + 2.
  void assert_reset(int cycles) {
    for (Top *top : tops_) top->rst_n = 0;
    quiet_ = (uint64_t)cycles;
    for (size_t i = 0; i < tops_.size(); i++) {
      ports_[i]->reset();
      shaders_[i]->reset();
      geoms_[i]->reset();
      apbs_[i]->reset();
      unstarted_[i] = true;
    }
    job_ran_ = false;
    for (int k = 0; k < cycles; k++) clock();
    for (Top *top : tops_) top->rst_n = 1;
    for (int id = 0; id < 16; id++) {
      ar_addr_[id].clear();
      aw_addr_[id].clear();
    }
    quiet_ = 3;
  }

  void apply_reset(int cycles) {
    assert_reset(cycles);
    idle(3);
  }

  void idle(int cycles) {
    for (int k = 0; k < cycles; k++) clock();
  }

  // ---------------------------------------------------------------------------
  // Blocking APB accesses
  // ---------------------------------------------------------------------------
  ApbResult access(int i, bool is_write, uint16_t addr, uint32_t data) {
    ApbTb<Top> &apb = *apbs_[i];
    apb.results.clear();
    if (is_write)
      apb.write(addr, data);
    else
      apb.read(addr);
    for (int k = 0; k < 64 && apb.results.empty(); k++) clock();
    if (apb.results.empty()) {
      note("instance " + std::to_string(i) + " APB access to " + hex(addr) + " never completed");
      apb.reset();
      return ApbResult{addr, 0xdeadbeefu, is_write, true, cycle_};
    }
    return apb.results.back();
  }

  uint32_t read(int i, uint16_t addr) {
    ApbResult r = access(i, false, addr, 0);
    if (r.slverr) note("instance " + std::to_string(i) + " PSLVERR on a read of " + hex(addr));
    return r.data;
  }

  void write(int i, uint16_t addr, uint32_t data) {
    ApbResult r = access(i, true, addr, data);
    if (r.slverr) note("instance " + std::to_string(i) + " PSLVERR on a write of " + hex(addr));
  }

  void expect(int i, uint16_t addr, uint32_t want, const std::string &rule) {
    uint32_t got = read(i, addr);
    if (got != want)
      note("instance " + std::to_string(i) + " " + name_of(addr) + " reads " + hex(got) + ", expected " + hex(want) +
           " (" + rule + ")");
  }

  static std::string name_of(uint16_t addr) {
    for (const RegInfo &r : mapped_registers())
      if (r.offset == addr) return r.name;
    return hex(addr);
  }

  static bool mapped(uint16_t addr) {
    for (const RegInfo &r : mapped_registers())
      if (r.offset == addr) return true;
    return false;
  }

  // ---------------------------------------------------------------------------
  // 12.5: writes started in cycles R, R + 1 and R + 2
  // ---------------------------------------------------------------------------
  // Each write goes in its own reset and writes its own value, so the read
  // back shows that the write had its effect. Completion is required in R + 3
  // or R + 4. The start in R goes last and leaves IRQ_ENABLE at DONE and
  // ABORT for reset_values.
  void reset_entry() {
    reset_entry_write(1, QM_IRQ_ENABLE_DONE_MASK);
    reset_entry_write(2, QM_IRQ_ENABLE_ABORT_MASK);
    reset_entry_write(0, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
  }

  void reset_entry_write(int start, uint32_t value) {
    const uint64_t earliest = 3, latest = 4;
    std::string when = "write started in cycle R + " + std::to_string(start);
    assert_reset(8);
    uint64_t rise = cycle_;
    idle(start);
    ApbTb<Top> &apb = *apbs_[0];
    apb.results.clear();
    apb.write(QM_REG_IRQ_ENABLE, value);
    for (int k = 0; k < 16 && apb.results.empty(); k++) clock();
    if (apb.results.empty()) {
      note(when + " never completed (12.5)");
      apb.reset();
      return;
    }
    const ApbResult &r = apb.results.back();
    uint64_t done = r.cycle - rise;
    std::printf("reset entry: %s completed in cycle R + %llu\n", when.c_str(), (unsigned long long)done);
    if (done < earliest || done > latest)
      note(when + " completed in cycle R + " + std::to_string(done) + ", not in R + 3 or R + 4 (12.5)");
    if (r.slverr) note(when + " completed with PSLVERR (12.5)");
    expect(0, QM_REG_IRQ_ENABLE, value, when + " has its normal effect, 12.5");
  }

  // Every register and counter at its reset value
  void reset_values(uint32_t irq_enable) {
    for (size_t i = 0; i < tops_.size(); i++)
      for (const RegInfo &r : mapped_registers()) {
        uint32_t want = r.reset;
        if (r.offset == QM_REG_INFO) want |= (uint32_t)i;
        if (r.offset == QM_REG_IRQ_ENABLE && i == 0) want = irq_enable;
        expect((int)i, r.offset, want, "reset value, 12.1 and 12.5");
      }
  }

  // ---------------------------------------------------------------------------
  // 12.1: every offset of paddr
  // ---------------------------------------------------------------------------
  void map_sweep() {
    int unmapped = 0;
    for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
      ApbResult r = access(0, false, (uint16_t)addr, 0);
      if (mapped((uint16_t)addr)) {
        if (r.slverr) note(name_of((uint16_t)addr) + " read with PSLVERR (12.1)");
      } else {
        unmapped++;
        if (!r.slverr || r.data)
          note("read of unmapped offset " + hex(addr) + ": PSLVERR " + std::to_string(r.slverr) + ", data " +
               hex(r.data) + " (12.1)");
      }
    }
    std::printf("map sweep: %d unmapped word offsets read\n", unmapped);

    // Reading only: the specification does not say how paddr bits 1:0 are
    // decoded, so offsets that are not word aligned are printed, not checked
    for (uint16_t addr : {0x001, 0x002, 0x003, 0x00A, 0x025, 0x102}) {
      ApbResult r = access(0, false, addr, 0);
      std::printf("unaligned read of %s: PSLVERR %d, data %s\n", hex(addr).c_str(), r.slverr, hex(r.data).c_str());
    }
  }

  void unmapped_writes() {
    uint64_t axi_before = axi_valid_[0];
    for (uint32_t pattern : {0xffffffffu, desc_lo(1)}) {
      for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
        if (mapped((uint16_t)addr)) continue;
        ApbResult r = access(0, true, (uint16_t)addr, pattern);
        if (!r.slverr) note("write of " + hex(pattern) + " to unmapped offset " + hex(addr) + " without PSLVERR (12.1)");
      }
      idle(20);
      std::string rule = "writes of " + hex(pattern) + " to every unmapped offset have no effect, 12.1";
      expect(0, QM_REG_STATUS, 0, rule);
      expect(0, QM_REG_ERR, 0, rule);
      expect(0, QM_REG_IRQ_STATUS, 0, rule);
      expect(0, QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK, rule);
      expect(0, QM_REG_DESC_LO, 0, rule);
      expect(0, QM_REG_DESC_HI, 0, rule);
      if (tops_[0]->irq) note("irq high after unmapped writes (12.1)");
    }
    if (axi_valid_[0] != axi_before) note("AXI request after writes to unmapped offsets (12.1)");
    if (abort_shown_[0]) note("abort shown on the sideband after writes to unmapped offsets (12.1)");
  }

  // ---------------------------------------------------------------------------
  // 12.1: read-only registers, write-only registers and unnamed bits
  // ---------------------------------------------------------------------------
  void read_only_writes() {
    std::vector<std::pair<uint16_t, uint32_t>> before;
    for (const RegInfo &r : mapped_registers()) {
      if (r.offset == QM_REG_CTRL || r.offset == QM_REG_ERR || r.writable || r.offset == QM_REG_IRQ_CLEAR) continue;
      before.push_back({r.offset, read(0, r.offset)});
    }
    for (const auto &reg : before) write(0, reg.first, 0xffffffffu);
    idle(8);
    for (const auto &reg : before) expect(0, reg.first, reg.second, "write to a read-only register is ignored, 12.1");
    expect(0, QM_REG_STATUS, 0, "writes to read-only registers have no effect, 12.1");
    expect(0, QM_REG_ERR, 0, "writes to read-only registers have no effect, 12.1");

    // Unnamed bits read as zero
    write(0, QM_REG_IRQ_ENABLE, 0xffffffffu);
    expect(0, QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK | QM_IRQ_ENABLE_ERROR_MASK,
           "unnamed bits read as zero, 12.1");
    write(0, QM_REG_IRQ_ENABLE, 0);
    expect(0, QM_REG_IRQ_ENABLE, 0, "IRQ_ENABLE is read-write, 12.1");
    write(0, QM_REG_DESC_HI, 0xffffffffu);
    expect(0, QM_REG_DESC_HI, QM_DESC_HI_ADDR_MASK, "unnamed bits read as zero, 12.1");
    write(0, QM_REG_DESC_HI, 0);
    expect(0, QM_REG_DESC_HI, 0, "DESC_HI is read-write, 12.1");

    // Write-only registers read as zero
    write(0, QM_REG_IRQ_CLEAR, 0);
    expect(0, QM_REG_IRQ_CLEAR, 0, "write-only register reads zero, 12.1");
    expect(0, QM_REG_CTRL, 0, "write-only register reads zero, 12.1");
    write(0, QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
  }

  // ---------------------------------------------------------------------------
  // 12.2 and 12.3: refused starts with no job, ERR and IRQ_STATUS.ERROR
  // ---------------------------------------------------------------------------
  void refusals_idle() {
    write(0, QM_REG_DESC_HI, desc_hi());
    uint32_t first = 1;
    for (uint32_t insts : {3u, 0u, 5u, 6u, 7u}) {
      std::string rule = "DESC_LO with INSTS " + std::to_string(insts) + " is refused, 12.2";
      write(0, QM_REG_DESC_LO, desc_lo(insts));
      idle(4);
      expect(0, QM_REG_STATUS, 0, rule);
      expect(0, QM_REG_DESC_LO, 0, rule + ", DESC_LO unchanged");
      expect(0, QM_REG_ERR, QM_ERR_REFUSED_MASK, rule);
      expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_ERROR_MASK,
             first ? "an ERR bit sets IRQ_STATUS.ERROR, 12.3"
                   : "IRQ_STATUS.ERROR is set again by an ERR bit that was already set, 12.3");
      if (tops_[0]->irq) note("irq high with only IRQ_STATUS.ERROR set and not enabled (12.3)");

      // Enable, then disable: irq follows one cycle behind
      if (first) {
        ApbResult r = access(0, true, QM_REG_IRQ_ENABLE, 7);
        clock();
        clock();
        uint64_t delay = irq_change_[0] - r.cycle;
        std::printf("irq rose %llu cycles after the IRQ_ENABLE write completed\n", (unsigned long long)delay);
        if (!tops_[0]->irq) note("irq low with IRQ_STATUS.ERROR and IRQ_ENABLE.ERROR set (12.3)");
        else if (delay > 2) note("irq rose " + std::to_string(delay) + " cycles after IRQ_ENABLE was written (12.3)");
        write(0, QM_REG_IRQ_STATUS, 0xffffffffu);
        expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_ERROR_MASK, "IRQ_STATUS is read-only, 12.1");
        write(0, QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK);
        expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_ERROR_MASK, "IRQ_CLEAR clears only the bits written as one, 12.3");
        write(0, QM_REG_IRQ_ENABLE, QM_IRQ_ENABLE_DONE_MASK | QM_IRQ_ENABLE_ABORT_MASK);
        clock();
        clock();
        if (tops_[0]->irq) note("irq high with IRQ_STATUS.ERROR set and IRQ_ENABLE.ERROR clear (12.3)");
      }
      first = 0;

      // W1C: zeros and other bits leave REFUSED set, IRQ_CLEAR leaves ERR
      write(0, QM_REG_ERR, 0);
      write(0, QM_REG_ERR, ~QM_ERR_REFUSED_MASK);
      write(0, QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_ERROR_MASK);
      expect(0, QM_REG_IRQ_STATUS, 0, "IRQ_CLEAR.ERROR clears IRQ_STATUS.ERROR, 12.3");
      expect(0, QM_REG_ERR, QM_ERR_REFUSED_MASK, "W1C leaves bits written as zero, IRQ_CLEAR leaves ERR, 12.1 and 12.3");
    }
    write(0, QM_REG_ERR, QM_ERR_REFUSED_MASK);
    expect(0, QM_REG_ERR, 0, "W1C clears the bit written as one, 12.1");
    expect(0, QM_REG_IRQ_STATUS, 0, "clearing ERR sets no interrupt, 12.3");
    write(0, QM_REG_DESC_HI, 0);
  }

  // ---------------------------------------------------------------------------
  // 12.1 and 12.4: CTRL with no job
  // ---------------------------------------------------------------------------
  void idle_abort() {
    write(0, QM_REG_CTRL, 0);
    write(0, QM_REG_CTRL, 0xfffffffeu);
    idle(8);
    expect(0, QM_REG_STATUS, 0, "CTRL written without ABORT has no effect, 12.1");
    expect(0, QM_REG_IRQ_STATUS, 0, "CTRL written without ABORT has no effect, 12.1");

    ApbResult w = access(0, true, QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    uint64_t done = 0;
    for (int k = 0; k < 200; k++) {
      ApbResult r = access(0, false, QM_REG_STATUS, 0);
      if (!(r.data & QM_STATUS_BUSY_MASK)) {
        done = r.cycle - w.cycle;
        break;
      }
    }
    std::printf("abort without a job: STATUS.BUSY low %llu cycles after the CTRL write\n", (unsigned long long)done);
    if (!done) note("abort without a job did not end within 200 STATUS reads (12.4)");
    expect(0, QM_REG_STATUS, QM_STATUS_ABORT_DONE_MASK, "abort without a job ends in ABORT_DONE, 12.4");
    expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_ABORT_MASK, "abort without a job sets IRQ_STATUS.ABORT, 12.4");
    expect(0, QM_REG_ERR, 0, "software abort without a job sets no ERR bit");
    clock();
    if (!tops_[0]->irq) note("irq low with IRQ_STATUS.ABORT set and enabled (12.3)");
    if (abort_shown_[0]) note("abort without a job shown on the sideband (12.4)");
    write(0, QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_ABORT_MASK);
    clock();
    clock();
    if (tops_[0]->irq) note("irq high after IRQ_CLEAR (12.3)");
  }

  // ---------------------------------------------------------------------------
  // Jobs on instance 0
  // ---------------------------------------------------------------------------
  // Starts the job, checks the start, and returns the cycle of the write
  uint64_t start_job(int i) {
    write(i, QM_REG_DESC_HI, desc_hi());
    ApbResult r = access(i, true, QM_REG_DESC_LO, desc_lo(job_->desc.insts));
    if (r.slverr) note("PSLVERR on the DESC_LO write that starts the job");
    unstarted_[i] = false;
    ended_[i] = false;
    job_ran_ = true;
    return r.cycle;
  }

  // Runs until irq, polling STATUS now and then; returns false on a time-out
  bool wait_irq(int i, uint64_t limit, uint32_t *phases_seen = nullptr) {
    uint64_t start = cycle_;
    while (!mark_end(i)) {
      if (cycle_ - start > limit) {
        note("instance " + std::to_string(i) + " no interrupt within " + std::to_string(limit) + " cycles");
        return false;
      }
      if (phases_seen && (cycle_ - start) % 500 == 0) {
        uint32_t status = read(i, QM_REG_STATUS);
        if (mark_end(i)) break;
        if (!(status & QM_STATUS_BUSY_MASK)) note("STATUS.BUSY low during the job (12.1)");
        if (status & (QM_STATUS_ABORTING_MASK | QM_STATUS_ABORT_DONE_MASK))
          note("STATUS " + hex(status) + " during a job that was not aborted (12.1)");
        *phases_seen |= 1u << ((status & QM_STATUS_PHASE_MASK) >> QM_STATUS_PHASE_SHIFT);
      } else {
        clock();
      }
    }
    return true;
  }

  // The interrupt follows the end of the job by a cycle, so requests are
  // watched from the cycle after it
  bool mark_end(int i) {
    if (!tops_[i]->irq) return false;
    if (!ended_[i]) ended_at_[i] = cycle_;
    ended_[i] = true;
    return true;
  }

  std::vector<uint32_t> counters(int i) {
    std::vector<uint32_t> values;
    for (int k = 0; k < 25; k++) values.push_back(read(i, (uint16_t)(0x100 + 4 * k)));
    return values;
  }

  // The input of the last job must have ended, or a new stream cannot be
  // offered without dropping a valid beat
  bool next_job() {
    for (size_t i = 0; i < tops_.size(); i++)
      if (job_ran_ && !geoms_[i]->ended() && i < job_->desc.insts) {
        note("input not drained to TLAST before the next job, the sequence stops here");
        return false;
      }
    for (size_t i = 0; i < tops_.size(); i++) {
      geoms_[i]->reset();
      ports_[i]->new_phase();
    }
    return true;
  }

  void jobs() {
    uint32_t triangles = 0;
    for (const InputBeat &beat : single_.stream[0]) triangles += !beat.marker;
    RefModel model(single_);
    model.run();
    const ErrorCounts &model_errors = model.errors(0);
    uint32_t input_errors = model_errors.seq_drops + model_errors.state_drops ? QM_ERR_DROP_MASK : 0;

    // Job A, with a start refused while it runs. ERR is left set.
    idle(300);
    uint64_t a_start = start_job(0);
    uint32_t status = read(0, QM_REG_STATUS);
    if (!(status & QM_STATUS_BUSY_MASK)) note("STATUS " + hex(status) + " right after the job start, BUSY expected (12.2)");
    expect(0, QM_REG_DESC_LO, desc_lo(1), "DESC_LO reads back, 12.1");
    expect(0, QM_REG_DESC_HI, desc_hi(), "DESC_HI reads back, 12.1");
    idle(600);
    uint32_t read_beats = read(0, QM_REG_CNT_READ_BEATS);
    write(0, QM_REG_DESC_HI, desc_hi());
    write(0, QM_REG_DESC_LO, desc_lo(1) ^ 0x80u);
    uint32_t later = read(0, QM_REG_CNT_READ_BEATS);
    if (later < read_beats)
      note("CNT_READ_BEATS fell from " + std::to_string(read_beats) + " to " + std::to_string(later) +
           " at a refused DESC_LO write (12.6, cleared only by the write that starts a job)");
    expect(0, QM_REG_DESC_LO, desc_lo(1), "a refused DESC_LO write leaves DESC_LO, 12.2");
    if (!(read(0, QM_REG_ERR) & QM_ERR_REFUSED_MASK)) note("DESC_LO while busy did not set ERR.REFUSED (12.2)");
    write(0, QM_REG_CTRL, 0);
    write(0, QM_REG_CTRL, 0xfffffffeu);
    uint32_t phases = 0;
    if (!wait_irq(0, 3000000, &phases)) return;
    uint64_t a_cycles = cycle_ - a_start;
    idle(4);
    std::printf("job A: %llu cycles, STATUS.PHASE values seen 0x%x\n", (unsigned long long)a_cycles, phases);
    if (!(phases & ~1u)) note("STATUS.PHASE never nonzero during the job (12.1)");
    expect(0, QM_REG_STATUS, 0, "STATUS after job done, 12.1 and 12.2");
    expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_DONE_MASK | QM_IRQ_STATUS_ERROR_MASK,
           "job done with ERR.REFUSED set during the job, 12.2 and 12.3");
    uint32_t err = read(0, QM_REG_ERR);
    if ((err & ~QM_ERR_DROP_CAUSE_MASK) != (QM_ERR_REFUSED_MASK | input_errors))
      note("ERR " + hex(err) + " after job A, expected REFUSED and the model's drops");
    std::vector<uint32_t> first = counters(0);
    if (first[0] != triangles)
      note("CNT_TRIANGLES " + std::to_string(first[0]) + ", the stream holds " + std::to_string(triangles) +
           " triangle beats (12.6)");

    // Refused writes with no job leave the counters
    write(0, QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_DONE_MASK);
    write(0, QM_REG_DESC_LO, desc_lo(3));
    write(0, QM_REG_DESC_LO, desc_lo(0));
    idle(8);
    std::vector<uint32_t> kept = counters(0);
    for (int k = 0; k < 25; k++)
      if (kept[k] != first[k])
        note(name_of((uint16_t)(0x100 + 4 * k)) + " changed from " + std::to_string(first[k]) + " to " +
             std::to_string(kept[k]) + " after job done and refused DESC_LO writes (12.6)");

    // Job B, the same job again: counters restart, ERR kept
    if (!next_job()) return;
    expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_ERROR_MASK, "IRQ_STATUS.DONE cleared, ERROR left, 12.3");
    write(0, QM_REG_IRQ_CLEAR, QM_IRQ_CLEAR_ERROR_MASK);
    start_job(0);
    for (uint16_t addr : {QM_REG_CNT_TILES, QM_REG_CNT_TILES_STORED, QM_REG_CNT_RENDER_CYCLES, QM_REG_CNT_WRITE_BEATS})
      expect(0, addr, 0, "counter cleared by the write of DESC_LO that starts a job, 12.6");
    if (!wait_irq(0, 3000000)) return;
    idle(4);
    expect(0, QM_REG_STATUS, 0, "STATUS after job done, 12.1");
    err = read(0, QM_REG_ERR);
    if (!(err & QM_ERR_REFUSED_MASK)) note("ERR.REFUSED cleared by a job start, not by software (12.3)");
    std::vector<uint32_t> second = counters(0);
    for (uint16_t addr : kRepeatableCounters) {
      int k = (addr - 0x100) / 4;
      if (second[k] != first[k])
        note(name_of(addr) + " " + std::to_string(second[k]) + " in job B, " + std::to_string(first[k]) +
             " in the same job A (12.6, cleared by the job start)");
    }
    write(0, QM_REG_IRQ_CLEAR, 7);
    write(0, QM_REG_ERR, 0xffffffffu);

    // Job C, aborted by software while it runs, then job D at once
    if (!next_job()) return;
    start_job(0);
    idle((int)(a_cycles / 2));
    write(0, QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    status = read(0, QM_REG_STATUS);
    std::printf("job C: STATUS %s right after CTRL.ABORT\n", hex(status).c_str());
    bool aborting = (status & (QM_STATUS_BUSY_MASK | QM_STATUS_ABORTING_MASK)) ==
                    (QM_STATUS_BUSY_MASK | QM_STATUS_ABORTING_MASK);
    if (status & QM_STATUS_BUSY_MASK) {
      if (!aborting) note("STATUS " + hex(status) + " during the abort, BUSY and ABORTING expected (12.1)");
      write(0, QM_REG_DESC_HI, desc_hi());
      write(0, QM_REG_DESC_LO, desc_lo(1) ^ 0x100u);
      expect(0, QM_REG_DESC_LO, desc_lo(1), "DESC_LO written during the abort is refused, 12.2");
    }
    if (!wait_irq(0, 1000000)) return;
    idle(4);
    expect(0, QM_REG_STATUS, QM_STATUS_ABORT_DONE_MASK, "STATUS after abort done, 12.4");
    // The refused DESC_LO write during the abort sets ERR.REFUSED, and so
    // IRQ_STATUS.ERROR
    expect(0, QM_REG_IRQ_STATUS,
           QM_IRQ_STATUS_ABORT_MASK | ((status & QM_STATUS_BUSY_MASK) ? QM_IRQ_STATUS_ERROR_MASK : 0),
           "IRQ_STATUS after a software abort, 12.4");
    err = read(0, QM_REG_ERR);
    if (err & (QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REMOTE_MASK | QM_ERR_RESERVE_MASK))
      note("ERR " + hex(err) + " after a software abort");
    if ((status & QM_STATUS_BUSY_MASK) && !(err & QM_ERR_REFUSED_MASK))
      note("DESC_LO during the abort did not set ERR.REFUSED (12.2)");
    std::vector<uint32_t> aborted = counters(0);
    idle(200);
    std::vector<uint32_t> still = counters(0);
    for (int k = 0; k < 25; k++)
      if (still[k] != aborted[k]) note(name_of((uint16_t)(0x100 + 4 * k)) + " changed after abort done (12.6)");
    write(0, QM_REG_IRQ_CLEAR, 7);
    write(0, QM_REG_ERR, 0xffffffffu);

    if (!next_job()) return;
    start_job(0);
    status = read(0, QM_REG_STATUS);
    if (status & QM_STATUS_ABORT_DONE_MASK) note("STATUS.ABORT_DONE not cleared by the next job start (12.1)");
    if (!wait_irq(0, 3000000)) return;
    idle(4);
    expect(0, QM_REG_STATUS, 0, "STATUS after the job that follows an abort, 12.1");
    expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_DONE_MASK, "job after an abort completes, 12.4");
    if (abort_shown_[0] == 0) note("abort of a started job never shown on the sideband (9.5)");
  }

  // ---------------------------------------------------------------------------
  // 12.4: the first error response is captured and kept until ERR.AXI clears
  // ---------------------------------------------------------------------------
  void check_capture(const Failure &want, const std::string &rule) {
    uint32_t info = read(0, QM_REG_ERR_INFO);
    uint64_t addr = read(0, QM_REG_ERR_ADDR_LO) | ((uint64_t)(read(0, QM_REG_ERR_ADDR_HI) & 0xff) << 32);
    uint32_t want_info = QM_ERR_INFO_VALID_MASK | (want.id << QM_ERR_INFO_CLASS_SHIFT) |
                         (want.resp << QM_ERR_INFO_RESP_SHIFT);
    char text[240];
    std::snprintf(text, sizeof text, "ERR_INFO 0x%x, address 0x%llx, expected 0x%x and 0x%llx of the first of %llu error "
                  "responses (%s)", info, (unsigned long long)addr, want_info, (unsigned long long)want.addr,
                  (unsigned long long)want.count, rule.c_str());
    std::printf("capture: %s\n", text);
    if (info != want_info || addr != want.addr) note(text);
    if (!(read(0, QM_REG_ERR) & QM_ERR_AXI_MASK)) note("ERR.AXI not set (" + rule + ")");
  }

  bool failing_job(uint8_t resp, int id, bool on_write) {
    dram_.errors.clear();
    dram_.errors.push_back({0, ~0ull, resp, !on_write, on_write, 0, id});
    failure_ = Failure();
    if (!next_job()) return false;
    start_job(0);
    if (!wait_irq(0, 1000000)) return false;
    size_t reads = 0, writes = 0;
    for (int k = 0; k < 16; k++) {
      reads += ar_addr_[k].size();
      writes += aw_addr_[k].size();
    }
    std::printf("abort on class %d errors: %zu reads and %zu writes outstanding when irq rose, cycle %llu\n", id, reads,
                writes, (unsigned long long)cycle_);
    if (reads || writes)
      note("abort done with " + std::to_string(reads) + " reads and " + std::to_string(writes) +
           " writes outstanding (12.4, 11.3)");
    idle(4);
    dram_.errors.clear();
    expect(0, QM_REG_STATUS, QM_STATUS_ABORT_DONE_MASK, "an error response aborts the job, 11.1 and 12.4");
    expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_ABORT_MASK | QM_IRQ_STATUS_ERROR_MASK,
           "abort on an error response, 12.3 and 12.4");
    write(0, QM_REG_IRQ_CLEAR, 7);
    if (!failure_.seen) note("no error response reached instance 0");
    return failure_.seen;
  }

  // Job with no error response on instance 0, ended in DONE
  bool passing_job(const char *irq_rule) {
    failure_ = Failure();
    if (!next_job()) return false;
    start_job(0);
    if (!wait_irq(0, 3000000)) return false;
    idle(4);
    expect(0, QM_REG_STATUS, 0, "STATUS after job done, 12.1");
    expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_DONE_MASK, irq_rule);
    return true;
  }

  void error_capture() {
    uint8_t resp = (seed_ & 1) ? 2 : 3;

    // Every bin write fails, so several error responses come back
    if (!failing_job(resp, 4, true)) return;
    Failure first = failure_;
    check_capture(first, "first error response of the abort, 12.4");

    // A second failing job with ERR.AXI still set keeps the first capture
    if (!failing_job(resp ^ 1, 1, false)) return;
    check_capture(first, "capture kept until software clears ERR.AXI, 12.4");

    // Cleared, the next failing job captures its own first error
    write(0, QM_REG_ERR, QM_ERR_AXI_MASK);
    std::printf("ERR_INFO 0x%x after ERR.AXI was cleared\n", read(0, QM_REG_ERR_INFO));
    if (!failing_job(resp, 1, false)) return;
    check_capture(failure_, "first error response after ERR.AXI was cleared, 12.4");
    write(0, QM_REG_ERR, 0xffffffffu);

    // And the job runs without error
    if (!passing_job("job done after the failing jobs, 12.4")) return;
    uint32_t err = read(0, QM_REG_ERR);
    if (err) note("ERR " + hex(err) + " after the job that follows the failing jobs, ERR_INFO " +
                  hex(read(0, QM_REG_ERR_INFO)) + ", " + std::to_string(failure_.count) + " error responses");
  }

  // ---------------------------------------------------------------------------
  // 12.4 and 11.3: aborts in the render fetch, by error and by software
  // ---------------------------------------------------------------------------
  void repeated_aborts() {
    std::mt19937_64 rng(seed_ * 7919 + 1);
    uint64_t start = start_job(0);
    if (!wait_irq(0, 3000000)) return;
    uint64_t length = cycle_ - start;
    idle(4);
    expect(0, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_DONE_MASK, "job done, 12.2");
    write(0, QM_REG_IRQ_CLEAR, 7);
    int aborts = 0;
    for (int round = 0; round < 24; round++) {
      bool software = round % 4 == 3;
      std::printf("round %d: %s abort from cycle %llu\n", round, software ? "software" : "error response",
                  (unsigned long long)cycle_);
      if (!software) {
        if (!failing_job(round % 2 ? 2 : 3, 1, false)) return;
      } else {
        if (!next_job()) return;
        start_job(0);
        idle((int)(length / 4 + rng() % (length / 2)));
        bool early = tops_[0]->irq;
        uint64_t written = access(0, true, QM_REG_CTRL, QM_CTRL_ABORT_MASK).cycle;
        if (!wait_irq(0, 1000000)) return;
        uint64_t ended = cycle_;
        idle(4);
        uint32_t irq_status = read(0, QM_REG_IRQ_STATUS), err = read(0, QM_REG_ERR);
        std::printf("  CTRL.ABORT in cycle %llu, irq high %llu cycles later%s, IRQ_STATUS %s, ERR %s\n",
                    (unsigned long long)written, (unsigned long long)(ended - written),
                    early ? " (already high before the write)" : "", hex(irq_status).c_str(), hex(err).c_str());
        expect(0, QM_REG_STATUS, QM_STATUS_ABORT_DONE_MASK, "software abort ends in ABORT_DONE, 12.4");
        write(0, QM_REG_IRQ_CLEAR, 7);
      }
      aborts++;
      write(0, QM_REG_ERR, 0xffffffffu);
      idle(300);

      // A request after the end taints the next job, so the rounds stop
      if (late_requests_[0]) break;
    }
    std::printf("%d aborts, %llu error responses in the last failing job\n", aborts,
                (unsigned long long)failure_.count);

    // With no job running nothing can fail
    idle(1000);
    expect(0, QM_REG_ERR, 0, "no error response while no job runs, 12.4 and 11.3");
    expect(0, QM_REG_IRQ_STATUS, 0, "no interrupt while no job runs, 12.3");
    expect(0, QM_REG_STATUS, QM_STATUS_ABORT_DONE_MASK, "no abort while no job runs, 12.4");
    write(0, QM_REG_IRQ_CLEAR, 7);
    write(0, QM_REG_ERR, 0xffffffffu);
    idle(300);

    if (!passing_job("job done after the aborts, 12.4")) return;
    expect(0, QM_REG_ERR, 0, "no error in the job after the aborts, 12.4");
  }

  // ---------------------------------------------------------------------------
  // 12.5: reset with every register away from its reset value
  // ---------------------------------------------------------------------------
  void reset_after_jobs() {
    write(0, QM_REG_IRQ_ENABLE, 7);
    write(0, QM_REG_DESC_HI, 0x5a);
    write(0, QM_REG_DESC_LO, desc_lo(3));
    idle(4);
    apply_reset(5);
    reset_values(0);
  }

  // ---------------------------------------------------------------------------
  // 9.5 rule 1: CTRL.ABORT to an instance without a started job
  // ---------------------------------------------------------------------------
  void abort_unstarted() {
    uint64_t shown_before = abort_shown_[1];
    start_job(0);
    idle(200);
    write(1, QM_REG_CTRL, QM_CTRL_ABORT_MASK);
    idle(100);
    if (abort_shown_[1] != shown_before) note("abort of instance 1 without a started job shown on the sideband (9.5)");
    expect(1, QM_REG_STATUS, QM_STATUS_ABORT_DONE_MASK, "abort without a job ends alone, 12.4");
    write(1, QM_REG_IRQ_CLEAR, 7);
    uint32_t status = read(0, QM_REG_STATUS);
    if (!(status & QM_STATUS_BUSY_MASK) || (status & QM_STATUS_ABORTING_MASK))
      note("instance 0 STATUS " + hex(status) + " after CTRL.ABORT to instance 1 without a job (9.5 rule 1)");
    start_job(1);
    if (!wait_irq(0, 3000000) || !wait_irq(1, 3000000)) return;
    idle(4);
    for (int i = 0; i < 2; i++) {
      expect(i, QM_REG_IRQ_STATUS, QM_IRQ_STATUS_DONE_MASK,
             "CTRL.ABORT to an instance without a started job has no effect on the job, 9.5 rule 1");
      expect(i, QM_REG_STATUS, 0, "STATUS after job done, 12.1");
      uint32_t err = read(i, QM_REG_ERR);
      if (err & (QM_ERR_AXI_MASK | QM_ERR_OOM_MASK | QM_ERR_REMOTE_MASK | QM_ERR_REFUSED_MASK))
        note("instance " + std::to_string(i) + " ERR " + hex(err) + " after the job (9.5 rule 1)");
    }
  }

  std::vector<Top *> tops_;
  uint64_t seed_;
  Dram dram_;
  DramKnobs dram_knobs_;
  ShaderTbKnobs shader_knobs_;
  Job single_, pair_;
  const Job *job_ = nullptr;
  Placement placed_;
  std::vector<std::unique_ptr<AxiSlavePort<Top>>> ports_;
  std::vector<std::unique_ptr<ShaderTb<Top>>> shaders_;
  std::vector<std::unique_ptr<GeomTb<Top>>> geoms_;
  std::vector<std::unique_ptr<ApbTb<Top>>> apbs_;
  uint64_t cycle_ = 0;
  uint64_t quiet_ = 0;
  bool unstarted_[2] = {true, true};
  bool job_ran_ = false;
  bool check_pready_ = false;
  bool ended_[2] = {};
  uint64_t ended_at_[2] = {};
  uint64_t late_requests_[2] = {};
  int pready_noted_[2] = {};
  int tready_noted_[2] = {};
  uint64_t abort_shown_[2] = {};
  uint64_t axi_valid_[2] = {};
  uint8_t irq_prev_[2] = {};
  uint64_t irq_change_[2] = {};
  std::deque<uint64_t> ar_addr_[16], aw_addr_[16];
  Failure failure_;
};

}  // namespace qm
