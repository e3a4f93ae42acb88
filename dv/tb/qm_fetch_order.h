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

// -----------------------------------------------------------------------------
// Read order probe
// -----------------------------------------------------------------------------
// Reads of ID 1 are classed by address. The primitive blocks of the tiles
// are kept in the order the merge needs them, tile by tile as the records
// return, because the cache requests its misses in merge order. The first
// block of that order not yet read is due once the list block naming it has
// returned, the block before it has been read and its first triangle is
// close enough to the dispatch port for the cache to have room for it. A record AR issued while that
// block has been due for more than kSlack cycles is an error. The age of the
// oldest block named by any returned list block and not yet read is reported
// beside it.
class FetchOrderProbe {
 public:
  // Seeds 1 to 3 at a read latency of 300 show no due block at any record
  // AR, and a due block read at most 15 cycles after it became due
  static constexpr uint64_t kSlack = 64;
  // Room ahead of the dispatch port. The pending queue also holds the tile
  // start and end of every tile, so a one-triangle tile takes three of its
  // 128 items, and each pending triangle pins at most one of 64 cache entries.
  static constexpr uint64_t kRoomItems     = 112;
  static constexpr uint64_t kRoomTriangles = 56;
  static constexpr unsigned kFetchId = 1;

  enum Kind { kRecord, kList, kPrim, kBitmap, kOther, kKinds };

  std::vector<std::string> errors;
  uint64_t ars[kKinds]     = {};
  uint64_t records_checked = 0;
  uint64_t records_late    = 0;   // issued with a block due beyond the slack
  uint64_t worst_age       = 0;   // due block at any record AR, in merge order
  uint64_t worst_cycle     = 0;
  uint64_t heads_due       = 0;   // blocks that became due in merge order
  uint64_t head_wait       = 0;   // longest from due to the block's AR
  uint64_t named_age       = 0;   // oldest block named by a returned list block
  uint64_t named_cycle     = 0;
  uint64_t blocks_due      = 0;   // primitive blocks made due by a list block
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
        dispatched_ = {it->second.triangle + 1, it->second.item + 1};
        advance(cycle);
      }
    }
    bool ar = top.m_axi_arvalid && top.m_axi_arready && (top.m_axi_arid & 7) == kFetchId;
    bool r = top.m_axi_rvalid && top.m_axi_rready && (top.m_axi_rid & 7) == kFetchId;
    if ((ar || r) && !have_desc_) load_layout(dram, desc_addr);

    // R beats in AR order, ID 1 only
    if (r && top.m_axi_rlast) {
      if (reads_.empty()) {
        note(cycle, "R beat with RLAST and no render-fetch read outstanding");
      } else {
        Read done = reads_.front();
        reads_.pop_front();
        if (done.kind == kRecord) decode_record(dram, done.addr, cycle);
        if (done.kind == kList) list_returned(done.addr, cycle);
      }
    }

    if (!ar) return;
    uint64_t addr = (uint64_t)top.m_axi_araddr;
    Kind kind = classify(addr);
    ars[kind]++;
    reads_.push_back({addr, kind});

    // A bitmap read after other reads starts a render phase
    if (kind == kBitmap && fetched_since_bitmap_) {
      due_.clear();
      read_blocks_.clear();
      names_.clear();
      order_.clear();
      returned_.clear();
      position_.clear();
      triangles_ = items_ = 0;
      dispatched_ = {0, 0};
      next_ = 0;
      head_due_ = 0;
      phases++;
    }
    if (kind == kBitmap && !phases) phases = 1;
    fetched_since_bitmap_ = kind != kBitmap;

    if (kind == kPrim && head_due_ && next_ < order_.size() && order_[next_].block == (addr & ~127ull))
      head_wait = std::max(head_wait, cycle - head_due_);
    if (kind == kPrim) {
      uint64_t block = addr & ~127ull;
      read_blocks_.insert(block);
      due_.erase(block);
      advance(cycle);
    }
    if (kind == kRecord) {
      records_checked++;
      uint64_t oldest = cycle;
      for (const auto &d : due_) oldest = std::min(oldest, d.second);
      if (cycle - oldest > named_age) {
        named_age = cycle - oldest;
        named_cycle = cycle;
      }
      uint64_t age = head_due_ ? cycle - head_due_ : 0;
      if (age > worst_age) {
        worst_age = age;
        worst_cycle = cycle;
      }
      if (age > kSlack) {
        records_late++;
        note(cycle, "record AR 0x" + hex(addr) + " issued while a primitive block has been due for " +
                        std::to_string(age) + " cycles");
      }
    }
  }

  void print() const {
    std::printf("render-fetch ARs:");
    for (int k = 0; k < kKinds; k++) std::printf(" %s %llu,", kind_name(k), (unsigned long long)ars[k]);
    std::printf(" render phases %llu\n", (unsigned long long)phases);
    std::printf("fetch order: %llu record reads checked, %llu primitive blocks named by returned list blocks, "
                "%zu in merge order\n",
                (unsigned long long)records_checked, (unsigned long long)blocks_due, order_.size());
    std::printf("fetch order: %llu primitive blocks due in merge order, read at most %llu cycles after\n",
                (unsigned long long)heads_due, (unsigned long long)head_wait);
    std::printf("fetch order: due block in merge order at a record AR at most %llu cycles old (cycle %llu), slack "
                "%llu, %llu record reads beyond it\n",
                (unsigned long long)worst_age, (unsigned long long)worst_cycle, (unsigned long long)kSlack,
                (unsigned long long)records_late);
    std::printf("fetch order: any block named by a returned list block at a record AR at most %llu cycles old "
                "(cycle %llu), not checked\n",
                (unsigned long long)named_age, (unsigned long long)named_cycle);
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

  // The record's list, from memory, gives the primitive blocks each of its
  // list blocks names
  void decode_record(const Dram &dram, uint64_t addr, uint64_t cycle) {
    int binner = 0;
    for (int b = 0; b < binners_; b++)
      if (addr >= layout_[b].rec_base && addr < layout_[b].rec_base + (2u << 20)) binner = b;
    uint8_t rec[32];
    dram.read(addr & ~31ull, rec, 32);
    auto u32 = [](const uint8_t *p) { return (uint32_t)(p[0] | p[1] << 8 | p[2] << 16 | (uint32_t)p[3] << 24); };
    uint32_t tile = (uint32_t)(((addr & ~31ull) - layout_[binner].rec_base) / 32);
    uint64_t block = u32(rec), tail = u32(rec + 4);
    uint32_t offset = (uint32_t)(rec[8] | rec[9] << 8);
    uint64_t ref = 0;
    int64_t seq = -1;
    items_++;
    for (int hops = 0; hops < 65536; hops++) {
      uint8_t data[128];
      dram.read(block << 7, data, 128);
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
        position_[(uint32_t)seq] = {triangles_, items_};
        if (order_.empty() || order_.back().block != prim)
          order_.push_back({prim, block << 7, tile, triangles_, items_});
        triangles_++;
        items_++;
      }
      if (last) break;
      block = u32(data + 124);
    }
    items_++;
    advance(cycle);
  }

  // Head of the merge order: skip the blocks read, then see whether the
  // list block naming the new head has returned
  void advance(uint64_t cycle) {
    size_t before = next_;
    while (next_ < order_.size() && read_blocks_.count(order_[next_].block)) next_++;
    if (next_ != before) head_due_ = 0;
    if (next_ < order_.size() && !head_due_ && returned_.count(order_[next_].list) &&
        order_[next_].item < dispatched_.item + kRoomItems &&
        order_[next_].triangle < dispatched_.triangle + kRoomTriangles) {
      head_due_ = cycle;
      heads_due++;
    }
  }

  void list_returned(uint64_t addr, uint64_t cycle) {
    returned_.insert(addr & ~127ull);
    advance(cycle);
    auto it = names_.find(addr & ~127ull);
    if (it == names_.end()) return;
    for (uint64_t block : it->second)
      if (!read_blocks_.count(block) && !due_.count(block)) {
        due_[block] = cycle;
        blocks_due++;
      }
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
    uint64_t block, list;
    uint32_t tile;
    uint64_t triangle, item;   // first triangle naming it, in merge order
  };
  struct Position {
    uint64_t triangle, item;
  };
  std::map<uint32_t, Position> position_;   // sequence number to merge order
  uint64_t triangles_ = 0, items_ = 0;
  Position dispatched_{0, 0};               // one past the last dispatched triangle
  std::vector<Needed> order_;
  std::set<uint64_t> returned_;
  size_t next_ = 0;
  uint64_t head_due_ = 0;
  bool fetched_since_bitmap_ = false;
};

}  // namespace qm
