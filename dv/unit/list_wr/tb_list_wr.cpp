// =============================================================================
// tb_list_wr.cpp : qm_list_wr testbench with DRAM model and list decoder
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "Vqm_list_wr.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Formats
// -----------------------------------------------------------------------------
static const int kTri = 0;
static const int kFrameEnd = 3;
static const int kCutEnd = 4;
static const int kPrimEnd = 5;
static const int kTriLast = 6;
static const int kGxLsb = 3;
static const int kGyLsb = 10;
static const int kMaskLsb = 17;
static const int kSeqLsb = 21;
static const int kRefLsb = 53;
static const uint64_t kBlockBytes = 128;
static const int kEntryLimit = 124;

static std::mt19937_64 rng;
static uint64_t checks = 0;
static int errors = 0;

#define CHECK(cond, ...)                     \
  do {                                       \
    ++checks;                                \
    if (!(cond)) {                           \
      if (errors < 20) {                     \
        std::printf("ERROR: " __VA_ARGS__);  \
        std::printf("\n");                   \
      }                                      \
      ++errors;                              \
    }                                        \
  } while (0)

static uint64_t urand(uint64_t lo, uint64_t hi) {
  return lo + rng() % (hi - lo + 1);
}
static bool chance(int percent) { return (int)(rng() % 100) < percent; }

template <size_t N>
static void set_bits(VlWide<N>& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) w[bit / 32] |= mask;
    else w[bit / 32] &= ~mask;
  }
}

// -----------------------------------------------------------------------------
// DRAM model: sparse bytes, in-order ports with random latency
// -----------------------------------------------------------------------------
struct Dram {
  static const uint64_t kPage = 4096;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages;
  uint8_t get(uint64_t a) const {
    auto it = pages.find(a / kPage);
    return it == pages.end() ? 0xA5 : it->second[a % kPage];
  }
  void put(uint64_t a, uint8_t v) {
    auto& page = pages[a / kPage];
    if (page.empty()) page.assign(kPage, 0xA5);
    page[a % kPage] = v;
  }
  uint32_t get32(uint64_t a) const {
    return get(a) | (get(a + 1) << 8) | (get(a + 2) << 16) | ((uint32_t)get(a + 3) << 24);
  }
  void put32(uint64_t a, uint32_t v) {
    for (int i = 0; i < 4; ++i) put(a + i, (v >> (8 * i)) & 0xFF);
  }
};

struct ReadReq {
  uint64_t addr;
  int beats;
  int beat;
  uint64_t due;
};

struct ReadPort {
  std::deque<ReadReq> q;
  int ready_pct = 80;
  int lat_lo = 10, lat_hi = 80;
  uint64_t last_due = 0;
  uint64_t reads = 0;
};

struct WriteBurst {
  uint64_t addr;
  int beats;
  int got;
  uint64_t b_due;
  bool record;
};

struct WritePort {
  std::deque<std::shared_ptr<WriteBurst>> aw;   // awaiting data
  std::deque<std::shared_ptr<WriteBurst>> bq;   // awaiting B
  int aw_pct = 80, w_pct = 80;
  int lat_lo = 10, lat_hi = 80;
  uint64_t last_due = 0;
  bool hold_b = false;
  uint64_t beats = 0;
};

// -----------------------------------------------------------------------------
// Test context
// -----------------------------------------------------------------------------
struct Cfg {
  int inst = 0;
  int insts = 1;
  uint64_t ring_addr[4], rec_base[4], bmp_base[4];
  uint32_t ring_size[4], list_wm[4];
};

struct Entry {
  uint32_t seq, ref;
};

struct Tb {
  std::unique_ptr<Vqm_list_wr> top;
  uint64_t cycle = 0;
  uint64_t reset_cycle = 0;
  bool started = false;                // a job start since the last reset
  uint64_t trace_block = 0;
  uint64_t trace_rec = 0;
  Dram dram;
  ReadPort mc, mr;
  WritePort mw;
  Cfg cfg;
  std::vector<uint32_t> ring;          // ring contents of this instance
  uint64_t ring_cons = 0;              // ring position where the epoch starts
  std::set<uint64_t> out_writes;       // 32-byte aligned addresses with writes outstanding
  std::map<uint64_t, int> out_count;
  std::map<uint64_t, int> aw_count;
  std::unordered_set<uint64_t> written_bytes;    // list block bytes written in this epoch
  std::set<uint64_t> pending_rec_reads;
  std::deque<std::vector<uint32_t>> beats;
  bool in_valid = false;
  int in_stall = 10;
  uint64_t flushed_pulses = 0;
  uint64_t done_pulses = 0, tri_ends = 0;
  uint64_t first_take = 0, last_take = 0, takes = 0;
  uint64_t rec_lo = 0, rec_hi = 0;
  uint64_t list_lo = 0, list_hi = 0;

  Tb() : top(new Vqm_list_wr) {}

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  void drive_ports() {
    // bin-walk input
    if (!in_valid && !beats.empty() && !chance(in_stall)) in_valid = true;
    top->bw_lw_valid = in_valid;
    if (in_valid) {
      for (int i = 0; i < 3; ++i) top->bw_lw_data[i] = beats.front()[i];
    }
    // control and bin read data
    drive_read(mc, top->lw_mc_ar_ready, top->lw_mc_r_valid, top->lw_mc_r_data,
               top->lw_mc_r_last);
    drive_read(mr, top->lw_mr_ar_ready, top->lw_mr_r_valid, top->lw_mr_r_data,
               top->lw_mr_r_last);
    top->lw_mc_r_resp = 0;
    top->lw_mr_r_resp = 0;
    // bin write
    top->lw_mw_aw_ready = chance(mw.aw_pct);
    top->lw_mw_w_ready = chance(mw.w_pct);
    top->lw_mw_b_valid = !mw.hold_b && !mw.bq.empty() &&
                         mw.bq.front()->got == mw.bq.front()->beats &&
                         mw.bq.front()->b_due <= cycle;
    top->lw_mw_b_resp = 0;
  }

  template <typename W>
  void drive_read(ReadPort& p, uint8_t& ar_ready, uint8_t& r_valid, W& r_data, uint8_t& r_last) {
    ar_ready = chance(p.ready_pct);
    r_valid = !p.q.empty() && p.q.front().due <= cycle;
    r_last = 0;
    if (r_valid) {
      const ReadReq& r = p.q.front();
      uint64_t a = r.addr + 32 * r.beat;
      for (int i = 0; i < 8; ++i) r_data[i] = dram.get32(a + 4 * i);
      r_last = (r.beat == r.beats - 1);
    }
  }

  void tick() {
    drive_ports();
    top->clk = 0;
    top->eval();
    // Sample handshakes, none while in reset
    bool live = top->rst_n;
    if (!live && cycle > reset_cycle + 1) {
      CHECK(!top->bw_lw_ready && !top->lw_mc_ar_valid && !top->lw_mr_ar_valid &&
                !top->lw_mw_aw_valid && !top->lw_mw_w_valid && !top->lw_ts_flushed,
            "valid or ready output asserted in reset");
    }
    // From reset to the first job start the unit has nothing to do, so it
    // requests no memory and reports no epoch
    if (!live) started = false;
    if (live && !started) {
      std::string seen;
      if (top->lw_mc_ar_valid) seen += " lw_mc_ar_valid";
      if (top->lw_mr_ar_valid) seen += " lw_mr_ar_valid";
      if (top->lw_mw_aw_valid) seen += " lw_mw_aw_valid";
      if (top->lw_mw_w_valid) seen += " lw_mw_w_valid";
      if (top->lw_ts_flushed) seen += " lw_ts_flushed";
      if (top->lw_pi_done) seen += " lw_pi_done";
      CHECK(seen.empty(), "%s asserted after reset before a job start, cycle %llu", seen.c_str(),
            (unsigned long long)cycle);
    }
    if (live && top->ax_job_start) started = true;
    bool in_fire = live && top->bw_lw_valid && top->bw_lw_ready;
    bool mc_ar = live && top->lw_mc_ar_valid && top->lw_mc_ar_ready;
    bool mc_r = live && top->lw_mc_r_valid && top->lw_mc_r_ready;
    bool mr_ar = live && top->lw_mr_ar_valid && top->lw_mr_ar_ready;
    bool mr_r = live && top->lw_mr_r_valid && top->lw_mr_r_ready;
    bool aw = live && top->lw_mw_aw_valid && top->lw_mw_aw_ready;
    bool w = live && top->lw_mw_w_valid && top->lw_mw_w_ready;
    bool b = live && top->lw_mw_b_valid;
    uint64_t mc_addr = top->lw_mc_ar_addr, mr_addr = top->lw_mr_ar_addr;
    int mc_len = top->lw_mc_ar_len, mr_len = top->lw_mr_ar_len;
    uint64_t aw_addr = top->lw_mw_aw_addr;
    int aw_len = top->lw_mw_aw_len;
    std::vector<uint8_t> wdata(32);
    uint32_t wstrb = top->lw_mw_w_strb;
    bool wlast = top->lw_mw_w_last;
    for (int i = 0; i < 32; ++i) wdata[i] = (top->lw_mw_w_data[i / 4] >> (8 * (i % 4))) & 0xFF;
    if (top->lw_ts_flushed) ++flushed_pulses;
    if (live && top->lw_pi_done) ++done_pulses;
    top->clk = 1;
    top->eval();
    ++cycle;

    if (in_fire) {
      uint32_t kind = beats.front()[0] & 7;
      if (kind == kTriLast || kind == kPrimEnd) ++tri_ends;
      if (kind == kTri || kind == kTriLast) {
        if (takes == 0) first_take = cycle;
        last_take = cycle;
        ++takes;
      }
      beats.pop_front();
      in_valid = false;
    }
    if (mc_ar) accept_read(mc, mc_addr, mc_len, false);
    if (mr_ar) accept_read(mr, mr_addr, mr_len, true);
    if (mc_r) pop_read(mc);
    if (mr_r) pop_read(mr);
    if (aw) accept_aw(aw_addr, aw_len);
    if (w) accept_w(wdata, wstrb, wlast);
    if (b) {
      const WriteBurst& wb = *mw.bq.front();
      for (int i = 0; i < wb.beats; ++i) {
        uint64_t a = wb.addr + 32 * i;
        if (--out_count[a] == 0) out_writes.erase(a);
      }
      mw.bq.pop_front();
    }
  }

  void accept_read(ReadPort& p, uint64_t addr, int len, bool record) {
    CHECK((addr & 31) == 0, "read address %llx not beat aligned", (unsigned long long)addr);
    CHECK((addr / 128) == ((addr + 32 * (len + 1) - 1) / 128), "read crosses 128 bytes");
    if (record && trace_block && addr == trace_rec) {
      std::printf("TRACE cycle %llu record read %llx\n", (unsigned long long)cycle,
                  (unsigned long long)addr);
    }
    if (record) {
      CHECK(addr >= rec_lo && addr < rec_hi, "record read outside the record array");
      CHECK(out_writes.count(addr) == 0, "record read %llx overtakes an outstanding write",
            (unsigned long long)addr);
    }
    uint64_t due = std::max(p.last_due, cycle + urand(p.lat_lo, p.lat_hi));
    p.last_due = due;
    p.q.push_back({addr, len + 1, 0, due});
    ++p.reads;
  }

  void pop_read(ReadPort& p) {
    ReadReq& r = p.q.front();
    if (++r.beat == r.beats) p.q.pop_front();
  }

  void accept_aw(uint64_t addr, int len) {
    CHECK((addr & 31) == 0, "write address not beat aligned");
    CHECK((addr / 128) == ((addr + 32 * (len + 1) - 1) / 128), "write crosses 128 bytes");
    bool record = addr >= rec_lo && addr < rec_hi;
    ++aw_count[addr];
    if (record) {
      CHECK(len == 0, "record write longer than one beat");
      CHECK(out_writes.count(addr) == 0, "record %llx written again before its B response",
            (unsigned long long)addr);
    }
    uint64_t due = std::max(mw.last_due, cycle + urand(mw.lat_lo, mw.lat_hi));
    mw.last_due = due;
    auto wb = std::make_shared<WriteBurst>(WriteBurst{addr, len + 1, 0, due, record});
    for (int i = 0; i < wb->beats; ++i) {
      out_writes.insert(addr + 32 * i);
      ++out_count[addr + 32 * i];
    }
    mw.aw.push_back(wb);
    mw.bq.push_back(wb);
    flush_w();
  }

  std::deque<std::pair<std::vector<uint8_t>, std::pair<uint32_t, bool>>> wq;

  void accept_w(const std::vector<uint8_t>& data, uint32_t strb, bool last) {
    wq.push_back({data, {strb, last}});
    ++mw.beats;
    flush_w();
  }

  // Match W beats to AW requests in order
  void flush_w() {
    while (!wq.empty() && !mw.aw.empty()) {
      WriteBurst& wb = *mw.aw.front();
      auto& beat = wq.front();
      uint64_t a = wb.addr + 32 * wb.got;
      bool list = a >= list_lo && a < list_hi;
      if (trace_block && a == trace_rec) {
        std::printf("TRACE cycle %llu record write head %x tail %x off %u count %u\n",
                    (unsigned long long)cycle, *(uint32_t*)&beat.first[0],
                    *(uint32_t*)&beat.first[4], beat.first[8], *(uint32_t*)&beat.first[20]);
      }
      if (trace_block && (a & ~127ull) == trace_block) {
        std::printf("TRACE cycle %llu write %llx strb %08x\n", (unsigned long long)cycle,
                    (unsigned long long)a, beat.second.first);
      }
      for (int i = 0; i < 32; ++i) {
        if ((beat.second.first >> i) & 1) {
          dram.put(a + i, beat.first[i]);
          if (list) {
            CHECK(written_bytes.count(a + i) == 0, "list byte %llx written twice in an epoch",
                  (unsigned long long)(a + i));
            written_bytes.insert(a + i);
          }
        }
      }
      ++wb.got;
      CHECK(beat.second.second == (wb.got == wb.beats), "WLAST on the wrong beat");
      wq.pop_front();
      if (wb.got == wb.beats) mw.aw.pop_front();
    }
  }

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  void apply_cfg() {
    top->ax_cfg_insts = cfg.insts;
    top->ax_cfg_inst = cfg.inst;
    for (int k = 0; k < 4; ++k) {
      set_bits(top->ax_cfg_ring_addr, 40 * k, 40, cfg.ring_addr[k]);
      set_bits(top->ax_cfg_rec_base, 40 * k, 40, cfg.rec_base[k]);
      set_bits(top->ax_cfg_bmp_base, 40 * k, 40, cfg.bmp_base[k]);
      set_bits(top->ax_cfg_ring_size, 32 * k, 32, cfg.ring_size[k]);
      set_bits(top->ax_cfg_list_wm, 32 * k, 32, cfg.list_wm[k]);
    }
    rec_lo = cfg.rec_base[cfg.inst];
    rec_hi = rec_lo + 32ull * 65536;
  }

  // A job with this instance's own regions; other instances get unrelated values
  void new_job(int inst, int insts, uint32_t ring_size, uint32_t wm) {
    cfg.inst = inst;
    cfg.insts = insts;
    for (int k = 0; k < 4; ++k) {
      cfg.ring_addr[k] = 0x10'0000'0000ull + 0x100'0000ull * k;
      cfg.rec_base[k] = 0x20'0000'0000ull + 0x100'0000ull * k;
      cfg.bmp_base[k] = 0x30'0000'0000ull + 0x10'0000ull * k;
      cfg.ring_size[k] = 64u << k;
      cfg.list_wm[k] = 7 + k;
    }
    cfg.ring_size[inst] = ring_size;
    cfg.list_wm[inst] = wm;
    apply_cfg();
    // Ring of distinct shuffled block numbers in a region of its own
    ring.resize(ring_size);
    uint64_t base_block = (0x40'0000'0000ull + 0x1000'0000ull * inst) / kBlockBytes;
    for (uint32_t i = 0; i < ring_size; ++i) ring[i] = (uint32_t)(base_block + 2 * i + (i & 1));
    for (uint32_t i = ring_size - 1; i > 0; --i) std::swap(ring[i], ring[urand(0, i)]);
    for (uint32_t i = 0; i < ring_size; ++i) dram.put32(cfg.ring_addr[inst] + 4 * i, ring[i]);
    list_lo = base_block * kBlockBytes;
    list_hi = list_lo + kBlockBytes * (2ull * ring_size + 2);
    ring_cons = 0;
    written_bytes.clear();
    done_pulses = tri_ends = 0;
    top->ax_job_start = 1;
    tick();
    top->ax_job_start = 0;
    for (int i = 0; i < 100; ++i) tick();
  }

  void release() {
    top->ts_bin_release = 1;
    tick();
    top->ts_bin_release = 0;
    written_bytes.clear();
    for (int i = 0; i < 100; ++i) tick();
  }

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  void push_beat(int kind, int gx, int gy, int mask, uint32_t seq, uint32_t ref) {
    VlWide<3> w;
    for (int i = 0; i < 3; ++i) w[i] = 0;
    set_bits(w, 0, 3, kind);
    set_bits(w, kGxLsb, 7, gx);
    set_bits(w, kGyLsb, 7, gy);
    set_bits(w, kMaskLsb, 4, mask);
    set_bits(w, kSeqLsb, 32, seq);
    set_bits(w, kRefLsb, 32, ref);
    beats.push_back({w[0], w[1], w[2]});
  }

  bool run_until_flushed(uint64_t limit) {
    uint64_t start = flushed_pulses;
    for (uint64_t i = 0; i < limit; ++i) {
      tick();
      if (flushed_pulses != start) {
        for (int k = 0; k < 20; ++k) tick();
        return true;
      }
    }
    return false;
  }
};

// -----------------------------------------------------------------------------
// Reference lists and checks
// -----------------------------------------------------------------------------
struct Epoch {
  std::map<int, std::vector<Entry>> lists;   // tile -> entries
  uint32_t seq = 0, ref = 0;
  bool any = false;
};

// Triangles over a tile box, a random subset of its tiles, in 2x2 groups.
// The last group carries the primitive end when it lists a tile.
static void emit_triangle(Tb& tb, Epoch& ep, int tx0, int ty0, int tx1, int ty1, int keep_pct) {
  uint32_t step = chance(10) ? (uint32_t)urand(128, 1u << 22) : (uint32_t)urand(1, 3);
  ep.seq = ep.any ? ep.seq + step : (uint32_t)urand(0, 5);
  ep.ref += chance(10) ? (uint32_t)urand(1000, 1u << 21) : (uint32_t)urand(0, 2);
  ep.any = true;
  for (int gy = ty0 >> 1; gy <= ty1 >> 1; ++gy) {
    for (int gx = tx0 >> 1; gx <= tx1 >> 1; ++gx) {
      int mask = 0;
      for (int b = 0; b < 4; ++b) {
        int tx = 2 * gx + (b & 1), ty = 2 * gy + (b >> 1);
        if (tx < tx0 || tx > tx1 || ty < ty0 || ty > ty1) continue;
        if (!chance(keep_pct)) continue;
        mask |= 1 << b;
        ep.lists[256 * ty + tx].push_back({ep.seq, ep.ref});
      }
      bool last = gy == ty1 >> 1 && gx == tx1 >> 1;
      if (mask) tb.push_beat(last ? kTriLast : kTri, gx, gy, mask, ep.seq, ep.ref);
      else if (last) tb.push_beat(kPrimEnd, 0, 0, 0, ep.seq, ep.ref);
    }
  }
}

// A single-tile triangle with given steps, so its entry length is known
static void emit_step(Tb& tb, Epoch& ep, int tx, int ty, uint32_t seq_step, uint32_t ref_step) {
  ep.seq = ep.any ? ep.seq + seq_step : 0;
  ep.ref += ref_step;
  ep.any = true;
  ep.lists[256 * ty + tx].push_back({ep.seq, ep.ref});
  tb.push_beat(kTri, tx >> 1, ty >> 1, 1 << (2 * (ty & 1) + (tx & 1)), ep.seq, ep.ref);
  tb.push_beat(kPrimEnd, 0, 0, 0, ep.seq, ep.ref);
}

static bool read_varint(const Tb& tb, uint64_t& addr, uint64_t block_end, uint32_t& value) {
  uint64_t v = 0;
  for (int i = 0; i < 5; ++i) {
    if (addr >= block_end) return false;
    CHECK(tb.written_bytes.count(addr) != 0, "list byte %llx read but not written this epoch",
          (unsigned long long)addr);
    uint8_t byte = tb.dram.get(addr++);
    v |= (uint64_t)(byte & 0x7F) << (7 * i);
    if (!(byte & 0x80)) {
      value = (uint32_t)v;
      return true;
    }
  }
  return false;
}

// Decode every list of the epoch from DRAM and compare; returns blocks used
static std::set<uint32_t> check_epoch(Tb& tb, const Epoch& ep, const char* name) {
  std::set<uint32_t> blocks;
  uint64_t rec_base = tb.cfg.rec_base[tb.cfg.inst];
  for (const auto& kv : ep.lists) {
    int t = kv.first;
    const std::vector<Entry>& exp = kv.second;
    uint64_t r = rec_base + 32ull * t;
    uint32_t head = tb.dram.get32(r), tail = tb.dram.get32(r + 4);
    uint32_t off = tb.dram.get32(r + 8);
    uint32_t last_seq = tb.dram.get32(r + 12), last_ref = tb.dram.get32(r + 16);
    uint32_t count = tb.dram.get32(r + 20);
    CHECK(off >= 1 && off <= 124, "%s tile %d record offset %u", name, t, off);
    CHECK(count == exp.size(), "%s tile %d count %u expected %zu", name, t, count, exp.size());
    CHECK(last_seq == exp.back().seq && last_ref == exp.back().ref,
          "%s tile %d last entry %u/%u expected %u/%u", name, t, last_seq, last_ref,
          exp.back().seq, exp.back().ref);
    CHECK(tb.dram.get32(r + 24) == 0 && tb.dram.get32(r + 28) == 0 &&
              (tb.dram.get32(r + 8) >> 16) == 0,
          "%s tile %d record reserved bytes not zero", name, t);
    // Walk the chain
    uint32_t block = head, pos = 0, prev_seq = 0xFFFFFFFFu, prev_ref = 0;
    size_t n = 0;
    bool ok = true;
    CHECK(blocks.count(block) == 0, "%s tile %d head block %x used twice", name, t, block);
    blocks.insert(block);
    std::set<uint32_t> own{block};
    while (ok) {
      if (block == tail && pos == off) break;
      uint64_t base = (uint64_t)block * kBlockBytes;
      if (pos >= (uint32_t)kEntryLimit || tb.dram.get(base + pos) == 0) {
        CHECK(block != tail, "%s tile %d list runs past its tail block", name, t);
        for (uint32_t p = pos; p < 128; ++p) {
          CHECK(tb.written_bytes.count(base + p) != 0, "%s tile %d block byte %u not written", name,
                t, p);
        }
        for (uint32_t p = pos; p < (uint32_t)kEntryLimit; ++p) {
          CHECK(tb.dram.get(base + p) == 0, "%s tile %d block fill byte %u not zero", name, t, p);
        }
        if (block == tail) break;
        block = tb.dram.get32(base + 124);
        pos = 0;
        CHECK(own.count(block) == 0 && blocks.count(block) == 0,
              "%s tile %d block %x used twice", name, t, block);
        own.insert(block);
        blocks.insert(block);
        continue;
      }
      uint64_t a = base + pos;
      uint32_t ds = 0, dr = 0;
      ok = read_varint(tb, a, base + kEntryLimit, ds) && read_varint(tb, a, base + kEntryLimit, dr);
      CHECK(ok, "%s tile %d entry straddles its block", name, t);
      if (!ok) break;
      pos = (uint32_t)(a - base);
      prev_seq += ds;
      prev_ref += dr;
      CHECK(n < exp.size() && exp[n].seq == prev_seq && exp[n].ref == prev_ref,
            "%s tile %d entry %zu got %u/%u expected %u/%u", name, t, n, prev_seq, prev_ref,
            n < exp.size() ? exp[n].seq : 0, n < exp.size() ? exp[n].ref : 0);
      ++n;
      if (n > exp.size() + 2) break;
    }
    CHECK(n == exp.size(), "%s tile %d decoded %zu entries expected %zu", name, t, n, exp.size());
  }
  return blocks;
}

// Blocks of an epoch must be exactly the next ring entries after the last epoch
static void check_blocks(Tb& tb, const std::set<uint32_t>& blocks, const char* name) {
  size_t n = blocks.size();
  std::set<uint32_t> expect;
  for (size_t i = 0; i < n; ++i) expect.insert(tb.ring[(tb.ring_cons + i) % tb.ring.size()]);
  CHECK(expect == blocks, "%s blocks are not the next %zu ring entries", name, n);
  tb.ring_cons += n;
}

// Touched bitmap in owner order, for 1, 2 or 4 instances
static void check_bitmap(Tb& tb, const std::set<int>& touched, const char* name) {
  uint64_t base = tb.cfg.bmp_base[tb.cfg.inst];
  int n = tb.cfg.insts;
  std::vector<uint8_t> exp(8192, 0);
  for (int t : touched) {
    int tx = t & 255, ty = t >> 8;
    int owner, order;
    if (n == 4) {
      owner = (tx & 1) + 2 * (ty & 1);
      order = 128 * (ty >> 1) + (tx >> 1);
    } else if (n == 2) {
      owner = (tx + ty) & 1;
      order = 128 * ty + tx / 2;
    } else {
      owner = 0;
      order = 256 * ty + tx;
    }
    int byte = owner * 8192 / n + order / 8;
    exp[byte] |= 1 << (order % 8);
  }
  int bad = 0;
  for (int i = 0; i < 8192; ++i) {
    if (tb.dram.get(base + i) != exp[i]) ++bad;
  }
  CHECK(bad == 0, "%s bitmap differs in %d bytes (insts %d)", name, bad, n);
}

static void finish_epoch(Tb& tb, Epoch& ep, const char* name, int end_kind) {
  tb.push_beat(end_kind, 0, 0, 0, 0, 0);
  bool done = tb.run_until_flushed(3000000);
  CHECK(done, "%s no flushed pulse", name);
  CHECK(tb.mw.bq.empty(), "%s flushed with writes outstanding", name);
  std::set<uint32_t> blocks = check_epoch(tb, ep, name);
  check_blocks(tb, blocks, name);
  std::set<int> touched;
  for (auto& kv : ep.lists) touched.insert(kv.first);
  check_bitmap(tb, touched, name);
  uint32_t free_now = tb.cfg.ring_size[tb.cfg.inst] - (uint32_t)blocks.size();
  CHECK(tb.top->lw_ts_stop_req == (free_now < tb.cfg.list_wm[tb.cfg.inst]),
        "%s stop request %d with %u free", name, tb.top->lw_ts_stop_req, free_now);

  // Room with no entry in a bank, one end event per triangle
  int64_t room = (int64_t)free_now - (int64_t)tb.cfg.list_wm[tb.cfg.inst];
  int64_t got = (int64_t)((uint64_t)tb.top->lw_pi_room << 28) >> 28;
  CHECK(got == room, "%s list room %lld, expected %lld", name, (long long)got, (long long)room);
  CHECK(tb.done_pulses == tb.tri_ends, "%s %llu triangle end events for %llu triangles", name,
        (unsigned long long)tb.done_pulses, (unsigned long long)tb.tri_ends);
  std::printf("%s: %zu tiles, %zu blocks, %llu record reads, cycle %llu\n", name,
              ep.lists.size(), blocks.size(), (unsigned long long)tb.mr.reads,
              (unsigned long long)tb.cycle);
}

// -----------------------------------------------------------------------------
// Scenarios
// -----------------------------------------------------------------------------
static void random_epoch(Tb& tb, const char* name, int tris, int w, int h, int max_box,
                         int end_kind) {
  Epoch ep;
  for (int i = 0; i < tris; ++i) {
    int bw = (int)urand(1, max_box), bh = (int)urand(1, max_box);
    int tx0 = (int)urand(0, w - 1), ty0 = (int)urand(0, h - 1);
    int tx1 = std::min(w - 1, tx0 + bw - 1), ty1 = std::min(h - 1, ty0 + bh - 1);
    emit_triangle(tb, ep, tx0, ty0, tx1, ty1, 80);
    // mesh runs on one tile
    if (chance(30)) {
      int runs = (int)urand(1, 30);
      for (int k = 0; k < runs; ++k) emit_triangle(tb, ep, tx0, ty0, tx0, ty0, 100);
    }
  }
  finish_epoch(tb, ep, name, end_kind);
}

// Evict one tile and touch it again while its record write waits for B.
// The sequence follows the bank's replacement order: lines fill from 0, and
// a victim is the lowest line not used since the last time all were used.
static void remiss_epoch(Tb& tb) {
  Epoch ep;
  auto other = [&](int i, int row) {
    int tx = 10 + 2 * (i % 20), ty = row + 2 * (i / 20);
    emit_triangle(tb, ep, tx, ty, tx, ty, 100);
  };
  // 62 two-byte entries fill the first block to byte 124, so the entry after
  // the re-miss closes a block that is not cached
  for (int i = 0; i < 62; ++i) emit_step(tb, ep, 4, 4, 1, 0);
  for (int i = 0; i < 2000; ++i) tb.tick();
  uint64_t rec_addr = tb.cfg.rec_base[tb.cfg.inst] + 32ull * (256 * 4 + 4);
  tb.mw.hold_b = true;

  // 32 other tiles of the same parity push tile (4,4) out of its bank
  for (int i = 0; i < 32; ++i) other(i, 20);
  for (int i = 0; i < 3000; ++i) tb.tick();
  uint64_t reads_before = tb.mr.reads;
  bool rec_out = tb.out_writes.count(rec_addr) != 0;
  emit_triangle(tb, ep, 4, 4, 4, 4, 100);
  emit_triangle(tb, ep, 4, 4, 4, 4, 100);
  for (int i = 0; i < 3000; ++i) tb.tick();
  CHECK(rec_out, "re-miss setup: record write of the evicted tile not outstanding");
  CHECK(tb.mr.reads == reads_before, "re-miss with the record write outstanding read DRAM");

  // Evict it again while its first record write still waits for B
  for (int i = 1; i < 31; ++i) other(i, 20);
  other(0, 40);
  other(1, 40);
  for (int i = 0; i < 3000; ++i) tb.tick();
  uint64_t rec_writes = tb.aw_count[rec_addr];
  tb.mw.hold_b = false;
  for (int i = 0; i < 3000; ++i) tb.tick();
  CHECK(tb.aw_count[rec_addr] > rec_writes, "second eviction of the tile wrote no record");

  // A re-miss after the B response reads the record
  for (int i = 0; i < 80; ++i) other(i, 50);
  for (int i = 0; i < 3000; ++i) tb.tick();
  reads_before = tb.mr.reads;
  emit_triangle(tb, ep, 4, 4, 4, 4, 100);
  for (int i = 0; i < 3000; ++i) tb.tick();
  CHECK(tb.mr.reads == reads_before + 1, "re-miss after the B response did not read the record");
  finish_epoch(tb, ep, "remiss", kCutEnd);
}

// One triangle over a whole target of w x h tiles, walked in 2x2 groups
static void full_target(Tb& tb, const char* name, int w, int h, int repeats) {
  Epoch ep;
  tb.in_stall = 0;
  tb.takes = 0;
  for (int i = 0; i < repeats; ++i) emit_triangle(tb, ep, 0, 0, w - 1, h - 1, 100);
  finish_epoch(tb, ep, name, kFrameEnd);
  uint64_t groups = tb.takes;
  double clocks = (double)(tb.last_take - tb.first_take + 1);
  std::printf("RATE %s: %d tiles in %llu groups over %.0f clocks, %.2f tiles per clock\n", name,
              w * h * repeats, (unsigned long long)groups, clocks, (w * h * repeats) / clocks);
  tb.in_stall = 10;
}

// Single-tile triangles: mesh order (runs per tile, tiles in row order) or
// scattered over a target larger than the tail cache
static void stream_rate(Tb& tb, const char* name, bool mesh, int tris) {
  Epoch ep;
  tb.in_stall = 0;
  tb.takes = 0;
  int tx = 0, ty = 0;
  for (int i = 0; i < tris; ++i) {
    if (mesh) {
      if (i % 8 == 0 && i) {
        tx = (tx + 1) % 64;
        if (tx == 0) ty = (ty + 1) % 64;
      }
    } else {
      tx = (int)urand(0, 255);
      ty = (int)urand(0, 255);
    }
    emit_triangle(tb, ep, tx, ty, tx, ty, 100);
  }
  finish_epoch(tb, ep, name, kCutEnd);
  double clocks = (double)(tb.last_take - tb.first_take + 1);
  std::printf("RATE %s: %d single-tile triangles over %.0f clocks, %.2f triangles per clock\n",
              name, tris, clocks, tris / clocks);
  tb.in_stall = 10;
}

// Cycles with no input and no job, in which every output stays quiet
static void idle(Tb& tb, int cycles) {
  for (int i = 0; i < cycles; ++i) tb.tick();
}

static void reset_dut(Tb& tb, int cycles) {
  tb.reset_cycle = tb.cycle;
  tb.top->rst_n = 0;
  tb.top->clk = 0;
  tb.top->eval();
  for (int i = 0; i < cycles; ++i) tb.tick();
  tb.mc.q.clear();
  tb.mr.q.clear();
  tb.mw.aw.clear();
  tb.mw.bq.clear();
  tb.wq.clear();
  tb.out_writes.clear();
  tb.out_count.clear();
  tb.beats.clear();
  tb.in_valid = false;
  tb.top->rst_n = 1;
  tb.tick();
}

// 300 small triangles of a job, reset 800 cycles after they are queued, with
// the AW and W ready rates at write_pct until the reset
static void reset_in_traffic(Tb& tb, int write_pct) {
  tb.new_job(0, 1, 2048, 64);
  Epoch ep;
  const int aw_pct = tb.mw.aw_pct, w_pct = tb.mw.w_pct;
  tb.mw.aw_pct = write_pct;
  tb.mw.w_pct = write_pct;
  for (int i = 0; i < 300; ++i) {
    int tx = (int)urand(0, 80), ty = (int)urand(0, 80);
    emit_triangle(tb, ep, tx, ty, tx + 2, ty + 2, 100);
  }
  for (int i = 0; i < 800; ++i) tb.tick();
  tb.mw.aw_pct = aw_pct;
  tb.mw.w_pct = w_pct;
  reset_dut(tb, 3);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  rng.seed(seed);
  Tb tb;
  if (const char* tr = std::getenv("TRACE_BLOCK")) tb.trace_block = std::strtoull(tr, nullptr, 16);
  if (const char* tr = std::getenv("TRACE_REC")) tb.trace_rec = std::strtoull(tr, nullptr, 16);
  tb.top->ax_abort = 0;
  tb.top->ax_job_start = 0;
  tb.top->ts_bin_release = 0;
  tb.top->ts_job_done = 0;
  reset_dut(tb, 5);
  idle(tb, 64);

  // Random epochs, one instance, release and a second epoch
  tb.new_job(0, 1, 4096, 100);
  random_epoch(tb, "epoch1", 400, 40, 30, 3, kCutEnd);
  tb.release();
  random_epoch(tb, "epoch2", 400, 40, 30, 3, kFrameEnd);

  // Ended instance: FRAME_END again after a release writes an empty bitmap
  tb.release();
  {
    Epoch empty;
    finish_epoch(tb, empty, "empty", kFrameEnd);
  }

  // Bitmap layout with two and four instances, this instance not 0
  tb.new_job(1, 2, 4096, 16);
  random_epoch(tb, "insts2", 300, 256, 256, 2, kFrameEnd);
  tb.new_job(2, 4, 4096, 5000);
  random_epoch(tb, "insts4", 300, 256, 256, 2, kFrameEnd);

  // Re-miss while the record write is outstanding, and after it
  tb.new_job(3, 4, 2048, 64);
  remiss_epoch(tb);

  // Heavy eviction with write backpressure and long latency
  tb.new_job(0, 1, 8192, 64);
  tb.mw.aw_pct = 60;
  tb.mw.w_pct = 60;
  tb.mw.lat_hi = 200;
  random_epoch(tb, "scatter", 1500, 128, 128, 2, kCutEnd);
  tb.mw.aw_pct = 80;
  tb.mw.w_pct = 80;
  tb.mw.lat_hi = 80;

  // Append rate with 20% write backpressure and up to 200 cycles of latency
  tb.mw.lat_hi = 200;
  tb.new_job(0, 1, 1 << 14, 64);
  stream_rate(tb, "mesh", true, 8000);
  tb.release();
  stream_rate(tb, "scattered", false, 8000);

  // Full-target triangles: one that fits the tail cache, one of 8192 x 8192
  tb.new_job(0, 1, 1 << 17, 64);
  full_target(tb, "full-16x8", 16, 8, 1);
  tb.release();
  full_target(tb, "full-16x8-x8", 16, 8, 8);
  tb.release();
  full_target(tb, "full-256x256", 256, 256, 1);
  tb.mw.lat_hi = 80;

  // Out of blocks, abort, and a clean job after it
  tb.new_job(0, 1, 64, 8);
  {
    Epoch ep;
    for (int i = 0; i < 200; ++i) {
      int tx = (int)urand(0, 60), ty = (int)urand(0, 60);
      emit_triangle(tb, ep, tx, ty, tx + 3, ty + 3, 100);
    }
    bool oom = false;
    for (int i = 0; i < 200000 && !oom; ++i) {
      tb.tick();
      oom = tb.top->lw_ts_oom;
    }
    CHECK(oom, "ring of 64 blocks did not run out");
    tb.top->ax_abort = 1;
    bool idle = false;
    for (int i = 0; i < 20000 && !idle; ++i) {
      tb.tick();
      idle = tb.top->lw_idle && tb.beats.empty();
    }
    CHECK(idle, "no idle after abort");
    CHECK(tb.mw.bq.empty() && tb.mr.q.empty() && tb.mc.q.empty(),
          "idle with transactions outstanding");
    tb.top->ax_abort = 0;
    tb.tick();
  }
  tb.new_job(0, 4, 2048, 64);
  random_epoch(tb, "after-abort", 200, 64, 64, 3, kFrameEnd);

  // Abort in the middle of a flush with write responses held back
  tb.new_job(0, 1, 2048, 64);
  {
    Epoch ep;
    for (int i = 0; i < 150; ++i) {
      int tx = (int)urand(0, 60), ty = (int)urand(0, 60);
      emit_triangle(tb, ep, tx, ty, tx + 1, ty + 1, 100);
    }
    tb.push_beat(kFrameEnd, 0, 0, 0, 0, 0);
    uint64_t flushes = tb.flushed_pulses;
    for (int i = 0; i < 1500; ++i) tb.tick();
    tb.mw.hold_b = true;
    for (int i = 0; i < (int)urand(50, 400); ++i) tb.tick();
    tb.top->ax_abort = 1;
    for (int i = 0; i < 500; ++i) tb.tick();
    CHECK(!tb.top->lw_idle, "idle while write responses are held");
    tb.mw.hold_b = false;
    bool idle = false;
    for (int i = 0; i < 20000 && !idle; ++i) {
      tb.tick();
      idle = tb.top->lw_idle;
    }
    CHECK(idle, "no idle after abort in a flush");
    CHECK(tb.flushed_pulses == flushes && tb.beats.empty(),
          "abort scenario did not hit the flush");
    CHECK(tb.mw.bq.empty() && tb.mw.aw.empty() && tb.wq.empty(),
          "idle with writes outstanding or unmatched");
    tb.top->ax_abort = 0;
    tb.tick();
  }
  tb.new_job(0, 1, 2048, 64);
  random_epoch(tb, "after-flush-abort", 200, 64, 64, 3, kCutEnd);

  // Reset in mid-traffic, then a job from the first cycle after reset
  reset_in_traffic(tb, 80);
  tb.new_job(0, 2, 2048, 64);
  random_epoch(tb, "after-reset", 200, 64, 64, 3, kCutEnd);

  // Reset in mid-traffic with write backpressure, so that ops wait in the
  // banks, then 64 quiet cycles before the next job
  reset_in_traffic(tb, 30);
  idle(tb, 64);
  tb.new_job(0, 1, 2048, 64);
  random_epoch(tb, "after-reset-idle", 200, 64, 64, 3, kCutEnd);

  tb.top->final();
  if (errors) {
    std::printf("FAIL qm_list_wr: %d errors in %llu checks\n", errors, (unsigned long long)checks);
    return 1;
  }
  std::printf("PASS qm_list_wr: %llu checks\n", (unsigned long long)checks);
  return 0;
}
