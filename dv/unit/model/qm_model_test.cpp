// =============================================================================
// qm_model_test.cpp : self-test of the reference model
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <dirent.h>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "qm_ref.h"

using namespace qm;

namespace {

int checks = 0;
int failures = 0;

void expect(bool condition, const std::string &what) {
  checks++;
  if (!condition) {
    failures++;
    if (failures <= 20) std::printf("FAIL: %s\n", what.c_str());
  }
}

Vertex vtx(int32_t x, int32_t y, uint32_t z = 0) {
  Vertex v;
  v.x = x;
  v.y = y;
  v.z = z;
  return v;
}

InputBeat tri(uint32_t seq, uint8_t state, Vertex a, Vertex b, Vertex c) {
  InputBeat beat;
  beat.seq = seq;
  beat.state = state;
  beat.v[0] = a;
  beat.v[1] = b;
  beat.v[2] = c;
  return beat;
}

// -----------------------------------------------------------------------------
// Watertight coverage
// -----------------------------------------------------------------------------
// A jittered grid mesh reaches past the target on every side, so every sample
// of the target must be covered exactly once whatever the winding.
void test_watertight(uint32_t seed) {
  std::mt19937 rng(seed);
  const int width = 96, height = 80, cells_x = 8, cells_y = 7;
  StateEntry state;  // cull none

  // 16-pixel cells from -16, so tile corners are grid points
  std::vector<std::vector<Vertex>> grid(cells_y + 1, std::vector<Vertex>(cells_x + 1));
  for (int j = 0; j <= cells_y; j++)
    for (int i = 0; i <= cells_x; i++) {
      int32_t x = 256 * (16 * i - 16), y = 256 * (16 * j - 16);
      bool border = i == 0 || j == 0 || i == cells_x || j == cells_y;
      if (!border) {
        switch (rng() % 3) {
          case 0:  x += (int32_t)(rng() % 2048) - 1024; y += (int32_t)(rng() % 2048) - 1024; break;
          case 1:  break;                                             // tile or cell corner
          default: x += 256 * (int32_t)(rng() % 5) - 416; y += 256 * (int32_t)(rng() % 5) - 480; break;
        }
      }
      grid[j][i] = vtx(x, y);
    }

  std::vector<Setup> tris;
  for (int j = 0; j < cells_y; j++)
    for (int i = 0; i < cells_x; i++) {
      Vertex a = grid[j][i], b = grid[j][i + 1], c = grid[j + 1][i], d = grid[j + 1][i + 1];
      bool diagonal = rng() & 1;
      InputBeat t0 = diagonal ? tri(0, 0, a, b, d) : tri(0, 0, a, b, c);
      InputBeat t1 = diagonal ? tri(0, 0, a, d, c) : tri(0, 0, b, d, c);
      if (rng() & 1) std::swap(t0.v[1], t0.v[2]);
      if (rng() & 1) std::swap(t1.v[1], t1.v[2]);
      tris.push_back(triangle_setup(t0, state, width, height));
      tris.push_back(triangle_setup(t1, state, width, height));
    }

  // Fan around a sample position, every edge shared
  const int fan = 12;
  int32_t cx = 256 * 40 + 16 * 6, cy = 256 * 40 + 16 * 2;
  std::vector<Setup> fan_tris;
  std::vector<Vertex> ring;
  for (int k = 0; k < fan; k++) {
    static const int dx[12] = {9, 7, 3, 0, -3, -7, -9, -7, -3, 0, 3, 7};
    static const int dy[12] = {0, 5, 8, 9, 8, 5, 0, -5, -8, -9, -8, -5};
    ring.push_back(vtx(cx + dx[k] * 256 + (int32_t)(rng() % 64), cy + dy[k] * 256));
  }
  for (int k = 0; k < fan; k++) {
    InputBeat t = tri(0, 0, vtx(cx, cy), ring[k], ring[(k + 1) % fan]);
    if (rng() & 1) std::swap(t.v[1], t.v[2]);
    fan_tris.push_back(triangle_setup(t, state, width, height));
  }

  int bad = 0;
  for (int py = 0; py < height; py++)
    for (int px = 0; px < width; px++)
      for (int s = 0; s < 4; s++) {
        int count = 0;
        for (const Setup &t : tris) count += !t.culled && sample_covered(t, px, py, s);
        if (count != 1) bad++;
      }
  expect(bad == 0, "grid mesh covers every sample once, seed " + std::to_string(seed) + ", " +
                       std::to_string(bad) + " bad samples");

  // Inside the fan polygon every sample is covered once
  int fan_bad = 0;
  for (int py = 34; py < 47; py++)
    for (int px = 34; px < 47; px++)
      for (int s = 0; s < 4; s++) {
        int64_t x = 256 * px + 16 * kSampleX[s] - cx, y = 256 * py + 16 * kSampleY[s] - cy;
        if (x * x + y * y > (int64_t)(6 * 256) * (6 * 256)) continue;
        int count = 0;
        for (const Setup &t : fan_tris) count += !t.culled && sample_covered(t, px, py, s);
        if (count != 1) fan_bad++;
      }
  expect(fan_bad == 0, "fan around a sample covers once, seed " + std::to_string(seed));
}

// -----------------------------------------------------------------------------
// Conservative tile sets
// -----------------------------------------------------------------------------
InputBeat random_triangle(std::mt19937 &rng, uint32_t seq, int width, int height) {
  InputBeat t;
  t.seq = seq;
  int kind = rng() % 5;
  for (int k = 0; k < 3; k++) {
    int32_t x, y;
    if (kind == 0) {  // guard band
      x = (int32_t)(rng() % (65536u * 256)) - 32768 * 256;
      y = (int32_t)(rng() % (65536u * 256)) - 32768 * 256;
    } else if (kind == 1) {  // tile corners
      x = 8192 * (int32_t)(rng() % (width / 32 + 2)) - 8192 * (int32_t)(rng() % 2);
      y = 8192 * (int32_t)(rng() % (height / 32 + 2)) - 8192 * (int32_t)(rng() % 2);
    } else if (kind == 2) {  // small
      x = (k == 0 ? (int32_t)(rng() % (width * 256)) : t.v[0].x + (int32_t)(rng() % 4096) - 2048);
      y = (k == 0 ? (int32_t)(rng() % (height * 256)) : t.v[0].y + (int32_t)(rng() % 4096) - 2048);
    } else {
      x = (int32_t)(rng() % ((width + 64) * 256)) - 32 * 256;
      y = (int32_t)(rng() % ((height + 64) * 256)) - 32 * 256;
    }
    t.v[k] = vtx(x, y, rng() & 0xffffff);
  }
  return t;
}

void test_conservative(uint32_t seed) {
  std::mt19937 rng(seed);
  const int width = 200, height = 136;
  StateEntry state;
  int bad = 0, listed = 0, empty_listed = 0;
  for (int n = 0; n < 400; n++) {
    InputBeat t = random_triangle(rng, n, width, height);
    Setup s = triangle_setup(t, state, width, height);
    for (int ty = 0; ty < (height + 31) / 32; ty++)
      for (int tx = 0; tx < (width + 31) / 32; tx++) {
        bool covered = false;
        for (int py = 32 * ty; py < std::min(32 * ty + 32, height) && !covered; py++)
          for (int px = 32 * tx; px < std::min(32 * tx + 32, width) && !covered; px++)
            for (int k = 0; k < 4 && !covered; k++) covered = !s.culled && sample_covered(s, px, py, k);
        bool in_list = tile_listed(s, tx, ty);
        if (covered && !in_list) bad++;
        listed += in_list;
        empty_listed += in_list && !covered;
      }
  }
  expect(bad == 0, "every tile with a covered sample is listed, seed " + std::to_string(seed));
  std::printf("conservative seed %u: %d tiles listed, %d of them without a covered sample\n", seed,
              listed, empty_listed);
}

// -----------------------------------------------------------------------------
// Depth plane within 0.75 LSB of the exact value
// -----------------------------------------------------------------------------
void test_depth_plane(uint32_t seed) {
  std::mt19937 rng(seed);
  const int size = 8192;
  StateEntry state;
  int bad = 0, tested = 0;
  for (int n = 0; n < 3000; n++) {
    InputBeat t = random_triangle(rng, n, size, size);
    if (n % 3 == 0) t.v[2] = vtx(t.v[0].x + (int32_t)(rng() % 64), t.v[0].y + (int32_t)(rng() % 8192), rng() & 0xffffff);
    Setup s = triangle_setup(t, state, size, size);
    if (s.culled) continue;
    for (int k = 0; k < 40; k++) {
      int px = s.pixel_box.x0 + (int)(rng() % (uint32_t)(s.pixel_box.x1 - s.pixel_box.x0 + 1));
      int py = s.pixel_box.y0 + (int)(rng() % (uint32_t)(s.pixel_box.y1 - s.pixel_box.y0 + 1));
      if (k < 3) {  // near a vertex
        px = std::min(std::max(s.v[k].x >> 8, 0), size - 1);
        py = std::min(std::max(s.v[k].y >> 8, 0), size - 1);
      }
      for (int sample = 0; sample < 4; sample++) {
        if (!sample_covered(s, px, py, sample)) continue;
        int64_t x = 256 * (int64_t)px + 16 * kSampleX[sample], y = 256 * (int64_t)py + 16 * kSampleY[sample];
        __int128 numerator = 0;
        for (int e = 0; e < 3; e++)
          numerator += (__int128)s.v[e].z * (s.edge[e].a * x + s.edge[e].b * y + s.edge[e].c);
        __int128 error = (__int128)plane_depth(s, px, py, sample) * s.area_pos - numerator;
        if (error < 0) error = -error;
        if (4 * error > 3 * (__int128)s.area_pos) bad++;
        tested++;
      }
    }
  }
  expect(bad == 0 && tested > 1000, "plane depth within 0.75 LSB at " + std::to_string(tested) +
                                        " samples, seed " + std::to_string(seed));
}

// -----------------------------------------------------------------------------
// Lists through the model: once per tile, increasing, references valid
// -----------------------------------------------------------------------------
Job random_job(uint32_t seed, int insts, int triangles) {
  std::mt19937 rng(seed);
  Job job;
  job.desc.width = 160;
  job.desc.height = 100;
  job.desc.insts = (uint8_t)insts;
  job.desc.format = (seed & 1) ? kFormatRgba16f : kFormatRgba8;
  job.desc.clear = (seed & 1) ? 0x3c00000000003800ull : 0x80402010ull;
  job.desc.zclear = 0x800000;
  job.desc.sclear = 3;
  job.shader.seed = seed;
  job.shader.alpha_min = 0.2f;
  job.shader.alpha_max = 0.9f;
  job.shader.discard_rate = 0.2;
  job.shader.special_rate = (seed & 2) ? 0.02 : 0.0;

  for (int i = 0; i < 6; i++) {
    StateEntry st;
    st.cull = (uint8_t)(i == 1 ? 1 : 0);
    st.front_cw = i & 1;
    st.ztest = i != 0;
    st.zfunc = (uint8_t)(i == 2 ? 7 : i == 3 ? 4 : 1);
    st.zwrite = i != 4;
    st.blend_en = i >= 2;
    st.srcc = 6;
    st.dstc = 7;
    st.opc = (uint8_t)(i == 5 ? 2 : 0);
    st.srca = 1;
    st.dsta = 7;
    st.opa = 0;
    st.wmask = (uint8_t)(i == 4 ? 0x7 : 0xf);
    st.sten = i == 3 || i == 5;
    st.sfront.func = 3;
    st.sfront.ref = 4;
    st.sfront.zpass = 3;
    st.sfront.zfail = 6;
    st.sfront.fail = 7;
    st.sback = st.sfront;
    st.sback.zpass = 2;
    st.discard = i == 5;
    st.zout = i == 3;
    st.scissor_en = i == 1;
    st.sx0 = 10;
    st.sy0 = 5;
    st.sx1 = 150;
    st.sy1 = 90;
    job.states.push_back(st);
  }
  job.desc.st_count = (uint16_t)job.states.size();

  uint32_t seq = 1;
  for (int n = 0; n < triangles; n++) {
    seq += 1 + rng() % 3;
    InputBeat t = random_triangle(rng, seq, job.desc.width, job.desc.height);
    t.state = (uint8_t)(rng() % job.states.size());
    job.stream[rng() % insts].push_back(t);
  }
  for (int i = 0; i < insts; i++) {
    InputBeat end;
    end.marker = true;
    end.last = true;
    end.seq = seq + 1;
    job.stream[i].push_back(end);
  }
  job.cuts = {seq / 3, 2 * seq / 3};
  return job;
}

void test_lists(uint32_t seed, int insts) {
  Job job = random_job(seed, insts, 150);
  RefModel model(job);
  model.run();
  const JobDesc &d = job.desc;

  // Expected (binner, epoch, tile) -> seq set from coverage
  int missing = 0, bad_order = 0, bad_ref = 0, duplicates = 0;
  for (const Fragment &f : model.accepted()) {
    Setup s = triangle_setup(f.tri, job.states[f.tri.state], d.width, d.height);
    if (s.culled) continue;
    int epoch = 0;
    while (epoch < (int)job.cuts.size() && f.seq >= job.cuts[epoch]) epoch++;
    const BinnerEpoch &be = model.binned(f.instance, epoch);
    for (int py = s.pixel_box.y0; py <= s.pixel_box.y1; py++)
      for (int px = s.pixel_box.x0; px <= s.pixel_box.x1; px++) {
        bool covered = false;
        for (int k = 0; k < 4; k++) covered |= sample_covered(s, px, py, k);
        if (!covered) continue;
        auto it = be.lists.find(256 * (py >> 5) + (px >> 5));
        bool found = false;
        if (it != be.lists.end())
          for (const ListEntry &e : it->second) found |= e.seq == f.seq;
        if (!found) missing++;
      }
  }
  for (int i = 0; i < insts; i++)
    for (int e = 0; e < model.epochs(); e++) {
      const BinnerEpoch &be = model.binned(i, e);
      for (const auto &list : be.lists) {
        std::set<uint32_t> seen;
        for (size_t k = 0; k < list.second.size(); k++) {
          const ListEntry &entry = list.second[k];
          if (k && entry.seq <= list.second[k - 1].seq) bad_order++;
          if (!seen.insert(entry.seq).second) duplicates++;
          uint32_t block = entry.ref >> 3, slot = entry.ref & 7;
          if (block >= be.blocks.size() || slot >= be.blocks[block].tri_words.size()) bad_ref++;
        }
      }
      for (const PrimBlock &b : be.blocks)
        if (b.tri_words.empty() || b.tri_words.size() > 8 || b.verts.empty() || b.verts.size() > 10) bad_ref++;
    }
  std::string tag = " (seed " + std::to_string(seed) + ", " + std::to_string(insts) + " instances)";
  expect(missing == 0, "covered tiles are in the binner's list" + tag);
  expect(bad_order == 0 && duplicates == 0, "lists increase without repeats" + tag);
  expect(bad_ref == 0, "references and blocks are valid" + tag);
}

// -----------------------------------------------------------------------------
// Image independent of the shader return order
// -----------------------------------------------------------------------------
struct Dispatched {
  RefModel::QuadWork work;
  uint32_t position;
};

bool images_equal(const RefModel &a, const RefModel &b, int width, int height) {
  for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++)
      for (int s = 0; s < 4; s++)
        if (a.color_sample(x, y, s) != b.color_sample(x, y, s) || a.zs_sample(x, y, s) != b.zs_sample(x, y, s))
          return false;
  return true;
}

void test_return_order(uint32_t seed) {
  Job job = random_job(seed, 1, 120);
  RefModel ordered(job);
  ordered.run();

  // Dispatch in sequence order, return in a random order, retire under the
  // per-position rule of the ordered retire
  std::vector<Dispatched> flight;
  for (const Fragment &f : ordered.accepted())
    for (const RefModel::QuadWork &q : ordered.quads_of(f))
      flight.push_back({q, (uint32_t)(q.y / 2) * 4096u + (uint32_t)(q.x / 2)});
  std::mt19937 rng(seed * 7 + 1);
  std::vector<size_t> returns(flight.size());
  for (size_t i = 0; i < returns.size(); i++) returns[i] = i;
  std::shuffle(returns.begin(), returns.end(), rng);

  std::map<uint32_t, std::vector<size_t>> chains;
  for (size_t i = 0; i < flight.size(); i++) chains[flight[i].position].push_back(i);
  std::map<uint32_t, size_t> head;
  std::vector<bool> returned(flight.size(), false);

  auto shade = [&](const RefModel::QuadWork &q, PixelShade out[4]) {
    bool discards = job.states[q.state].discard;
    for (int p = 0; p < 4; p++)
      out[p] = shade_pixel(job.shader, q.seq, q.state, discards, q.x + (p & 1), q.y + (p >> 1));
  };

  RefModel retired(job);
  RefModel unordered(job);
  for (size_t index : returns) {
    PixelShade out[4];
    shade(flight[index].work, out);
    unordered.apply_quad(flight[index].work, out);

    returned[index] = true;
    uint32_t position = flight[index].position;
    std::vector<size_t> &chain = chains[position];
    size_t &at = head[position];
    while (at < chain.size() && returned[chain[at]]) {
      shade(flight[chain[at]].work, out);
      retired.apply_quad(flight[chain[at]].work, out);
      at++;
    }
  }
  expect(images_equal(ordered, retired, job.desc.width, job.desc.height),
         "ordered retire matches sequence order, seed " + std::to_string(seed));
  std::printf("return order seed %u: %zu quads, unordered retire %s\n", seed, flight.size(),
              images_equal(ordered, unordered, job.desc.width, job.desc.height) ? "matches (weak scene)"
                                                                                 : "differs as expected");
}

// -----------------------------------------------------------------------------
// Directed checks
// -----------------------------------------------------------------------------
void test_ownership() {
  for (int insts : {1, 2, 4}) {
    std::set<std::pair<int, uint32_t>> seen;
    bool unique = true;
    for (int ty = 0; ty < 256; ty++)
      for (int tx = 0; tx < 256; tx++)
        unique &= seen.insert({tile_owner(insts, tx, ty), tile_order(insts, tx, ty)}).second;
    expect(unique, "tile order is one to one for " + std::to_string(insts) + " instances");
  }
  expect(tile_owner(4, 3, 2) == 1 && tile_order(4, 3, 2) == 129, "four-instance owner and order");
  expect(tile_owner(2, 3, 2) == 1 && tile_order(2, 3, 2) == 257, "two-instance owner and order");
}

void test_packing_and_errors() {
  Job job;
  job.desc.width = 64;
  job.desc.height = 64;
  job.states.resize(2);
  job.desc.st_count = 2;

  // A strip of 12 triangles: 8 fit one block by vertex reuse, a new block follows
  std::vector<Vertex> strip;
  for (int k = 0; k < 14; k++) strip.push_back(vtx(256 * 4 * (k / 2), 256 * 8 * (k % 2), 100));
  uint32_t seq = 10;
  for (int k = 0; k < 12; k++) job.stream[0].push_back(tri(seq += 2, 0, strip[k], strip[k + 1], strip[k + 2]));
  job.stream[0].push_back(tri(seq, 0, strip[0], strip[1], strip[2]));      // not increasing
  job.stream[0].push_back(tri(seq + 1, 5, strip[0], strip[1], strip[2]));  // state out of range
  InputBeat marker;
  marker.marker = true;
  marker.seq = seq + 10;
  job.stream[0].push_back(marker);
  job.stream[0].push_back(tri(seq + 5, 0, strip[0], strip[1], strip[2]));  // below the marker
  marker.seq = seq + 8;
  job.stream[0].push_back(marker);                                          // marker not above
  job.stream[0].push_back(tri(seq + 11, 0, strip[0], strip[1], strip[2]));
  job.stream[0].back().last = true;
  job.stream[0].push_back(tri(seq + 12, 0, strip[0], strip[1], strip[2]));  // next frame
  RefModel model(job);
  model.run();
  const BinnerEpoch &be = model.binned(0, 0);
  expect(be.blocks.size() == 2 && be.blocks[0].tri_words.size() == 8 && be.blocks[0].verts.size() == 10,
         "strip packs eight triangles and ten vertices in the first block");
  expect(be.blocks.size() == 2 && be.blocks[1].tri_words.size() == 5, "the rest opens a second block");
  expect(model.errors(0).seq_drops == 3 && model.errors(0).state_drops == 1, "input errors are counted");
  expect(model.accepted().size() == 13, "dropped beats are not rendered, TLAST ends the frame");

  // Front-facing flag and the primitive word
  uint32_t word = be.blocks[0].tri_words[0];
  expect((word & 0xff) == 0 && ((word >> 9) & 15) == 0 && ((word >> 13) & 15) == 1 && ((word >> 17) & 15) == 2,
         "triangle word holds state and local indices");
}

// -----------------------------------------------------------------------------
// FP16 rounding at binade boundaries
// -----------------------------------------------------------------------------
// For every biased exponent E the largest code T = (E << 10) | 0x3ff is odd, so
// T plus half an ulp ties up into the next binade. At E = 30 that is 65520,
// which overflows to infinity.
void test_fp16_binades() {
  const uint16_t quarter_codes[5] = {0x0000, 0x3400, 0x3800, 0x3a00, 0x3c00};
  for (int exponent = 0; exponent <= 30; exponent++) {
    uint16_t top = (uint16_t)((exponent << 10) | 0x3ff);
    int ulp_exp = std::max(exponent, 1) - 25;
    uint16_t ulp = (uint16_t)(ulp_exp < -14 ? 1u << (ulp_exp + 24) : (ulp_exp + 15) << 10);
    float top_value = std::ldexp((float)(exponent ? 0x7ff : 0x3ff), ulp_exp);

    for (uint16_t sign : {0, 0x8000}) {
      for (int quarters = 0; quarters <= 4; quarters++) {
        uint16_t want = (uint16_t)(sign | (quarters >= 2 ? top + 1 : top));
        float value = top_value + std::ldexp((float)quarters, ulp_exp - 2);
        std::string tag = "E=" + std::to_string(exponent) + " +" + std::to_string(quarters) +
                          "/4 ulp sign " + std::to_string(sign >> 15);
        expect(f32_to_f16(sign ? -value : value) == want, "f32_to_f16 " + tag);

        // Same value through the blend: top * ONE + ulp * CONST_ALPHA
        uint16_t src[4] = {(uint16_t)(sign | top), 0, 0, 0};
        uint16_t dst[4] = {(uint16_t)(sign | ulp), 0, 0, 0};
        uint16_t cst[4] = {0, 0, 0, quarter_codes[quarters]};
        expect(blend_channel16(0, 1, 12, 0, src, dst, cst) == want, "blend add " + tag);

        // From above: (top + 1) * ONE - ulp * CONST_ALPHA
        uint16_t above[4] = {(uint16_t)(sign | (top + 1)), 0, 0, 0};
        uint16_t want_below = (uint16_t)(sign | (quarters <= 2 ? top + 1 : top));
        if (exponent < 30)
          expect(blend_channel16(1, 1, 12, 0, above, dst, cst) == want_below, "blend subtract " + tag);
      }

      // Resolve of top and top + 1 mixed: quarter, half and three quarters of an ulp
      for (int high = 0; high <= 4; high++) {
        uint64_t samples[4];
        for (int k = 0; k < 4; k++) samples[k] = (uint64_t)(sign | (k < high ? top + 1 : top));
        uint16_t want = (uint16_t)(sign | (high >= 2 ? top + 1 : top));
        if (exponent == 30 && high > 0) want = (uint16_t)(sign | 0x7c00);
        expect((uint16_t)resolve_rgba16f(samples) == want,
               "resolve E=" + std::to_string(exponent) + " high " + std::to_string(high));
      }
    }
  }
  expect(f32_to_f16(std::ldexp(2047.75f, -24)) == 0x0800, "2047.75 x 2^-24 rounds to 0x0800");
  expect(f32_to_f16(65519.0f) == 0x7bff && f32_to_f16(65520.0f) == 0x7c00, "overflow at 65520");
}

void test_scene_files(const std::string &dir) {
  DIR *folder = opendir(dir.c_str());
  if (!folder) {
    expect(false, "scene folder " + dir);
    return;
  }
  std::vector<std::string> names;
  while (dirent *entry = readdir(folder)) {
    std::string name = entry->d_name;
    if (name.size() > 4 && name.substr(name.size() - 4) == ".txt") names.push_back(name);
  }
  closedir(folder);
  std::sort(names.begin(), names.end());
  for (const std::string &name : names) {
    Job job;
    std::string error;
    bool loaded = load_scene(dir + "/" + name, job, error);
    expect(loaded, "scene " + name + " " + error);
    if (!loaded) continue;
    RefModel model(job);
    model.run();
    size_t entries = 0;
    for (int i = 0; i < job.desc.insts; i++)
      for (int e = 0; e < model.epochs(); e++)
        for (const auto &list : model.binned(i, e).lists) entries += list.second.size();
    uint64_t hash = 1469598103934665603ull;
    for (int y = 0; y < job.desc.height; y++)
      for (int x = 0; x < job.desc.width; x++) hash = (hash ^ model.resolved(x, y)) * 1099511628211ull;
    std::printf("scene %-24s %3zu triangles %4zu list entries, image %016llx\n", name.c_str(),
                model.accepted().size(), entries, (unsigned long long)hash);
  }
}

// -----------------------------------------------------------------------------
// Event counts and tile commands
// -----------------------------------------------------------------------------
// Two instances on a 4x2-tile target, one triangle per cull reason, one
// dropped beat and a cut after the first binned triangle.
void test_event_counts() {
  Job job;
  job.desc.width = 128;
  job.desc.height = 64;
  job.desc.insts = 2;
  job.desc.flags = kFlagStoreColor;
  StateEntry plain, back;
  back.cull = 1;
  back.front_cw = true;
  job.states = {plain, back};
  job.desc.st_count = 2;

  // Tile (0, 0) only, then tiles (2, 0) to (3, 1)
  job.stream[0].push_back(tri(1, 0, vtx(256, 256), vtx(4096, 256), vtx(256, 4096)));
  job.stream[0].push_back(tri(5, 0, vtx(256, 256), vtx(512, 512), vtx(1024, 1024)));      // zero area
  job.stream[0].push_back(tri(6, 1, vtx(256, 256), vtx(256, 4096), vtx(4096, 256)));      // back facing
  job.stream[0].push_back(tri(4, 0, vtx(256, 256), vtx(4096, 256), vtx(256, 4096)));      // dropped
  job.stream[1].push_back(tri(2, 0, vtx(-4096, 256), vtx(-256, 256), vtx(-256, 4096)));   // empty box
  job.stream[1].push_back(tri(3, 0, vtx(17000, 256), vtx(32512, 256), vtx(17000, 16000)));
  InputBeat end0, end1;
  end0.marker = end1.marker = end0.last = end1.last = true;
  end0.seq = 7;
  end1.seq = 8;
  job.stream[0].push_back(end0);
  job.stream[1].push_back(end1);
  job.cuts = {2};

  RefModel model(job);
  model.run();
  const EventCounts &a = model.events(0), &b = model.events(1);
  expect(a.triangles == 4 && a.markers == 1 && a.dropped == 1 && a.accepted == 3, "counts: instance 0 input");
  expect(a.culled_area == 1 && a.culled_facing == 1 && a.culled_guard == 0 && a.binned == 1, "counts: instance 0 culls");
  expect(b.culled_guard == 1 && b.culled_scissor == 0 && b.binned == 1 && a.tile_refs == 1,
         "counts: instance 1 culls and references");
  expect(a.list_blocks == 1 && a.prim_blocks == 1, "counts: blocks");
  expect(a.partial_renders == 1 && b.partial_renders == 1, "counts: partial renders");

  // Epoch 0 touches tile (0, 0) of owner 0, epoch 1 touches tiles of both owners
  std::vector<TileCommand> first = model.tile_commands(0, 0);
  expect(first.size() == 1 && first[0].tile == 0 && first[0].partial && !first[0].color_load && first[0].last,
         "tile commands: partial render");
  std::vector<TileCommand> last = model.tile_commands(0, 1);
  expect(last.size() == 4 && !last[0].touched && last.back().touched && last.back().last,
         "tile commands: untouched tiles first in the final render");
  bool reloaded = false;
  for (const TileCommand &c : last) reloaded |= c.tile == 0 && c.color_load;
  expect(reloaded, "tile commands: a tile stored by a partial render is loaded");
  expect(a.tiles_rendered == 5 && a.tiles_loaded == 1 && a.color_loaded == 1 && a.tiles_cleared == 4 &&
             a.tiles_stored == 5,
         "counts: instance 0 tiles");
  expect(b.tiles_rendered == 4 && b.tiles_touched > 0, "counts: instance 1 tiles");
  expect(a.quads + b.quads > 0, "counts: quads");

  // Two-byte entries fill 62 per block; a three-byte entry does not straddle
  std::vector<ListEntry> list;
  for (uint32_t k = 0; k < 124; k++) list.push_back({k, k});
  expect(list_blocks_of(list) == 2, "list blocks: two full blocks");
  list.push_back({124 + 200, 124});
  expect(list_blocks_of(list) == 3, "list blocks: an entry that does not fit opens a block");
}

}  // namespace

int main(int argc, char **argv) {
  std::string cases = argc > 1 ? argv[1] : "dv/tests/cases";
  for (uint32_t seed = 1; seed <= 4; seed++) test_watertight(seed);
  for (uint32_t seed = 1; seed <= 3; seed++) test_conservative(seed);
  for (uint32_t seed = 1; seed <= 3; seed++) test_depth_plane(seed);
  for (uint32_t seed = 1; seed <= 4; seed++)
    for (int insts : {1, 2, 4}) test_lists(seed, insts);
  for (uint32_t seed = 1; seed <= 6; seed++) test_return_order(seed);
  test_ownership();
  test_packing_and_errors();
  test_fp16_binades();
  test_event_counts();
  test_scene_files(cases);

  if (failures) {
    std::printf("FAIL qm_model: %d of %d checks failed\n", failures, checks);
    return 1;
  }
  std::printf("PASS qm_model: %d checks\n", checks);
  return 0;
}
