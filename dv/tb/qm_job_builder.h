// =============================================================================
// qm_job_builder.h : places a job and its buffers in the DRAM model
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <random>
#include <vector>

#include "qm_axi_dram.h"
#include "qm_ref.h"

namespace qm {

struct LayoutKnobs {
  uint64_t base          = 0x1000000000ull;  // first byte used
  uint32_t ring_size     = 1024;             // list blocks per instance
  uint32_t prim_blocks   = 4096;
  uint32_t list_wm       = 64;
  uint32_t prim_wm       = 64;
  uint32_t pitch_extra   = 256;              // bytes past the last pixel of a row
  uint8_t  guard         = 0xa5;             // pattern around the resolved surface
  bool     shuffle_ring  = true;
  uint16_t st_count      = 0;                // descriptor st_count when nonzero, the table as given
};

struct Placement {
  uint64_t desc_addr = 0;
  uint32_t bytes_per_pixel = 4;
  uint32_t tile_bytes = 16384;
  std::vector<uint32_t> ring_blocks[kMaxInstances];
  uint64_t pool_base[kMaxInstances] = {};
};

inline uint64_t align_up(uint64_t value, uint64_t alignment) {
  return (value + alignment - 1) / alignment * alignment;
}

// Fills the load sources of a job with random samples for every tile
inline void random_loads(Job &job, uint64_t seed) {
  std::mt19937_64 rng(seed);
  int tiles_x = (job.desc.width + 31) / 32, tiles_y = (job.desc.height + 31) / 32;
  for (int ty = 0; ty < tiles_y; ty++)
    for (int tx = 0; tx < tiles_x; tx++) {
      uint32_t tile = 256 * ty + tx;
      if (job.desc.flags & kFlagColorLoad) {
        TileColor &color = job.load_color[tile];
        for (uint64_t &sample : color.sample) {
          uint64_t value = rng();
          if (job.desc.format == kFormatRgba8) {
            value &= 0xffffffffull;
          } else {
            value = 0;
            for (int c = 0; c < 4; c++) {  // finite, magnitude 1/8 to 4
              uint64_t half = (rng() & 0x83ff) | ((uint64_t)(12 + rng() % 5) << 10);
              value |= half << (16 * c);
            }
          }
          sample = value;
        }
      }
      if (job.desc.flags & kFlagZsLoad) {
        TileZs &zs = job.load_zs[tile];
        for (uint32_t &sample : zs.sample) sample = (uint32_t)rng();
      }
    }
}

// Writes descriptor, state table, rings and load surfaces. The addresses in
// job.desc are filled in.
inline Placement place_job(Dram &dram, Job &job, const LayoutKnobs &layout, uint64_t seed) {
  std::mt19937_64 rng(seed);
  JobDesc &d = job.desc;
  Placement placed;
  placed.bytes_per_pixel = d.format == kFormatRgba8 ? 4 : 8;
  placed.tile_bytes = d.format == kFormatRgba8 ? 16384 : 32768;
  uint64_t next = layout.base;
  auto take = [&](uint64_t bytes, uint64_t alignment) {
    next = align_up(next, alignment);
    uint64_t at = next;
    next += bytes;
    return at;
  };

  // Descriptor and state table
  placed.desc_addr = take(kDescBytes, 4096);
  d.st_addr = take(kStateBytes * std::max<size_t>(job.states.size(), 1), 128);
  d.st_count = (uint16_t)std::max<size_t>(job.states.size(), 1);
  for (size_t i = 0; i < job.states.size(); i++) {
    uint8_t bytes[kStateBytes];
    job.states[i].encode(bytes);
    dram.write(d.st_addr + kStateBytes * i, bytes, kStateBytes);
  }

  // Per-instance parameter buffers and a full free ring
  for (int i = 0; i < kMaxInstances; i++) {
    InstanceDesc &inst = d.inst[i];
    if (i >= d.insts) {
      inst = InstanceDesc();
      continue;
    }
    inst.ring_size   = layout.ring_size;
    inst.list_wm     = layout.list_wm;
    inst.prim_blocks = layout.prim_blocks;
    inst.prim_wm     = layout.prim_wm;
    inst.ring_addr   = take(4ull * layout.ring_size, 4096);
    uint64_t pool    = take(128ull * layout.ring_size, 4096);
    placed.pool_base[i] = pool;
    inst.prim_base   = take(128ull * layout.prim_blocks, 4096);
    inst.rec_base    = take(2ull << 20, 4096);
    inst.bmp_base    = take(8192, 4096);
    std::vector<uint32_t> &blocks = placed.ring_blocks[i];
    blocks.clear();
    for (uint32_t k = 0; k < layout.ring_size; k++) blocks.push_back((uint32_t)((pool >> 7) + k));
    if (layout.shuffle_ring) std::shuffle(blocks.begin(), blocks.end(), rng);
    for (uint32_t k = 0; k < layout.ring_size; k++) dram.write_le(inst.ring_addr + 4ull * k, 4, blocks[k]);
  }

  // Surfaces
  int tiles_x = (d.width + 31) / 32, tiles_y = (d.height + 31) / 32;
  uint64_t tiles_span = 256ull * (tiles_y - 1) + tiles_x;
  d.pitch = (uint32_t)align_up((uint64_t)d.width * placed.bytes_per_pixel + layout.pitch_extra, 256);
  d.color_addr = take((uint64_t)d.pitch * (d.height + 1), 4096);
  d.samp_addr = take(tiles_span * placed.tile_bytes, 4096);
  d.zs_addr = take(tiles_span * 16384, 4096);

  // Guard bytes after each row and one row below the target
  for (int y = 0; y <= d.height; y++) {
    uint64_t row = d.color_addr + (uint64_t)y * d.pitch;
    uint64_t from = y < d.height ? (uint64_t)d.width * placed.bytes_per_pixel : 0;
    for (uint64_t x = from; x < d.pitch; x++) dram.write8(row + x, layout.guard);
  }

  // Load sources
  for (const auto &entry : job.load_color) {
    uint64_t at = d.samp_addr + (uint64_t)entry.first * placed.tile_bytes;
    for (int e = 0; e < kTileSamples; e++)
      dram.write_le(at + (uint64_t)e * placed.bytes_per_pixel, (int)placed.bytes_per_pixel, entry.second.sample[e]);
  }
  for (const auto &entry : job.load_zs) {
    uint64_t at = d.zs_addr + (uint64_t)entry.first * 16384;
    for (int e = 0; e < kTileSamples; e++) dram.write_le(at + 4ull * e, 4, entry.second.sample[e]);
  }

  uint8_t bytes[kDescBytes];
  d.encode(bytes);
  if (layout.st_count) {
    bytes[0x048] = (uint8_t)layout.st_count;
    bytes[0x049] = (uint8_t)(layout.st_count >> 8);
  }
  dram.write(placed.desc_addr, bytes, kDescBytes);
  return placed;
}

}  // namespace qm
