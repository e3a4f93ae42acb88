// =============================================================================
// qm_fetch_order.h : render-fetch read order on the AR channel
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "qm_axi_dram.h"
#include "qm_directed.h"
#include "qm_ref.h"
#include "qm_scene_gen.h"
#include "qm_tb_bits.h"

namespace qm {

// -----------------------------------------------------------------------------
// Scene
// -----------------------------------------------------------------------------
// Tiles (0, 0) and (1, 0) hold 300 small triangles each with no shared
// vertex, three to a primitive block, so 200 blocks. Every other tile of the
// 640 x 256 target holds one triangle.
inline Job fetch_order_scene(uint64_t seed) {
  constexpr int kWidth = 640, kHeight = 256, kHeavy = 300;
  std::mt19937_64 rng(seed ^ 0xf0f0);
  Job job;
  job.desc.width = kWidth;
  job.desc.height = kHeight;
  job.desc.format = kFormatRgba8;
  job.desc.insts = 1;
  job.desc.flags = kFlagStoreColor;
  job.desc.clear = 0x40302010ull;
  job.desc.window = 64;
  job.shader.seed = seed;
  job.states.push_back(StateEntry());
  job.desc.st_count = 1;

  uint32_t seq = 1;
  auto small = [&](int tx, int ty) {
    InputBeat t;
    t.seq = seq++;
    int32_t cx = 8192 * tx + 1024 + (int32_t)(rng() % 6144), cy = 8192 * ty + 1024 + (int32_t)(rng() % 6144);
    for (Vertex &v : t.v) v = gen_vertex(rng, cx + (int32_t)(rng() % 1537) - 768, cy + (int32_t)(rng() % 1537) - 768);
    job.stream[0].push_back(t);
  };
  for (int tx = 0; tx < 2; tx++)
    for (int n = 0; n < kHeavy; n++) small(tx, 0);
  for (int ty = 0; ty < kHeight / 32; ty++)
    for (int tx = 0; tx < kWidth / 32; tx++)
      if (ty || tx >= 2) small(tx, ty);
  end_streams(job, seq);
  return job;
}

// Every tile of a one-instance target holds one to three small triangles of
// its own, in the order the tiles are rendered, so each primitive block
// serves a run of neighbouring tiles. Nothing is loaded or stored, so the
// back end keeps up with a slow fetch and the pending queue stays short.
inline Job fetch_order_even_scene(uint64_t seed, int width, int height) {
  std::mt19937_64 rng(seed ^ 0x0e0e);
  Job job;
  job.desc.width = (uint16_t)width;
  job.desc.height = (uint16_t)height;
  job.desc.format = kFormatRgba8;
  job.desc.insts = 1;
  job.desc.flags = 0;
  job.desc.window = 64;
  job.shader.seed = seed;
  job.states.push_back(StateEntry());
  job.desc.st_count = 1;

  uint32_t seq = 1;
  for (int ty = 0; ty < height / 32; ty++)
    for (int tx = 0; tx < width / 32; tx++) {
      int count = 1 + (int)(rng() % 3);
      for (int n = 0; n < count; n++) {
        int32_t size = 4 + (int32_t)(rng() % 5);
        int32_t x = 32 * tx + 2 + (int32_t)(rng() % (uint64_t)(28 - size));
        int32_t y = 32 * ty + 2 + (int32_t)(rng() % (uint64_t)(28 - size));
        InputBeat t;
        t.seq = seq++;
        t.v[0] = gen_vertex(rng, 256 * x, 256 * y);
        t.v[1] = gen_vertex(rng, 256 * (x + size), 256 * y);
        t.v[2] = gen_vertex(rng, 256 * x, 256 * (y + size));
        job.stream[0].push_back(t);
      }
    }
  end_streams(job, seq);
  return job;
}

// -----------------------------------------------------------------------------
// Read order probe
// -----------------------------------------------------------------------------
// Reads of ID 1 are classed by address, and each record's list is decoded
// from memory when the record returns, which gives the merge order. The
// cache requests its misses in that order, so only the first primitive block
// not yet read can be requested. It is due once the list blocks of the tiles
// before it and of its own tile up to the one naming it have returned, the
// block before it has been read, and the quads dispatched show room for it
// in the pending queue and the cache. Any other render-fetch AR chosen while
// a block has been due for more than kSlack cycles is an error.
class FetchOrderProbe {
 public:
  // Covers the decode, merge and cache lookup between the last event that
  // makes a block due and its request, and the arbiter to AR. The worst age
  // seen at a record or list AR on the clean RTL is printed beside it.
  static constexpr uint64_t kSlack = 40;

  // Room ahead of the dispatch port. The pending queue holds 128 items,
  // triangles and a tile start and end per tile, and only its triangles pin
  // cache entries, at most one of the 64 each. A triangle taken by the
  // raster but not yet at the quad port still counts, so both bounds keep a
  // margin.
  static constexpr uint64_t kRoomItems  = 112;
  static constexpr uint64_t kRoomBlocks = 56;
  static constexpr unsigned kFetchId = 1;
  static constexpr uint64_t kTags = 64;

  enum Kind { kRecord, kList, kPrim, kBitmap, kOther, kKinds };

  std::vector<std::string> errors;
  uint64_t ars[kKinds]     = {};
  uint64_t ars_judged[kKinds] = {};   // issued while a block was due
  uint64_t records_checked = 0;
  uint64_t ars_late        = 0;       // issued with a block due beyond the slack
  uint64_t worst_age       = 0;       // due block at any record or list AR
  uint64_t worst_cycle     = 0;
  uint64_t heads_due       = 0;       // blocks that became due in merge order
  uint64_t heads_total     = 0;       // blocks in merge order, every phase
  uint64_t head_wait       = 0;       // longest from due to the block's AR
  uint64_t named_age       = 0;       // oldest block named by a returned list block
  uint64_t named_cycle     = 0;
  uint64_t blocks_named    = 0;       // primitive blocks named by a returned list block
  uint64_t phases          = 0;

  static const char *kind_name(int kind) {
    static const char *const names[kKinds] = {"record", "list block", "primitive block", "bitmap", "other"};
    return names[kind];
  }

  template <class Top>
  void sample(const Top &top, int instance, uint64_t cycle, const Dram &dram, uint64_t desc_addr) {
    if (instance != 0 || !top.rst_n) return;
    if (top.m_quad_tvalid && top.m_quad_tready) {
      auto it = position_.find((uint32_t)wide_get(top.m_quad_tdata, 8, 32));
      if (it != position_.end() && it->second.item + 1 > dispatched_.item) {
        dispatched_ = {it->second.item + 1, it->second.block};
        advance(cycle);
      }
    }
    // A request is held on the port until it is taken, so the arbiter chose
    // an AR no earlier than the first cycle of the AR before it, and not
    // while all 64 tags were in use
    bool fetch_id = (top.m_axi_arid & 7) == kFetchId;
    bool shown = top.m_axi_arvalid && fetch_id && !ar_held_;
    bool ar = top.m_axi_arvalid && top.m_axi_arready && fetch_id;
    bool r = top.m_axi_rvalid && top.m_axi_rready && (top.m_axi_rid & 7) == kFetchId;
    ar_held_ = top.m_axi_arvalid && !top.m_axi_arready;
    if ((shown || r) && !have_desc_) load_layout(dram, desc_addr);

    // R bursts in AR order, ID 1 only
    if (r && top.m_axi_rlast) {
      if (reads_shown_ - reads_ended_ >= kTags) chosen_after_ = cycle;
      reads_ended_++;
      if (reads_.empty()) {
        note(cycle, "R beat with RLAST and no render-fetch read outstanding");
      } else {
        Read done = reads_.front();
        reads_.pop_front();
        if (done.kind == kRecord) decode_record(dram, done.addr, cycle);
        if (done.kind == kList) list_returned(done.addr, cycle);
      }
    }
    uint64_t addr = (uint64_t)top.m_axi_araddr;
    if (ar) {
      Kind kind = classify(addr);
      ars[kind]++;
      reads_.push_back({addr, kind});
    }
    if (!shown) return;
    Kind kind = classify(addr);
    uint64_t chosen_after = chosen_after_;
    chosen_after_ = cycle;
    reads_shown_++;

    // A bitmap read after other reads starts a render phase
    if (kind == kBitmap && fetched_since_bitmap_) {
      heads_total += order_.size();
      due_.clear();
      read_blocks_.clear();
      names_.clear();
      order_.clear();
      tiles_.clear();
      tiles_ready_ = 0;
      returned_.clear();
      position_.clear();
      items_ = 0;
      dispatched_ = {0, 0};
      next_ = 0;
      head_due_ = 0;
      phases++;
    }
    if (kind == kBitmap && !phases) phases = 1;
    fetched_since_bitmap_ = kind != kBitmap;

    if (kind == kPrim) {
      uint64_t block = addr & ~127ull;
      if (head_due_ && next_ < order_.size() && order_[next_].block == block)
        head_wait = std::max(head_wait, cycle - head_due_);
      read_blocks_.insert(block);
      due_.erase(block);
      advance(cycle);
      return;
    }

    // Every source below the primitive blocks
    records_checked += kind == kRecord;
    if (kind == kRecord) {
      uint64_t oldest = cycle;
      for (const auto &d : due_) oldest = std::min(oldest, d.second);
      if (cycle - oldest > named_age) {
        named_age = cycle - oldest;
        named_cycle = cycle;
      }
    }
    if (!head_due_ || head_due_ > chosen_after) return;
    uint64_t age = chosen_after - head_due_;
    ars_judged[kind]++;
    if (age > worst_age) {
      worst_age = age;
      worst_cycle = cycle;
    }
    if (age > kSlack) {
      ars_late++;
      note(cycle, std::string(kind_name(kind)) + " AR 0x" + hex(addr) + " chosen while primitive block 0x" +
                      hex(order_[next_].block) + " had been due for " + std::to_string(age) + " cycles");
    }
  }

  uint64_t blocks_seen() const { return heads_total + order_.size(); }

  void print() const {
    std::printf("render-fetch ARs:");
    for (int k = 0; k < kKinds; k++) std::printf(" %s %llu,", kind_name(k), (unsigned long long)ars[k]);
    std::printf(" render phases %llu\n", (unsigned long long)phases);
    std::printf("fetch order: %llu of %llu primitive blocks in merge order made due, read at most %llu cycles "
                "after\n",
                (unsigned long long)heads_due, (unsigned long long)blocks_seen(), (unsigned long long)head_wait);
    std::printf("fetch order: %llu record and %llu list block ARs chosen while a block was due, the block at most "
                "%llu cycles old (cycle %llu), slack %llu, %llu ARs beyond it\n",
                (unsigned long long)ars_judged[kRecord], (unsigned long long)ars_judged[kList],
                (unsigned long long)worst_age, (unsigned long long)worst_cycle, (unsigned long long)kSlack,
                (unsigned long long)ars_late);
    std::printf("fetch order: any of %llu blocks named by a returned list block at a record AR at most %llu "
                "cycles old (cycle %llu), not checked\n",
                (unsigned long long)blocks_named, (unsigned long long)named_age, (unsigned long long)named_cycle);
  }

 private:
  struct Read {
    uint64_t addr;
    Kind kind;
  };
  struct Layout {
    uint64_t rec_base = 0, prim_base = 0, prim_end = 0, bmp_base = 0;
  };

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "%llx", (unsigned long long)value);
    return text;
  }

  void note(uint64_t cycle, const std::string &what) {
    if (errors.size() < 20) errors.push_back("cycle " + std::to_string(cycle) + ": " + what);
  }

  void load_layout(const Dram &dram, uint64_t desc_addr) {
    uint8_t bytes[kDescBytes];
    dram.read(desc_addr, bytes, kDescBytes);
    JobDesc desc = JobDesc::decode(bytes);
    binners_ = std::max<int>(1, std::min<int>(desc.insts, kMaxInstances));
    for (int b = 0; b < binners_; b++) {
      const InstanceDesc &inst = desc.inst[b];
      layout_[b] = {inst.rec_base, inst.prim_base, inst.prim_base + 128ull * inst.prim_blocks, inst.bmp_base};
      for (uint32_t k = 0; k < inst.ring_size; k++) {
        uint8_t word[4];
        dram.read(inst.ring_addr + 4ull * k, word, 4);
        ring_blocks_.insert((uint64_t)(word[0] | word[1] << 8 | word[2] << 16 | (uint32_t)word[3] << 24) << 7);
      }
    }
    have_desc_ = true;
  }

  Kind classify(uint64_t addr) const {
    for (int b = 0; b < binners_; b++) {
      const Layout &l = layout_[b];
      if (addr >= l.rec_base && addr < l.rec_base + (2u << 20)) return kRecord;
      if (addr >= l.prim_base && addr < l.prim_end) return kPrim;
      if (addr >= l.bmp_base && addr < l.bmp_base + 8192) return kBitmap;
    }
    return ring_blocks_.count(addr & ~127ull) ? kList : kOther;
  }

  // The record's list, from memory, gives the list blocks of the tile and
  // the primitive blocks each of them names
  void decode_record(const Dram &dram, uint64_t addr, uint64_t cycle) {
    int binner = 0;
    for (int b = 0; b < binners_; b++)
      if (addr >= layout_[b].rec_base && addr < layout_[b].rec_base + (2u << 20)) binner = b;
    uint8_t rec[32];
    dram.read(addr & ~31ull, rec, 32);
    auto u32 = [](const uint8_t *p) { return (uint32_t)(p[0] | p[1] << 8 | p[2] << 16 | (uint32_t)p[3] << 24); };
    uint64_t block = u32(rec), tail = u32(rec + 4);
    uint32_t offset = (uint32_t)(rec[8] | rec[9] << 8);
    uint64_t ref = 0;
    int64_t seq = -1;
    size_t tile = tiles_.size();
    tiles_.emplace_back();
    items_++;
    for (int hops = 0; hops < 65536; hops++) {
      uint8_t data[128];
      dram.read(block << 7, data, 128);
      tiles_.back().push_back(block << 7);
      bool last = block == tail;
      uint32_t end = last ? std::min<uint32_t>(offset, 124) : 124;
      std::set<uint64_t> &named = names_[block << 7];
      for (uint32_t pos = 0; pos < end && (last || data[pos]);) {
        uint64_t fields[2] = {};
        for (uint64_t &field : fields)
          for (int shift = 0; pos < 128; shift += 7) {
            uint8_t byte = data[pos++];
            field |= (uint64_t)(byte & 127) << shift;
            if (!(byte & 128)) break;
          }
        ref += fields[1];
        uint64_t prim = layout_[binner].prim_base + 128 * (ref >> 3);
        named.insert(prim);
        seq += (int64_t)fields[0];
        if (order_.empty() || order_.back().block != prim) order_.push_back({prim, block << 7, tile, items_});
        position_[(uint32_t)seq] = {items_, order_.size() - 1};
        items_++;
      }
      if (last) break;
      block = u32(data + 124);
    }
    items_++;
    tiles_done(cycle);
  }

  // Tiles in merge order whose list blocks have all returned
  void tiles_done(uint64_t cycle) {
    while (tiles_ready_ < tiles_.size() &&
           std::all_of(tiles_[tiles_ready_].begin(), tiles_[tiles_ready_].end(),
                       [this](uint64_t list) { return returned_.count(list) > 0; }))
      tiles_ready_++;
    advance(cycle);
  }

  // Head of the merge order: skip the blocks read, then see whether the new
  // head can be requested
  void advance(uint64_t cycle) {
    size_t before = next_;
    while (next_ < order_.size() && read_blocks_.count(order_[next_].block)) next_++;
    if (next_ != before) head_due_ = 0;
    if (next_ >= order_.size() || head_due_) return;
    const Needed &head = order_[next_];
    if (head.tile <= tiles_ready_ && returned_.count(head.list) && head.item < dispatched_.item + kRoomItems &&
        next_ < dispatched_.block + kRoomBlocks) {
      head_due_ = cycle;
      heads_due++;
    }
  }

  void list_returned(uint64_t addr, uint64_t cycle) {
    returned_.insert(addr & ~127ull);
    auto it = names_.find(addr & ~127ull);
    if (it != names_.end())
      for (uint64_t block : it->second)
        if (!read_blocks_.count(block) && !due_.count(block)) {
          due_[block] = cycle;
          blocks_named++;
        }
    tiles_done(cycle);
  }

  bool have_desc_ = false;
  int binners_ = 1;
  Layout layout_[kMaxInstances];
  std::set<uint64_t> ring_blocks_;
  std::deque<Read> reads_;
  std::map<uint64_t, std::set<uint64_t>> names_;
  std::map<uint64_t, uint64_t> due_;
  std::set<uint64_t> read_blocks_;
  struct Needed {
    uint64_t block, list;   // and the list block naming it first
    size_t tile;            // in merge order
    uint64_t item;          // of its first triangle, in merge order
  };
  struct Position {
    uint64_t item;
    size_t block;           // in merge order
  };
  std::map<uint32_t, Position> position_;   // sequence number to merge order
  uint64_t items_ = 0;
  Position dispatched_{0, 0};               // one past the last dispatched item, and its block
  std::vector<Needed> order_;
  std::vector<std::vector<uint64_t>> tiles_;   // list blocks of each tile in merge order
  size_t tiles_ready_ = 0;
  std::set<uint64_t> returned_;
  size_t next_ = 0;
  uint64_t head_due_ = 0;
  bool fetched_since_bitmap_ = false;
  bool ar_held_ = false;
  uint64_t reads_shown_ = 0, reads_ended_ = 0;   // fetch ARs presented and R bursts ended
  uint64_t chosen_after_ = 0;            // earliest cycle of choice for the next AR
};

}  // namespace qm
