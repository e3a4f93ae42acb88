// =============================================================================
// qm_store_addr.h : surface and tile of a tile-store address
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "qm_ref.h"

namespace qm {

enum StoreSurface { kSurfaceResolved, kSurfaceSamples, kSurfaceZs, kSurfaces };

// Surface and tile t = 256 ty + tx of a store address
inline bool store_locate(const JobDesc &d, uint64_t addr, int &kind, uint32_t &tile) {
  uint64_t tile_bytes = d.format == kFormatRgba8 ? 16384 : 32768;
  uint64_t tiles = 256ull * (((d.height + 31) / 32) - 1) + (d.width + 31) / 32;
  uint64_t bpp = d.format == kFormatRgba8 ? 4 : 8;
  if (addr >= d.samp_addr && addr < d.samp_addr + tiles * tile_bytes) {
    kind = kSurfaceSamples;
    tile = (uint32_t)((addr - d.samp_addr) / tile_bytes);
    return true;
  }
  if (addr >= d.zs_addr && addr < d.zs_addr + tiles * 16384) {
    kind = kSurfaceZs;
    tile = (uint32_t)((addr - d.zs_addr) / 16384);
    return true;
  }
  if (d.pitch && addr >= d.color_addr && addr < d.color_addr + (uint64_t)d.pitch * d.height) {
    uint64_t offset = addr - d.color_addr, y = offset / d.pitch, x = offset % d.pitch / bpp;
    if (x >= d.width) return false;
    kind = kSurfaceResolved;
    tile = (uint32_t)(256 * (y / 32) + x / 32);
    return true;
  }
  return false;
}

inline const char *store_kind_name(int kind) {
  static const char *const names[kSurfaces] = {"resolved", "sample", "D24S8"};
  return kind >= 0 && kind < kSurfaces ? names[kind] : "no";
}

inline std::string store_tile_name(uint32_t tile) {
  return "(" + std::to_string(tile & 255) + ", " + std::to_string(tile >> 8) + ")";
}

inline std::string store_hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", (unsigned long long)value);
  return text;
}

}  // namespace qm
