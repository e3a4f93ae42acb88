// =============================================================================
// qm_decode.h : reads tile lists and surfaces back from DRAM
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "qm_axi_dram.h"
#include "qm_job_builder.h"
#include "qm_ref.h"

namespace qm {

struct DecodedLists {
  std::map<uint32_t, std::vector<ListEntry>> lists;
  std::vector<uint32_t> blocks;  // every list block of every chain
  std::vector<std::string> errors;
  size_t chained = 0;            // lists of two or more blocks
  size_t longest = 0;            // blocks in the longest chain
  size_t straddles = 0;          // entries moved to the next block with bytes left
};

// Tile of order index i of owner k, the inverse of tile_order()
inline bool tile_of_order(int insts, int owner, uint32_t order, int &tx, int &ty) {
  if (insts == 4) {
    tx = 2 * (int)(order % 128) + (owner & 1);
    ty = 2 * (int)(order / 128) + (owner >> 1);
  } else if (insts == 2) {
    ty = (int)(order / 128);
    tx = 2 * (int)(order % 128) + ((owner + ty) & 1);
  } else {
    ty = (int)(order / 256);
    tx = (int)(order % 256);
  }
  return tx < 256 && ty < 256;
}

inline bool read_varint(const Dram &dram, uint64_t block_addr, int &pos, uint64_t &value) {
  value = 0;
  for (int shift = 0; pos < 124 && shift < 64; shift += 7) {
    uint8_t byte = dram.read8(block_addr + pos++);
    value |= (uint64_t)(byte & 0x7f) << shift;
    if (!(byte & 0x80)) return true;
  }
  return false;
}

// -----------------------------------------------------------------------------
// Tile lists of one binner
// -----------------------------------------------------------------------------
inline DecodedLists decode_lists(const Dram &dram, const JobDesc &d, int binner) {
  DecodedLists out;
  const InstanceDesc &inst = d.inst[binner];
  int n = d.insts;
  auto fail = [&](const std::string &what) {
    if (out.errors.size() < 50) out.errors.push_back("binner " + std::to_string(binner) + ": " + what);
  };

  for (int owner = 0; owner < n; owner++) {
    uint64_t part = inst.bmp_base + (uint64_t)owner * 8192 / n;
    uint32_t bits = 65536u / (uint32_t)n;
    for (uint32_t order = 0; order < bits; order++) {
      if (!((dram.read8(part + order / 8) >> (order % 8)) & 1)) continue;
      int tx, ty;
      if (!tile_of_order(n, owner, order, tx, ty) || 32 * tx >= d.width || 32 * ty >= d.height) {
        fail("touched bit for a tile outside the target, owner " + std::to_string(owner));
        continue;
      }
      uint32_t tile = 256 * (uint32_t)ty + (uint32_t)tx;
      std::string where = "tile (" + std::to_string(tx) + ", " + std::to_string(ty) + ")";
      uint64_t rec = inst.rec_base + 32ull * tile;
      uint32_t head = (uint32_t)dram.read_le(rec + 0, 4);
      uint32_t tail = (uint32_t)dram.read_le(rec + 4, 4);
      uint32_t offset = (uint32_t)dram.read_le(rec + 8, 2);
      uint32_t last_seq = (uint32_t)dram.read_le(rec + 12, 4);
      uint32_t last_ref = (uint32_t)dram.read_le(rec + 16, 4);
      uint32_t count = (uint32_t)dram.read_le(rec + 20, 4);
      if (offset < 1 || offset > 124) fail(where + " record offset out of range");
      if (count == 0) fail(where + " touched with an empty list");

      std::vector<ListEntry> &list = out.lists[tile];
      uint32_t block = head;
      out.blocks.push_back(block);
      int pos = 0;
      int64_t seq = -1;
      uint64_t ref = 0;
      int blocks_walked = 1;
      bool broken = false;
      int room = 0;  // bytes left unused at the end of the block before

      // Entries end at the record's offset in the tail block
      while (!(block == tail && pos >= (int)offset)) {
        uint64_t at = (uint64_t)block << 7;
        if (pos >= 124 || dram.read8(at + pos) == 0) {
          if (block == tail) {
            fail(where + " zero byte before the record offset in the tail block");
            broken = true;
            break;
          }
          room = 124 - pos;
          for (int b = pos; b < 124; b++)
            if (dram.read8(at + b)) {
              fail(where + " nonzero byte after the end of the entries of a block");
              break;
            }
          block = (uint32_t)dram.read_le(at + 124, 4);
          out.blocks.push_back(block);
          pos = 0;
          if (++blocks_walked > 1 << 16) {
            fail(where + " list chain does not reach its tail");
            broken = true;
            break;
          }
          continue;
        }
        uint64_t dseq, dref;
        if (!read_varint(dram, at, pos, dseq) || !read_varint(dram, at, pos, dref)) {
          fail(where + " entry straddles a block or is malformed");
          broken = true;
          break;
        }
        if (dseq == 0) fail(where + " sequence delta of zero");

        // The first entry of a block after a padded one must not have fit
        if (room > 0 && pos <= room)
          fail(where + " entry of " + std::to_string(pos) + " bytes moved to the next block with " +
               std::to_string(room) + " bytes left");
        else if (room > 0)
          out.straddles++;
        room = 0;
        seq += (int64_t)dseq;
        ref += dref;
        list.push_back({(uint32_t)seq, (uint32_t)ref});
      }
      if (blocks_walked > 1) out.chained++;
      out.longest = std::max<size_t>(out.longest, (size_t)blocks_walked);
      if (!broken) {
        if (list.size() != count) fail(where + " record count does not match the entries");
        if (block == tail && pos != (int)offset) fail(where + " last entry runs past the record offset");
        if (!list.empty() && (list.back().seq != last_seq || list.back().ref != last_ref))
          fail(where + " record last entry does not match the list");
      }
      if (dram.read_le(rec + 10, 2) || dram.read_le(rec + 24, 8)) fail(where + " record reserved bytes not zero");
    }
  }
  return out;
}

// Primitive region of one binner as the model encodes it
inline void check_prim_blocks(const Dram &dram, const JobDesc &d, int binner, const BinnerEpoch &expected,
                              std::vector<std::string> &errors) {
  for (size_t k = 0; k < expected.blocks.size(); k++) {
    uint8_t want[kBlockBytes], got[kBlockBytes];
    expected.blocks[k].encode(want);
    dram.read(d.inst[binner].prim_base + 128ull * k, got, kBlockBytes);
    for (int b = 0; b < kBlockBytes; b++)
      if (want[b] != got[b]) {
        if (errors.size() < 50)
          errors.push_back("binner " + std::to_string(binner) + " primitive block " + std::to_string(k) +
                           " byte " + std::to_string(b) + " differs");
        break;
      }
  }
}

// Lists as sets: same (sequence, reference) pairs per tile
inline void compare_lists(const DecodedLists &got, const BinnerEpoch &want, int binner, int epoch,
                          std::vector<std::string> &errors) {
  auto note = [&](const std::string &what) {
    if (errors.size() < 50)
      errors.push_back("binner " + std::to_string(binner) + " epoch " + std::to_string(epoch) + ": " + what);
  };
  for (const std::string &e : got.errors) note(e);
  for (const auto &entry : want.lists) {
    auto it = got.lists.find(entry.first);
    std::string where = "tile (" + std::to_string(entry.first & 255) + ", " + std::to_string(entry.first >> 8) + ")";
    if (it == got.lists.end()) {
      note(where + " missing");
      continue;
    }
    std::vector<ListEntry> a = entry.second, b = it->second;
    std::sort(a.begin(), a.end());
    std::sort(b.begin(), b.end());
    if (a != b) note(where + " holds " + std::to_string(b.size()) + " entries, model " + std::to_string(a.size()));
    for (size_t k = 1; k < it->second.size(); k++)
      if (it->second[k].seq <= it->second[k - 1].seq) note(where + " not in sequence order");
  }
  for (const auto &entry : got.lists)
    if (!want.lists.count(entry.first))
      note("tile (" + std::to_string(entry.first & 255) + ", " + std::to_string(entry.first >> 8) +
           ") listed but the model has no entry");
}

// -----------------------------------------------------------------------------
// Surfaces against the model
// -----------------------------------------------------------------------------
inline void compare_images(const Dram &dram, const JobDesc &d, const RefModel &model, const LayoutKnobs &layout,
                           std::vector<std::string> &errors) {
  uint32_t bpp = d.format == kFormatRgba8 ? 4 : 8;
  uint32_t tile_bytes = d.format == kFormatRgba8 ? 16384 : 32768;
  size_t mismatches = 0;
  auto note = [&](const char *what, int x, int y, int s, uint64_t got, uint64_t want) {
    if (mismatches++ < 20) {
      char text[160];
      std::snprintf(text, sizeof text, "%s (%d, %d) sample %d: %016llx, model %016llx", what, x, y, s,
                    (unsigned long long)got, (unsigned long long)want);
      errors.push_back(text);
    }
  };

  if (d.flags & kFlagStoreColor) {
    for (int y = 0; y <= d.height; y++) {
      uint64_t row = d.color_addr + (uint64_t)y * d.pitch;
      for (int x = 0; y < d.height && x < d.width; x++) {
        uint64_t got = dram.read_le(row + (uint64_t)x * bpp, (int)bpp);
        if (got != model.resolved(x, y)) note("resolved", x, y, -1, got, model.resolved(x, y));
      }
      uint64_t from = y < d.height ? (uint64_t)d.width * bpp : 0;
      for (uint64_t b = from; b < d.pitch; b++)
        if (dram.read8(row + b) != layout.guard) {
          note("write outside the target", (int)(b / bpp), y, -1, dram.read8(row + b), layout.guard);
          break;
        }
    }
  }

  bool samples = d.flags & kFlagStoreSamp, zs = d.flags & kFlagStoreZs;
  for (int y = 0; (samples || zs) && y < d.height; y++)
    for (int x = 0; x < d.width; x++) {
      uint64_t tile = 256ull * (y >> 5) + (x >> 5);
      for (int s = 0; s < 4; s++) {
        uint64_t element = 4ull * (32 * (y & 31) + (x & 31)) + s;
        if (samples) {
          uint64_t got = dram.read_le(d.samp_addr + tile * tile_bytes + element * bpp, (int)bpp);
          if (got != model.color_sample(x, y, s)) note("color sample", x, y, s, got, model.color_sample(x, y, s));
        }
        if (zs) {
          uint64_t got = dram.read_le(d.zs_addr + tile * 16384 + element * 4, 4);
          if (got != model.zs_sample(x, y, s)) note("D24S8", x, y, s, got, model.zs_sample(x, y, s));
        }
      }
    }
  if (mismatches > 20) errors.push_back(std::to_string(mismatches) + " image mismatches in all");
}

}  // namespace qm
