// =============================================================================
// qm_axi_dram.h : sparse DRAM and AXI4 slave ports with checks
// =============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Shared memory
// -----------------------------------------------------------------------------
class Dram {
 public:
  struct ErrorRange {
    uint64_t lo, hi;   // byte range, hi exclusive
    uint8_t  resp;     // 2 SLVERR, 3 DECERR
    bool     on_read, on_write;
    int      instance = -1;  // port that sees the error, -1 for every port
    int      id       = -1;  // AXI ID that sees the error, -1 for every ID
    bool     per_beat = false;  // on reads, only the beats inside the range fail
  };

  uint8_t read8(uint64_t addr) const {
    auto it = pages_.find(addr >> 12);
    return it == pages_.end() ? fill_ : it->second[addr & 4095];
  }

  void write8(uint64_t addr, uint8_t value) {
    auto it = pages_.find(addr >> 12);
    if (it == pages_.end()) {
      it = pages_.emplace(addr >> 12, std::array<uint8_t, 4096>()).first;
      it->second.fill(fill_);
    }
    it->second[addr & 4095] = value;
  }

  void read(uint64_t addr, uint8_t *out, size_t size) const {
    for (size_t i = 0; i < size; i++) out[i] = read8(addr + i);
  }

  void write(uint64_t addr, const uint8_t *data, size_t size) {
    for (size_t i = 0; i < size; i++) write8(addr + i, data[i]);
  }

  uint64_t read_le(uint64_t addr, int size) const {
    uint64_t value = 0;
    for (int i = 0; i < size; i++) value |= (uint64_t)read8(addr + i) << (8 * i);
    return value;
  }

  void write_le(uint64_t addr, int size, uint64_t value) {
    for (int i = 0; i < size; i++) write8(addr + i, (uint8_t)(value >> (8 * i)));
  }

  // A read beat takes the response of its burst, or else that of a
  // per-beat range holding it. A write burst fails on any range it touches.
  uint8_t error_for(uint64_t addr, uint64_t bytes, bool write, int instance, int id, bool beat = false) const {
    for (const ErrorRange &range : errors)
      if (addr < range.hi && addr + bytes > range.lo && (write ? range.on_write : range.on_read) &&
          (range.instance < 0 || range.instance == instance) && (range.id < 0 || range.id == id) &&
          (write || range.per_beat == beat))
        return range.resp;
    return 0;
  }

  void clear() { pages_.clear(); }
  void set_fill(uint8_t fill) { fill_ = fill; }

  std::vector<ErrorRange> errors;

 private:
  std::unordered_map<uint64_t, std::array<uint8_t, 4096>> pages_;
  uint8_t fill_ = 0;
};

// -----------------------------------------------------------------------------
// Port knobs
// -----------------------------------------------------------------------------
struct DramKnobs {
  uint32_t read_latency_min = 8;
  uint32_t read_latency_max = 200;
  double   ar_stall         = 0.1;   // probability that ARREADY is low
  double   aw_stall         = 0.1;
  double   w_stall          = 0.2;   // write backpressure rate
  double   r_gap            = 0.05;  // idle cycle between read beats
  uint32_t b_delay_min      = 0;
  uint32_t b_delay_max      = 16;
  uint32_t max_reads        = 64;
  // Least B delay of a write by its address, for a slow surface. Responses
  // stay in order, so the writes behind a slow one wait for it.
  std::function<uint32_t(uint64_t)> b_floor;
};

// -----------------------------------------------------------------------------
// One AXI4 slave port per instance
// -----------------------------------------------------------------------------
// Call drive() before the rising edge, sample() after the inputs have
// settled and before the edge, and reset() while the instance is in reset.
template <class Top>
class AxiSlavePort {
 public:
  AxiSlavePort(Dram &dram, int instance, const DramKnobs &knobs, uint64_t seed)
      : dram_(dram), instance_(instance), knobs_(knobs), rng_(seed) {}

  std::vector<std::string> errors;
  uint64_t reads_by_id[16]   = {};
  uint64_t writes_by_id[16]  = {};
  uint32_t peak_reads        = 0;
  uint64_t last_store_cycle  = 0;   // AW of a tile store
  uint64_t last_write_cycle  = 0;
  uint64_t writes_pending() const { return writes_.size() + bresps_.size(); }

  // Byte ranges that may be written more than once in a phase (tile records)
  std::vector<std::pair<uint64_t, uint64_t>> rewrite_ok;

  void new_phase() { written_.clear(); }

  // Lines of the AW handshakes of the current cycle, with their IDs, which
  // the harness checks against the reads of every port before the next drive
  std::vector<std::pair<uint64_t, uint8_t>> new_write_lines;

  // A read of the line taken before this cycle and not answered in full
  bool read_under(uint64_t line, uint8_t *id, uint64_t *since) const {
    for (const ReadBurst &burst : reads_) {
      if (burst.accept_cycle >= cycle_) continue;
      if (line < (burst.addr >> 5) || line >= (burst.addr >> 5) + (uint64_t)burst.beats) continue;
      *id = burst.id;
      *since = burst.accept_cycle;
      return true;
    }
    return false;
  }

  void reseed(uint64_t seed) { rng_.seed(seed); }

  void reset() {
    written_.clear();
    reads_.clear();
    writes_.clear();
    wbeats_.clear();
    bresps_.clear();
    outstanding_lines_.clear();
    new_write_lines.clear();
    r_active_ = false;
    have_last_ar_ = have_last_aw_ = have_last_w_ = false;
  }

  void drive(Top &top, uint64_t cycle) {
    cycle_ = cycle;
    new_write_lines.clear();
    top.m_axi_arready = chance(knobs_.ar_stall) ? 0 : 1;
    top.m_axi_awready = chance(knobs_.aw_stall) ? 0 : 1;
    top.m_axi_wready  = chance(knobs_.w_stall) ? 0 : 1;

    // Read data, one burst at a time, per-ID order kept
    if (!r_active_ && !chance(knobs_.r_gap)) {
      for (size_t i = 0; i < reads_.size(); i++) {
        if (reads_[i].ready_cycle > cycle) continue;
        bool older_same_id = false;
        for (size_t j = 0; j < i; j++) older_same_id |= reads_[j].id == reads_[i].id;
        if (older_same_id) continue;
        r_index_ = i;
        r_beat_ = 0;
        r_active_ = true;
        break;
      }
    }
    top.m_axi_rvalid = r_active_ ? 1 : 0;
    if (r_active_) {
      const ReadBurst &burst = reads_[r_index_];
      for (int w = 0; w < 8; w++) {
        uint32_t word = 0;
        std::memcpy(&word, &burst.data[32 * r_beat_ + 4 * w], 4);
        top.m_axi_rdata[w] = word;
      }
      top.m_axi_rid   = burst.id;
      top.m_axi_rresp = burst.resp ? burst.resp : burst.beat_resp[r_beat_];
      top.m_axi_rlast = r_beat_ == burst.beats - 1;
    }

    // Write responses
    bool b_ready = !bresps_.empty() && bresps_.front().ready_cycle <= cycle;
    top.m_axi_bvalid = b_ready ? 1 : 0;
    if (b_ready) {
      top.m_axi_bid   = bresps_.front().id;
      top.m_axi_bresp = bresps_.front().resp;
    }
  }

  void sample(const Top &top) {
    if (top.m_axi_rvalid && !top.m_axi_rready) fail("RREADY low while RVALID is high");

    // AR
    check_stable_ar(top);
    if (top.m_axi_arvalid && top.m_axi_arready) accept_read(top);

    // R
    if (r_active_ && top.m_axi_rready) {
      if (++r_beat_ == reads_[r_index_].beats) {
        reads_.erase(reads_.begin() + (long)r_index_);
        r_active_ = false;
      }
    }

    // AW and W
    check_stable_aw(top);
    if (top.m_axi_awvalid && top.m_axi_awready) accept_write_address(top);
    check_stable_w(top);
    if (top.m_axi_wvalid && top.m_axi_wready) {
      WriteBeat beat;
      for (int w = 0; w < 8; w++) {
        uint32_t word = top.m_axi_wdata[w];
        std::memcpy(&beat.data[4 * w], &word, 4);
      }
      beat.strb = top.m_axi_wstrb;
      beat.last = top.m_axi_wlast;
      wbeats_.push_back(beat);
    }
    complete_writes();

    // B
    if (top.m_axi_bvalid && top.m_axi_bready) {
      const BResp &b = bresps_.front();
      for (uint64_t line : b.lines) {
        auto it = outstanding_lines_.find(line);
        if (it != outstanding_lines_.end()) outstanding_lines_.erase(it);
      }
      bresps_.pop_front();
    }
  }

 private:
  struct ReadBurst {
    uint8_t  id;
    uint64_t addr;
    int      beats;
    uint8_t  resp;
    uint8_t  beat_resp[4];
    uint64_t accept_cycle;
    uint64_t ready_cycle;
    uint8_t  data[128];
  };
  struct WriteAddr {
    uint8_t  id;
    uint64_t addr;
    int      beats;
  };
  struct WriteBeat {
    uint8_t  data[32];
    uint32_t strb;
    bool     last;
  };
  struct BResp {
    uint8_t  id;
    uint8_t  resp;
    uint64_t ready_cycle;
    std::vector<uint64_t> lines;
  };

  bool chance(double probability) {
    return probability > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < probability;
  }

  // The first of every kind is kept, then up to 50 in all
  void fail(const std::string &what) {
    if (errors.size() < 50 || kinds_.insert(what).second)
      errors.push_back("instance " + std::to_string(instance_) + " cycle " + std::to_string(cycle_) + ": " + what);
    kinds_.insert(what);
  }

  void check_burst(const char *channel, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
    std::string name = channel;
    if (burst != 1) fail(name + " burst type is not INCR");
    if (size != 5) fail(name + " size is not 32 bytes");
    if (len > 3) fail(name + " longer than four beats");
    if (addr & 31) fail(name + " address not on a 32-byte beat");
    if ((addr & 127) + 32 * (uint64_t)(len + 1) > 128) fail(name + " burst crosses a 128-byte boundary");
  }

  void accept_read(const Top &top) {
    uint64_t addr = top.m_axi_araddr;
    unsigned len = top.m_axi_arlen;
    check_burst("AR", addr, len, top.m_axi_arsize, top.m_axi_arburst);
    if (reads_.size() >= knobs_.max_reads) fail("more than 64 reads outstanding");
    for (unsigned beat = 0; beat <= len; beat++)
      if (outstanding_lines_.count((addr + 32 * beat) >> 5))
        fail("read of an address with a write outstanding");

    ReadBurst burst;
    burst.id = (uint8_t)(top.m_axi_arid & 15);
    burst.addr = addr;
    burst.beats = (int)(len & 3) + 1;
    burst.accept_cycle = cycle_;
    burst.resp = dram_.error_for(addr, 32 * (uint64_t)burst.beats, false, instance_, burst.id);
    for (int beat = 0; beat < 4; beat++)
      burst.beat_resp[beat] = dram_.error_for(addr + 32ull * beat, 32, false, instance_, burst.id, true);
    uint32_t span = knobs_.read_latency_max - knobs_.read_latency_min + 1;
    burst.ready_cycle = cycle_ + knobs_.read_latency_min + (uint32_t)(rng_() % span);
    dram_.read(addr, burst.data, 32 * (size_t)burst.beats);
    reads_.push_back(burst);
    reads_by_id[burst.id]++;
    if (reads_.size() > peak_reads) peak_reads = (uint32_t)reads_.size();
  }

  void accept_write_address(const Top &top) {
    uint64_t addr = top.m_axi_awaddr;
    unsigned len = top.m_axi_awlen;
    check_burst("AW", addr, len, top.m_axi_awsize, top.m_axi_awburst);
    WriteAddr aw;
    aw.id = (uint8_t)(top.m_axi_awid & 15);
    aw.addr = addr;
    aw.beats = (int)(len & 3) + 1;
    writes_.push_back(aw);
    writes_by_id[aw.id]++;
    for (int beat = 0; beat < aw.beats; beat++) {
      outstanding_lines_.insert((addr + 32 * beat) >> 5);
      new_write_lines.push_back({(addr + 32 * beat) >> 5, aw.id});
    }
    if (aw.id == 5) last_store_cycle = cycle_;
    last_write_cycle = cycle_;
  }

  void complete_writes() {
    while (!writes_.empty() && (int)wbeats_.size() >= writes_.front().beats) {
      WriteAddr aw = writes_.front();
      writes_.pop_front();
      uint8_t resp = dram_.error_for(aw.addr, 32 * (uint64_t)aw.beats, true, instance_, aw.id);
      BResp b;
      b.id = aw.id;
      b.resp = resp;
      for (int beat = 0; beat < aw.beats; beat++) {
        WriteBeat w = wbeats_.front();
        wbeats_.pop_front();
        if (w.last != (beat == aw.beats - 1)) fail("WLAST does not match AWLEN");
        for (int k = 0; k < 32; k++) {
          if (!((w.strb >> k) & 1)) continue;
          uint64_t byte = aw.addr + 32 * beat + k;
          if (mark_written(byte) && !may_rewrite(byte)) fail("byte written twice in one phase");
          if (!resp) dram_.write8(byte, w.data[k]);
        }
        b.lines.push_back((aw.addr + 32 * beat) >> 5);
      }
      uint64_t earliest = bresps_.empty() ? 0 : bresps_.back().ready_cycle;
      uint32_t b_span = knobs_.b_delay_max > knobs_.b_delay_min ? knobs_.b_delay_max - knobs_.b_delay_min : 0;
      uint64_t delay = knobs_.b_delay_min + rng_() % (b_span + 1);
      if (knobs_.b_floor) delay = std::max<uint64_t>(delay, knobs_.b_floor(aw.addr));
      b.ready_cycle = std::max<uint64_t>(earliest, cycle_ + 1 + delay);
      bresps_.push_back(b);
    }
  }

  // One bit per byte, by 4 KB page. Returns true when the byte was already
  // written in this phase.
  bool mark_written(uint64_t byte) {
    std::vector<uint64_t> &page = written_[byte >> 12];
    if (page.empty()) page.resize(64);
    uint64_t &word = page[(byte >> 6) & 63];
    uint64_t bit = 1ull << (byte & 63);
    bool seen = (word & bit) != 0;
    word |= bit;
    return seen;
  }

  bool may_rewrite(uint64_t byte) const {
    for (const auto &range : rewrite_ok)
      if (byte >= range.first && byte < range.second) return true;
    return false;
  }

  // Valid held and payload stable until the handshake
  void check_stable_ar(const Top &top) {
    if (have_last_ar_ && (!top.m_axi_arvalid || top.m_axi_araddr != last_ar_addr_ || top.m_axi_arlen != last_ar_len_ ||
                          top.m_axi_arid != last_ar_id_))
      fail("AR changed before its handshake");
    have_last_ar_ = top.m_axi_arvalid && !top.m_axi_arready;
    last_ar_addr_ = top.m_axi_araddr;
    last_ar_len_ = top.m_axi_arlen;
    last_ar_id_ = top.m_axi_arid;
  }

  void check_stable_aw(const Top &top) {
    if (have_last_aw_ && (!top.m_axi_awvalid || top.m_axi_awaddr != last_aw_addr_ || top.m_axi_awlen != last_aw_len_ ||
                          top.m_axi_awid != last_aw_id_))
      fail("AW changed before its handshake");
    have_last_aw_ = top.m_axi_awvalid && !top.m_axi_awready;
    last_aw_addr_ = top.m_axi_awaddr;
    last_aw_len_ = top.m_axi_awlen;
    last_aw_id_ = top.m_axi_awid;
  }

  void check_stable_w(const Top &top) {
    uint64_t digest = top.m_axi_wstrb ^ ((uint64_t)top.m_axi_wlast << 32);
    for (int w = 0; w < 8; w++) digest = digest * 1000003u ^ top.m_axi_wdata[w];
    if (have_last_w_ && (!top.m_axi_wvalid || digest != last_w_digest_)) fail("W changed before its handshake");
    have_last_w_ = top.m_axi_wvalid && !top.m_axi_wready;
    last_w_digest_ = digest;
  }

  Dram &dram_;
  int instance_;
  DramKnobs knobs_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;

  std::deque<ReadBurst> reads_;
  bool r_active_ = false;
  size_t r_index_ = 0;
  int r_beat_ = 0;
  std::deque<WriteAddr> writes_;
  std::deque<WriteBeat> wbeats_;
  std::deque<BResp> bresps_;
  std::multiset<uint64_t> outstanding_lines_;
  std::set<std::string> kinds_;
  std::unordered_map<uint64_t, std::vector<uint64_t>> written_;

  bool have_last_ar_ = false, have_last_aw_ = false, have_last_w_ = false;
  uint64_t last_ar_addr_ = 0, last_aw_addr_ = 0, last_w_digest_ = 0;
  unsigned last_ar_len_ = 0, last_ar_id_ = 0, last_aw_len_ = 0, last_aw_id_ = 0;
};

}  // namespace qm
