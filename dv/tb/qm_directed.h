// =============================================================================
// qm_directed.h : directed top-level scenes and their checks
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "qm_axi_dram.h"
#include "qm_ref.h"
#include "qm_scene_gen.h"

namespace qm {

// Pixel rectangle with corners on pixel corners, so no sample lies on its
// border. x1 and y1 are exclusive.
struct PixelRect {
  int x0, y0, x1, y1;
  bool holds(int x, int y) const { return x >= x0 && x < x1 && y >= y0 && y < y1; }
};

// -----------------------------------------------------------------------------
// Watertight meshes and fans
// -----------------------------------------------------------------------------
struct MeshBuilder {
  std::mt19937_64 rng;
  std::vector<InputBeat> triangles;

  explicit MeshBuilder(uint64_t seed) : rng(seed) {}

  int32_t pick(int32_t lo, int32_t hi) { return lo + (int32_t)(rng() % (uint64_t)(hi - lo + 1)); }

  void add(const Vertex &a, const Vertex &b, const Vertex &c) {
    InputBeat t;
    t.v[0] = a;
    t.v[1] = b;
    t.v[2] = c;
    if (rng() & 1) std::swap(t.v[1], t.v[2]);  // both windings, no culling
    triangles.push_back(t);
  }

  Vertex at(int32_t x, int32_t y) {
    Vertex v;
    v.x = x;
    v.y = y;
    v.z = (uint32_t)(rng() & 0xffffff);
    return v;
  }

  // Grid lines on 8x8-block and tile corners, with one line at a sample
  // coordinate between each pair (offsets of sample s along one axis)
  std::vector<int32_t> lines(int from, int to, const int *offsets) {
    std::vector<int32_t> out{256 * from};
    for (int p = from + 1; p < to; p++) {
      if (p % 8 == 0) out.push_back(256 * p);
      if (p % 8 == 4) out.push_back(256 * p + 16 * offsets[rng() % 4]);
    }
    out.push_back(256 * to);
    return out;
  }

  // A grid of cells split along either diagonal. Inner vertices stay on the
  // lines, move by up to a quarter of the smaller gap or snap to a sample
  // position nearby. Border vertices slide along the border only.
  void mesh(const PixelRect &r) {
    std::vector<int32_t> xs = lines(r.x0, r.x1, kSampleX), ys = lines(r.y0, r.y1, kSampleY);
    size_t nx = xs.size(), ny = ys.size();
    std::vector<Vertex> grid(nx * ny);
    for (size_t j = 0; j < ny; j++)
      for (size_t i = 0; i < nx; i++) {
        int32_t x = xs[i], y = ys[j];
        bool left = i == 0, right = i == nx - 1, top = j == 0, bottom = j == ny - 1;
        int32_t gx = (i > 0 && i < nx - 1) ? std::min(xs[i] - xs[i - 1], xs[i + 1] - xs[i]) / 4 : 0;
        int32_t gy = (j > 0 && j < ny - 1) ? std::min(ys[j] - ys[j - 1], ys[j + 1] - ys[j]) / 4 : 0;
        int kind = (int)(rng() % 4);
        if (kind == 1) {
          if (!left && !right) x += pick(-gx, gx);
          if (!top && !bottom) y += pick(-gy, gy);
        } else if (kind == 2) {
          int s = (int)(rng() % 4);
          int32_t sx = 256 * (x >> 8) + 16 * kSampleX[s], sy = 256 * (y >> 8) + 16 * kSampleY[s];
          if (!left && !right && std::abs(sx - x) <= gx) x = sx;
          if (!top && !bottom && std::abs(sy - y) <= gy) y = sy;
        }
        grid[j * nx + i] = at(x, y);
      }
    for (size_t j = 0; j + 1 < ny; j++)
      for (size_t i = 0; i + 1 < nx; i++) {
        const Vertex &a = grid[j * nx + i], &b = grid[j * nx + i + 1];
        const Vertex &c = grid[(j + 1) * nx + i + 1], &d = grid[(j + 1) * nx + i];
        if (rng() & 1) {
          add(a, b, c);
          add(a, c, d);
        } else {
          add(a, b, d);
          add(b, c, d);
        }
      }
  }

  // A fan from an inner centre to points walked clockwise around the border,
  // the four corners included
  void fan(const PixelRect &r, int32_t cx, int32_t cy) {
    int32_t x0 = 256 * r.x0, y0 = 256 * r.y0, x1 = 256 * r.x1, y1 = 256 * r.y1;
    std::vector<Vertex> rim;
    auto side = [&](int32_t ax, int32_t ay, int32_t bx, int32_t by) {
      int32_t length = std::abs(bx - ax) + std::abs(by - ay);
      int32_t dx = bx > ax ? 1 : bx < ax ? -1 : 0, dy = by > ay ? 1 : by < ay ? -1 : 0;
      for (int32_t step = 0; step < length;) {
        rim.push_back(at(ax + dx * step, ay + dy * step));
        step += pick(256, 12 * 256);
        // Some rim points at a sample coordinate along the side
        if (step < length && rng() % 3 == 0) {
          int s = (int)(rng() % 4);
          int32_t px = ax + dx * step, py = ay + dy * step;
          int32_t snapped = dx ? 256 * (px >> 8) + 16 * kSampleX[s] : 256 * (py >> 8) + 16 * kSampleY[s];
          int32_t along = dx ? (snapped - ax) * dx : (snapped - ay) * dy;
          if (along > 0 && along < length) step = std::max(step, along);
        }
      }
    };
    side(x0, y0, x1, y0);
    side(x1, y0, x1, y1);
    side(x1, y1, x0, y1);
    side(x0, y1, x0, y0);
    Vertex centre = at(cx, cy);
    for (size_t k = 0; k < rim.size(); k++) add(centre, rim[k], rim[(k + 1) % rim.size()]);
  }
};

// Regions of the watertight target. The mesh crosses tile and block corners,
// the fans meet at a tile corner, a block corner and a sample position.
inline std::vector<PixelRect> watertight_regions() {
  return {{3, 5, 133, 150}, {133, 5, 221, 70}, {133, 70, 180, 150}, {180, 70, 221, 150}};
}

inline Job watertight_scene(uint64_t seed, int insts, bool blend) {
  std::vector<PixelRect> regions = watertight_regions();
  MeshBuilder build(seed);
  build.mesh(regions[0]);
  build.fan(regions[1], 160 * 256, 32 * 256);
  build.fan(regions[2], 152 * 256, 104 * 256);
  build.fan(regions[3], 200 * 256 + 16 * kSampleX[0], 110 * 256 + 16 * kSampleY[0]);
  std::shuffle(build.triangles.begin(), build.triangles.end(), build.rng);

  Job job;
  job.desc.width = 224;
  job.desc.height = 160;
  job.desc.insts = (uint8_t)insts;
  job.desc.format = blend ? kFormatRgba16f : kFormatRgba8;
  job.desc.flags = kFlagStoreColor | kFlagStoreSamp | kFlagStoreZs;
  job.desc.clear = 0;
  job.desc.zclear = 0x800000;
  job.desc.sclear = 0x40;
  job.desc.window = 1u << 20;
  job.shader.seed = seed;
  if (blend) {
    // 0.25 in every channel, exact in fp16, so the samples count the writes
    job.shader.color_min = job.shader.color_max = 0.25f;
    job.shader.alpha_min = job.shader.alpha_max = 0.25f;
  }

  // Stencil test always passes and increments
  StateEntry st;
  st.sten = true;
  for (StencilFace *face : {&st.sfront, &st.sback}) {
    face->func = 7;
    face->zpass = 3;
    face->wmask = 0xff;
  }
  st.blend_en = blend;
  st.srcc = st.dstc = st.srca = st.dsta = 1;
  st.opc = st.opa = 0;
  job.states.push_back(st);
  job.desc.st_count = 1;

  uint32_t seq = 1;
  for (InputBeat &t : build.triangles) {
    t.seq = seq;
    seq += 1 + (uint32_t)(build.rng() % 2);
    job.stream[build.rng() % (uint64_t)insts].push_back(t);
  }
  for (int i = 0; i < insts; i++) {
    InputBeat end;
    end.marker = true;
    end.last = true;
    end.seq = seq + (uint32_t)i;
    job.stream[i].push_back(end);
  }
  return job;
}

// Every sample inside a region counts exactly one write, every other none,
// read from the stored D24S8 and, with the blend, color samples
inline void check_watertight(const Dram &dram, const JobDesc &d, bool blend, std::vector<std::string> &errors) {
  std::vector<PixelRect> regions = watertight_regions();
  uint64_t inside = 0, once = 0, none = 0, more = 0, outside_written = 0;
  uint32_t tile_bytes = d.format == kFormatRgba8 ? 16384 : 32768, bpp = d.format == kFormatRgba8 ? 4 : 8;
  uint64_t quarter = 0x3400340034003400ull, half = 0x3800380038003800ull;
  for (int y = 0; y < d.height; y++)
    for (int x = 0; x < d.width; x++) {
      bool in = false;
      for (const PixelRect &r : regions) in |= r.holds(x, y);
      uint64_t tile = 256ull * (y >> 5) + (x >> 5);
      for (int s = 0; s < 4; s++) {
        uint64_t element = 4ull * (32 * (y & 31) + (x & 31)) + s;
        int count = (int)(dram.read_le(d.zs_addr + tile * 16384 + element * 4 + 3, 1)) - d.sclear;
        if (blend) {
          uint64_t color = dram.read_le(d.samp_addr + tile * tile_bytes + element * bpp, (int)bpp);
          int by_color = color == 0 ? 0 : color == quarter ? 1 : color == half ? 2 : 3;
          if (by_color != count) {
            char text[160];
            std::snprintf(text, sizeof text, "watertight (%d, %d) sample %d: stencil counts %d, color %016llx", x,
                          y, s, count, (unsigned long long)color);
            if (errors.size() < 60) errors.push_back(text);
          }
        }
        if (in) {
          inside++;
          once += count == 1;
          none += count == 0;
          more += count > 1;
          if (count != 1 && errors.size() < 60) {
            char text[120];
            std::snprintf(text, sizeof text, "watertight (%d, %d) sample %d inside counts %d", x, y, s, count);
            errors.push_back(text);
          }
        } else if (count != 0) {
          outside_written++;
          if (errors.size() < 60) {
            char text[120];
            std::snprintf(text, sizeof text, "watertight (%d, %d) sample %d outside counts %d", x, y, s, count);
            errors.push_back(text);
          }
        }
      }
    }
  std::printf("watertight: %llu samples inside, %llu counted once, %llu none, %llu more than once, %llu outside "
              "written\n",
              (unsigned long long)inside, (unsigned long long)once, (unsigned long long)none,
              (unsigned long long)more, (unsigned long long)outside_written);
}

// -----------------------------------------------------------------------------
// Streams for the partial-render tests
// -----------------------------------------------------------------------------
// Triangles of a random scene in their order, without markers
inline std::vector<InputBeat> scene_triangles(const Job &job) {
  std::vector<InputBeat> out;
  for (int i = 0; i < kMaxInstances; i++)
    for (const InputBeat &beat : job.stream[i])
      if (!beat.marker) out.push_back(beat);
  std::sort(out.begin(), out.end(), [](const InputBeat &a, const InputBeat &b) { return a.seq < b.seq; });
  return out;
}

inline void end_streams(Job &job, uint32_t seq) {
  for (int i = 0; i < job.desc.insts; i++) {
    InputBeat end;
    end.marker = true;
    end.last = true;
    end.seq = seq + (uint32_t)i;
    job.stream[i].push_back(end);
  }
}

// Instance 1 takes sequence numbers in short runs, 300 apart, and jumps to
// each run with a marker far beyond its last triangle
inline Job marker_jump_scene(uint64_t seed, int insts, int triangles) {
  Job job = random_scene(seed, 1, triangles, 256, 192, kFormatRgba8);
  std::vector<InputBeat> list = scene_triangles(job);
  job.desc.insts = (uint8_t)insts;
  for (auto &stream : job.stream) stream.clear();
  std::mt19937_64 rng(seed ^ 0x3c3c);
  uint32_t seq = 0;
  for (InputBeat &t : list) {
    t.seq = ++seq;
    bool run = seq % 300 >= 200 && seq % 300 < 240;
    int owner = run ? 1 : insts == 2 ? 0 : (int)(rng() % 3 == 0 ? 0 : 2 + rng() % (uint64_t)(insts - 2));
    if (run && seq % 300 == 200) {
      InputBeat marker;
      marker.marker = true;
      marker.seq = seq - 1;
      job.stream[1].push_back(marker);
    }
    job.stream[owner].push_back(t);
  }
  end_streams(job, seq + 1);
  return job;
}

// Every instance gets the same triangles in the same cycles, so their
// binners fill the rings alike and reach the watermark together. Sequence
// numbers start at 200, so first entries take two-byte deltas everywhere.
inline Job lockstep_scene(uint64_t seed, int triangles, int width, int height) {
  Job job = random_scene(seed, 1, triangles, width, height, kFormatRgba8);
  std::vector<InputBeat> list = scene_triangles(job);
  job.desc.insts = 4;
  for (auto &stream : job.stream) stream.clear();
  uint32_t seq = 200;
  for (InputBeat &t : list) {
    for (int i = 0; i < 4; i++) {
      t.seq = seq + (uint32_t)i;
      job.stream[i].push_back(t);
    }
    seq += 4;
  }
  end_streams(job, seq);
  return job;
}

// Small triangles spread over a wide, short target, so that quads of three
// and more tiles are at the shader together
inline Job slot_wait_scene(uint64_t seed, int triangles) {
  std::mt19937_64 rng(seed);
  Job job;
  job.desc.width = 256;
  job.desc.height = 64;
  job.desc.insts = 1;
  job.desc.flags = kFlagStoreColor | kFlagStoreSamp;
  job.desc.clear = 0x10203040;
  job.shader.seed = seed;
  gen_states(job, rng, 4);
  for (StateEntry &st : job.states) {
    st.cull = 0;
    st.scissor_en = st.ztest = st.sten = st.discard = st.zout = false;
  }
  uint32_t seq = 1;
  for (int n = 0; n < triangles; n++) {
    InputBeat t;
    t.seq = seq++;
    t.state = (uint8_t)(rng() % job.states.size());
    int32_t cx = (int32_t)(rng() % (256 * 256)), cy = (int32_t)(rng() % (64 * 256));
    for (Vertex &v : t.v)
      v = gen_vertex(rng, cx + (int32_t)(rng() % 1536) - 768, cy + (int32_t)(rng() % 1536) - 768);
    job.stream[0].push_back(t);
  }
  job.stream[0].back().last = true;
  return job;
}

// -----------------------------------------------------------------------------
// 8192x8192 with four instances
// -----------------------------------------------------------------------------
// Small triangles, a quarter of them on the last tile row and column, and
// one triangle that lists every tile but fails the depth test everywhere
inline Job target_8k_scene(uint64_t seed, int triangles) {
  Job job = random_scene(seed, 4, triangles, 8192, 8192, kFormatRgba8);
  job.desc.flags = kFlagStoreColor;
  job.desc.zclear = 0;
  std::mt19937_64 rng(seed ^ 0x8888);
  for (int i = 0; i < 4; i++)
    for (InputBeat &beat : job.stream[i]) {
      if (beat.marker) continue;
      for (int k = 1; k < 3; k++) {
        beat.v[k].x = beat.v[0].x + (beat.v[k].x - beat.v[0].x) / 256;
        beat.v[k].y = beat.v[0].y + (beat.v[k].y - beat.v[0].y) / 256;
      }
      if (rng() % 4 == 0) {
        // Onto the last tile row or column
        bool row = rng() & 1;
        int32_t from = row ? beat.v[0].y : beat.v[0].x;
        int32_t shift = 8164 * 256 + (int32_t)(rng() % 6000) - from;
        for (Vertex &v : beat.v) (row ? v.y : v.x) += shift;
      }
    }
  for (StateEntry &st : job.states) st.scissor_en = false;

  StateEntry hidden = job.states[0];
  hidden.cull = 0;
  hidden.ztest = true;
  hidden.zfunc = 1;  // LESS against a clear depth of 0
  hidden.sten = false;
  hidden.discard = hidden.zout = false;
  job.states.push_back(hidden);
  job.desc.st_count = (uint16_t)job.states.size();

  // The triangle over the whole target ends stream 0, one window above every
  // other end marker, so instance 0 takes it only after the others have
  // ended. It then falls in the final epoch. In an earlier epoch it would make
  // a partial render store samples and D24S8 for all 65,536 tiles and the
  // final render load them back, about 35 million cycles per instance.
  uint32_t last_end = 0;
  for (int i = 0; i < 4; i++) last_end = std::max(last_end, job.stream[i].back().seq);
  job.stream[0].pop_back();
  InputBeat marker;
  marker.marker = true;
  marker.seq = last_end + job.desc.window - 1;
  job.stream[0].push_back(marker);
  InputBeat cover = job.stream[0].front();
  cover.marker = false;
  cover.last = true;
  cover.seq = last_end + job.desc.window;
  cover.v[0].x = cover.v[0].y = -8192 * 256;
  cover.v[1].x = 32767 * 256;
  cover.v[1].y = -8192 * 256;
  cover.v[2].x = -8192 * 256;
  cover.v[2].y = 32767 * 256;
  cover.state = (uint8_t)(job.states.size() - 1);
  job.stream[0].push_back(cover);
  return job;
}

}  // namespace qm
