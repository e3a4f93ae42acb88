// =============================================================================
// qm_shader_tb.h : shader cluster model on the quad streams
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "qm_ref.h"
#include "qm_tb_bits.h"

namespace qm {

struct QuadDispatch;

struct ShaderTbKnobs {
  uint32_t latency_min    = 20;
  uint32_t latency_max    = 2000;   // 40 for the tile-gap measurement
  double   dispatch_stall = 0.0;    // probability that m_quad_tready is low
  uint32_t reverse_batch  = 0;      // hold this many quads, return them last first
  double   bad_tag_rate   = 0.0;    // returns with a tag not in flight
  uint32_t bad_tag_limit  = 0;      // at most this many of them, 0 for no limit
  bool     pad_fill       = false;  // random bits in the ignored bits 383:364 of a return
  // Return cycle of a quad: (instance, dispatch, drawn due cycle) to due cycle
  std::function<uint64_t(int, const QuadDispatch &, uint64_t)> retime;
};

struct QuadDispatch {
  uint8_t  tag;
  uint32_t seq;
  uint8_t  state;
  uint8_t  tx, ty, qx, qy;
  uint16_t mask;
  bool     front;
  uint64_t cycle;
};

template <class Top>
class ShaderTb {
 public:
  // coverage(seq, x, y) gives the 4-bit sample mask of a pixel for a triangle
  ShaderTb(const Job &job, int instance, const ShaderTbKnobs &knobs, uint64_t seed)
      : job_(job), instance_(instance), knobs_(knobs), rng_(seed) {}

  std::function<uint8_t(uint32_t, int, int)> coverage;
  std::vector<std::string> errors;
  std::vector<QuadDispatch> log;
  uint64_t returned       = 0;
  uint64_t bad_tags_sent  = 0;
  uint64_t last_return    = 0;
  uint64_t max_tile_gap   = 0;
  uint64_t max_warm_gap   = 0;   // after the first tiles, once lists are prefetched
  uint64_t tile_gaps_over = 0;   // warm gaps above 16 cycles
  uint32_t peak_in_flight = 0;
  uint64_t overtakes      = 0;   // returns ahead of an earlier quad at the same position

  void reseed(uint64_t seed) { rng_.seed(seed); }

  void reset() {
    in_flight_.clear();
    held_.clear();
    for (bool &busy : tag_busy_) busy = false;
    ret_valid_ = false;
    have_prev_ = false;
  }

  // A return on offer has left in_flight_ but holds its tag until taken
  size_t in_flight() const { return in_flight_.size() + held_.size() + (ret_valid_ && !ret_stray_ ? 1 : 0); }

  void drive(Top &top, uint64_t cycle) {
    cycle_ = cycle;
    top.m_quad_tready = chance(knobs_.dispatch_stall) ? 0 : 1;

    if (batch_due()) release_held();
    if (!ret_valid_) pick_return(top);
    top.s_ret_tvalid = ret_valid_ ? 1 : 0;
    if (ret_valid_) {
      for (int w = 0; w < 12; w++) top.s_ret_tdata[w] = ret_data_[w];
      if (knobs_.pad_fill) {
        uint32_t fill = (uint32_t)((returned + 1) * 0x9e3779b97f4a7c15ull >> 32);
        top.s_ret_tdata[11] = (ret_data_[11] & 0x00000fffu) | (fill & 0xfffff000u);
      }
    }
  }

  void sample(const Top &top) {
    if (top.m_quad_tvalid && top.m_quad_tready) accept_dispatch(top);

    // The return port stalls only for one cycle after a stray tag
    if (ret_valid_ && !top.s_ret_tready && top.rst_n && cycle_ != stray_cycle_ + 1)
      fail("s_ret_tready low outside reset and not after a stray tag");
    if (ret_valid_ && top.s_ret_tready) {
      if (ret_stray_) stray_cycle_ = cycle_;
      ret_valid_ = false;
      last_return = cycle_;
      returned++;
    }
  }

 private:
  struct Pending {
    QuadDispatch quad;
    uint64_t     due;
  };

  bool chance(double probability) {
    return probability > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < probability;
  }

  void fail(const std::string &what) {
    if (errors.size() < 50)
      errors.push_back("instance " + std::to_string(instance_) + " cycle " + std::to_string(cycle_) + ": " + what);
  }

  void accept_dispatch(const Top &top) {
    QuadDispatch q;
    q.tag   = (uint8_t)wide_get(top.m_quad_tdata, 0, 8);
    q.seq   = (uint32_t)wide_get(top.m_quad_tdata, 8, 32);
    q.state = (uint8_t)wide_get(top.m_quad_tdata, 40, 8);
    q.tx    = (uint8_t)wide_get(top.m_quad_tdata, 48, 8);
    q.ty    = (uint8_t)wide_get(top.m_quad_tdata, 56, 8);
    q.qx    = (uint8_t)wide_get(top.m_quad_tdata, 64, 4);
    q.qy    = (uint8_t)wide_get(top.m_quad_tdata, 68, 4);
    q.mask  = (uint16_t)wide_get(top.m_quad_tdata, 72, 16);
    q.front = wide_get(top.m_quad_tdata, 88, 1);
    q.cycle = cycle_;
    if (wide_get(top.m_quad_tdata, 89, 7)) fail("dispatch bits 95:89 not zero");
    if (!q.mask) fail("dispatch with an empty mask");
    if (tag_busy_[q.tag]) fail("dispatch reuses tag " + std::to_string(q.tag) + " in flight");
    if (q.state >= job_.desc.st_count) fail("dispatch with a state beyond the table");

    // Every sample in the mask is inside the target and covered
    for (int p = 0; p < 4; p++) {
      int x = 32 * q.tx + 2 * q.qx + (p & 1), y = 32 * q.ty + 2 * q.qy + (p >> 1);
      uint8_t bits = (uint8_t)((q.mask >> (4 * p)) & 15);
      if (!bits) continue;
      if (x >= job_.desc.width || y >= job_.desc.height) fail("dispatch outside the target");
      if (coverage && (bits & ~coverage(q.seq, x, y)))
        fail("dispatch of an uncovered sample, seq " + std::to_string(q.seq));
    }

    // Tile gap at the dispatch port
    if (have_prev_ && (prev_.tx != q.tx || prev_.ty != q.ty)) {
      uint64_t gap = cycle_ - prev_.cycle;
      max_tile_gap = std::max(max_tile_gap, gap);
      if (++boundaries_ > kWarmTiles) {
        max_warm_gap = std::max(max_warm_gap, gap);
        if (gap > 16) tile_gaps_over++;
      }
    }
    prev_ = q;
    have_prev_ = true;

    tag_busy_[q.tag] = true;
    log.push_back(q);
    uint32_t span = knobs_.latency_max - knobs_.latency_min + 1;
    Pending pending{q, cycle_ + knobs_.latency_min + (uint32_t)(rng_() % span)};
    if (knobs_.retime) pending.due = knobs_.retime(instance_, q, pending.due);
    if (knobs_.reverse_batch) {
      held_.push_back(pending);
      if (held_.size() >= knobs_.reverse_batch || batch_due()) release_held();
    } else {
      in_flight_.push_back(pending);
    }
    peak_in_flight = std::max<uint32_t>(peak_in_flight, (uint32_t)in_flight());
  }

  // A held batch is released once its oldest quad could not return any
  // later within the latency bound, after the rest of the batch
  bool batch_due() const {
    if (held_.empty()) return false;
    uint64_t last_start = held_.front().quad.cycle + knobs_.latency_max;
    return cycle_ + 1 + knobs_.latency_min + held_.size() - 1 >= last_start;
  }

  // Held quads go last first, one per cycle from a common start. The oldest
  // quad draws its latency from the upper half of the range, so the tags run
  // out, and every quad stays within the latency bounds where the batch span
  // allows. A batch that does not fill is released by batch_due(), because
  // the block need not dispatch more before a return.
  void release_held() {
    uint64_t count = held_.size();
    uint64_t oldest = held_.front().quad.cycle, newest = held_.back().quad.cycle;
    uint64_t low = (knobs_.latency_min + knobs_.latency_max) / 2;
    uint64_t drawn = oldest + low + rng_() % (knobs_.latency_max - low + 1);
    uint64_t earliest = std::max(cycle_ + 1, newest + knobs_.latency_min) + count - 1;
    uint64_t last = std::max(earliest, std::min(oldest + knobs_.latency_max, drawn));
    uint64_t start = last - (count - 1);
    for (uint64_t i = 0; i < count; i++) {
      held_[count - 1 - i].due = start + i;
      in_flight_.push_back(held_[count - 1 - i]);
    }
    held_.clear();
  }

  // The earliest due quad; equal due times go in random order
  void pick_return(const Top &top) {
    ret_stray_ = false;
    bool stray_left = !knobs_.bad_tag_limit || bad_tags_sent < knobs_.bad_tag_limit;
    if (knobs_.bad_tag_rate > 0 && stray_left && !in_flight_.empty() && chance(knobs_.bad_tag_rate)) {
      // Skip the tag on offer at the dispatch port, it may be taken this cycle
      int offered = top.m_quad_tvalid ? (int)wide_get(top.m_quad_tdata, 0, 8) : -1;
      for (int tag = 0; tag < 256; tag++)
        if (!tag_busy_[tag] && tag != offered) {
          for (uint32_t &w : ret_data_) w = (uint32_t)rng_();
          wide_set(ret_data_, 356, 8, (uint64_t)tag);
          ret_valid_ = true;
          ret_stray_ = true;
          bad_tags_sent++;
          return;
        }
    }
    int best = -1;
    for (size_t i = 0; i < in_flight_.size(); i++) {
      if (in_flight_[i].due > cycle_) continue;
      if (best < 0 || in_flight_[i].due < in_flight_[best].due ||
          (in_flight_[i].due == in_flight_[best].due && (rng_() & 1)))
        best = (int)i;
    }
    if (best < 0) return;
    const QuadDispatch q = in_flight_[best].quad;
    in_flight_.erase(in_flight_.begin() + best);
    for (const Pending &other : in_flight_)
      if (other.quad.cycle < q.cycle && other.quad.tx == q.tx && other.quad.ty == q.ty && other.quad.qx == q.qx &&
          other.quad.qy == q.qy) {
        overtakes++;
        break;
      }
    tag_busy_[q.tag] = false;

    for (uint32_t &w : ret_data_) w = 0;
    bool discards = q.state < job_.states.size() && job_.states[q.state].discard;
    for (int p = 0; p < 4; p++) {
      int x = 32 * q.tx + 2 * q.qx + (p & 1), y = 32 * q.ty + 2 * q.qy + (p >> 1);
      PixelShade shade = shade_pixel(job_.shader, q.seq, q.state, discards, (uint32_t)x, (uint32_t)y);
      for (int c = 0; c < 4; c++) wide_set(ret_data_, 64 * p + 16 * c, 16, shade.rgba[c]);
      wide_set(ret_data_, 256 + 24 * p, 24, shade.depth);
      wide_set(ret_data_, 352 + p, 1, shade.discard);
    }
    wide_set(ret_data_, 356, 8, q.tag);
    ret_valid_ = true;
  }

  const Job &job_;
  int instance_;
  ShaderTbKnobs knobs_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;

  std::vector<Pending> in_flight_;
  std::vector<Pending> held_;
  bool tag_busy_[256] = {};
  bool ret_valid_ = false;
  bool ret_stray_ = false;
  uint64_t stray_cycle_ = ~0ull - 1;
  uint32_t ret_data_[12] = {};
  static constexpr uint64_t kWarmTiles = 4;
  QuadDispatch prev_{};
  bool have_prev_ = false;
  uint64_t boundaries_ = 0;
};

}  // namespace qm
