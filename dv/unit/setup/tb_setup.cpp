// =============================================================================
// tb_setup.cpp : qm_setup exactness, watertightness and depth
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vqm_setup.h"
#include "verilated.h"

typedef __int128 i128;
typedef std::vector<uint32_t> Bits;

// -----------------------------------------------------------------------------
// Record layouts
// -----------------------------------------------------------------------------
static const int PR_W = 350;
static const int BE_W = 423;
static const int SU_W = 586;

static const int KIND_TRI = 0;
static const int KIND_TILE_START = 1;
static const int KIND_TILE_END = 2;
static const int KIND_FRAME_END = 3;
static const int KIND_CUT_END = 4;

static const int PR_V0 = 3, PR_SEQ = 219, PR_STATE = 251, PR_FRONT = 259, PR_REF = 260;
static const int PR_TX0 = 292, PR_TY0 = 300, PR_TX1 = 308, PR_TY1 = 316;
static const int PR_CTX = 324, PR_TX = 326, PR_TY = 334, PR_FLAGS = 342;

static const int BE_SEQ = 3, BE_REF = 35, BE_BOX = 67, BE_E0 = 99;
static const int SU_CTX = 3, SU_TX = 5, SU_TY = 13, SU_SEQ = 21, SU_STATE = 53, SU_FRONT = 61;
static const int SU_FLAGS = 62, SU_E0 = 70, SU_ZA = 394, SU_ZB = 442, SU_ZC = 490;
static const int SU_ZMIN = 538, SU_ZMAX = 562;

static void put(Bits &b, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t m = 1u << (bit % 32);
    if ((v >> i) & 1)
      b[bit / 32] |= m;
    else
      b[bit / 32] &= ~m;
  }
}

static uint64_t get(const Bits &b, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((b[bit / 32] >> (bit % 32)) & 1) v |= (uint64_t)1 << i;
  }
  return v;
}

static int64_t sget(const Bits &b, int lsb, int width) {
  uint64_t v = get(b, lsb, width);
  if (width < 64 && ((v >> (width - 1)) & 1)) v |= ~(uint64_t)0 << width;
  return (int64_t)v;
}

template <typename W>
static void to_port(W &port, const Bits &b) {
  for (size_t i = 0; i < b.size(); i++) port[i] = b[i];
}

template <typename W>
static Bits from_port(const W &port, int width) {
  Bits b((width + 31) / 32);
  for (size_t i = 0; i < b.size(); i++) b[i] = port[i];
  if (width % 32) b.back() &= (1u << (width % 32)) - 1;
  return b;
}

// -----------------------------------------------------------------------------
// Reference: interface 10.2 and 10.5, written from the text
// -----------------------------------------------------------------------------
struct Tri {
  int64_t x[3], y[3];
  int64_t z[3];
};

struct EdgeRef {
  int64_t a, b, c;  // c biased, at the chosen origin
};

struct SetupRef {
  Tri t;  // after the exchange
  int64_t area;
  EdgeRef e[3];
  uint64_t za, zb, zc;
  int64_t zmin, zmax;
};

static i128 floor_div(i128 a, i128 b) {
  i128 q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static int64_t area_of(const Tri &t) {
  return (t.x[1] - t.x[0]) * (t.y[2] - t.y[0]) - (t.x[2] - t.x[0]) * (t.y[1] - t.y[0]);
}

static SetupRef setup_ref(const Tri &in, int otx, int oty) {
  SetupRef r;
  r.t = in;
  r.area = area_of(in);
  if (r.area < 0) {
    std::swap(r.t.x[1], r.t.x[2]);
    std::swap(r.t.y[1], r.t.y[2]);
    std::swap(r.t.z[1], r.t.z[2]);
    r.area = -r.area;
  }
  const Tri &t = r.t;
  static const int from[3] = {1, 2, 0}, to[3] = {2, 0, 1};
  int64_t ox = 8192 * (int64_t)otx, oy = 8192 * (int64_t)oty;
  for (int k = 0; k < 3; k++) {
    int a = from[k], b = to[k];
    EdgeRef &e = r.e[k];
    e.a = t.y[a] - t.y[b];
    e.b = t.x[b] - t.x[a];
    int64_t c = t.x[a] * t.y[b] - t.x[b] * t.y[a];
    bool tl = e.a > 0 || (e.a == 0 && e.b > 0);
    e.c = e.a * ox + e.b * oy + c - (tl ? 0 : 1);
  }
  int64_t dz1 = t.z[1] - t.z[0], dz2 = t.z[2] - t.z[0];
  i128 nx = (i128)r.e[1].a * dz1 + (i128)r.e[2].a * dz2;
  i128 ny = (i128)r.e[1].b * dz1 + (i128)r.e[2].b * dz2;
  i128 gx = floor_div(nx * ((i128)1 << 27), r.area);
  i128 gy = floor_div(ny * ((i128)1 << 27), r.area);
  i128 pc = ((i128)t.z[0] << 27) + gx * (ox - t.x[0]) + gy * (oy - t.y[0]);
  const uint64_t m48 = ((uint64_t)1 << 48) - 1;
  r.za = (uint64_t)floor_div(gx, 8) & m48;
  r.zb = (uint64_t)floor_div(gy, 8) & m48;
  r.zc = (uint64_t)floor_div(pc, 128) & m48;
  r.zmin = std::min({t.z[0], t.z[1], t.z[2]});
  r.zmax = std::max({t.z[0], t.z[1], t.z[2]});
  return r;
}

// Coverage of one sample straight from the vertices (10.2, 10.3)
static bool covered_ref(const Tri &in, int64_t sx, int64_t sy) {
  Tri t = in;
  if (area_of(t) < 0) {
    std::swap(t.x[1], t.x[2]);
    std::swap(t.y[1], t.y[2]);
  }
  static const int from[3] = {1, 2, 0}, to[3] = {2, 0, 1};
  for (int k = 0; k < 3; k++) {
    int a = from[k], b = to[k];
    int64_t A = t.y[a] - t.y[b], B = t.x[b] - t.x[a];
    i128 e = (i128)A * (sx - t.x[a]) + (i128)B * (sy - t.y[a]);
    bool tl = A > 0 || (A == 0 && B > 0);
    if (e - (tl ? 0 : 1) < 0) return false;
  }
  return true;
}

static const int SPX[4] = {6, 14, 2, 10};
static const int SPY[4] = {2, 6, 10, 14};

// -----------------------------------------------------------------------------
// Test bench
// -----------------------------------------------------------------------------
struct Item {
  int kind;
  bool render;
  Tri tri;
  int tx, ty;  // render tile
  int box[4];
  uint32_t seq, state, ref, ctx, flags, front;
  int group;  // fan or mesh index, -1 for none
};

struct Result {
  Item item;
  EdgeRef e[3];
  uint64_t za, zb, zc;
};

static std::mt19937_64 rng;
static int64_t rnd(int64_t lo, int64_t hi) {
  return lo + (int64_t)(rng() % (uint64_t)(hi - lo + 1));
}

static long checks = 0;
static long errors = 0;

static void fail(const char *what, const Item &it) {
  errors++;
  if (errors < 20)
    printf("ERROR %s: seq %u kind %d render %d tile (%d,%d) v (%ld,%ld) (%ld,%ld) (%ld,%ld)\n", what,
           it.seq, it.kind, it.render, it.tx, it.ty, (long)it.tri.x[0], (long)it.tri.y[0],
           (long)it.tri.x[1], (long)it.tri.y[1], (long)it.tri.x[2], (long)it.tri.y[2]);
}

static Bits pack_input(const Item &it) {
  Bits b((PR_W + 31) / 32, 0);
  put(b, 0, 3, it.kind);
  for (int k = 0; k < 3; k++) {
    put(b, PR_V0 + 72 * k, 24, (uint64_t)it.tri.x[k]);
    put(b, PR_V0 + 72 * k + 24, 24, (uint64_t)it.tri.y[k]);
    put(b, PR_V0 + 72 * k + 48, 24, (uint64_t)it.tri.z[k]);
  }
  put(b, PR_SEQ, 32, it.seq);
  put(b, PR_STATE, 8, it.state);
  put(b, PR_FRONT, 1, it.front);
  put(b, PR_REF, 32, it.ref);
  put(b, PR_TX0, 8, it.box[0]);
  put(b, PR_TY0, 8, it.box[1]);
  put(b, PR_TX1, 8, it.box[2]);
  put(b, PR_TY1, 8, it.box[3]);
  put(b, PR_CTX, 2, it.ctx);
  put(b, PR_TX, 8, it.tx);
  put(b, PR_TY, 8, it.ty);
  put(b, PR_FLAGS, 8, it.flags);
  return b;
}

static void check_edges(const Item &it, const Bits &b, int lsb, const SetupRef &r, Result &res) {
  for (int k = 0; k < 3; k++) {
    int base = lsb + 108 * k;
    res.e[k].a = sget(b, base, 26);
    res.e[k].b = sget(b, base + 26, 26);
    res.e[k].c = sget(b, base + 52, 56);
    checks++;
    if (res.e[k].a != r.e[k].a || res.e[k].b != r.e[k].b || res.e[k].c != r.e[k].c) {
      fail("edge", it);
      if (errors < 20)
        printf("  edge %d got %ld %ld %ld want %ld %ld %ld\n", k, (long)res.e[k].a,
               (long)res.e[k].b, (long)res.e[k].c, (long)r.e[k].a, (long)r.e[k].b,
               (long)r.e[k].c);
    }
  }
}

static void check_output(const Item &it, const Bits &b, std::vector<Result> &results) {
  Result res;
  res.item = it;
  checks++;
  if ((int)get(b, 0, 3) != it.kind) {
    fail("kind", it);
    return;
  }
  if (!it.render) {
    if (get(b, BE_SEQ, 32) != it.seq || get(b, BE_REF, 32) != it.ref) fail("bin header", it);
    if (it.kind != KIND_TRI) return;
    for (int k = 0; k < 4; k++)
      if ((int)get(b, BE_BOX + 8 * k, 8) != it.box[k]) fail("bin box", it);
    SetupRef r = setup_ref(it.tri, it.box[0] & ~7, it.box[1] & ~7);
    check_edges(it, b, BE_E0, r, res);
    return;
  }
  if (get(b, SU_CTX, 2) != it.ctx || (int)get(b, SU_TX, 8) != it.tx ||
      (int)get(b, SU_TY, 8) != it.ty || get(b, SU_SEQ, 32) != it.seq ||
      get(b, SU_STATE, 8) != it.state || get(b, SU_FRONT, 1) != it.front ||
      get(b, SU_FLAGS, 8) != it.flags)
    fail("render header", it);
  if (it.kind != KIND_TRI) return;
  SetupRef r = setup_ref(it.tri, it.tx, it.ty);
  check_edges(it, b, SU_E0, r, res);
  res.za = get(b, SU_ZA, 48);
  res.zb = get(b, SU_ZB, 48);
  res.zc = get(b, SU_ZC, 48);
  checks++;
  if (res.za != r.za || res.zb != r.zb || res.zc != r.zc) {
    fail("plane", it);
    if (errors < 20)
      printf("  got %012lx %012lx %012lx want %012lx %012lx %012lx\n", (long)res.za, (long)res.zb,
             (long)res.zc, (long)r.za, (long)r.zb, (long)r.zc);
  }
  if ((int64_t)get(b, SU_ZMIN, 24) != r.zmin || (int64_t)get(b, SU_ZMAX, 24) != r.zmax)
    fail("depth range", it);
  results.push_back(res);
}

// Coverage and depth of every sample of a rendered (primitive, tile), from the
// emitted edges and plane, against the vertices
static double worst = 0;

static void check_tile(const Result &res, std::vector<uint16_t> *count, int cx0, int cy0,
                       int cw) {
  const Item &it = res.item;
  Tri t = it.tri;
  int64_t area = area_of(t);
  if (area < 0) {
    std::swap(t.x[1], t.x[2]);
    std::swap(t.y[1], t.y[2]);
    std::swap(t.z[1], t.z[2]);
    area = -area;
  }
  static const int from[3] = {1, 2, 0}, to[3] = {2, 0, 1};
  for (int py = 0; py < 32; py++)
    for (int px = 0; px < 32; px++)
      for (int s = 0; s < 4; s++) {
        int64_t u = 16 * px + SPX[s], v = 16 * py + SPY[s];
        bool cov = true;
        for (int k = 0; k < 3; k++)
          if ((i128)res.e[k].c + (i128)res.e[k].a * 16 * u + (i128)res.e[k].b * 16 * v < 0)
            cov = false;
        int64_t sx = 8192 * (int64_t)it.tx + 16 * u, sy = 8192 * (int64_t)it.ty + 16 * v;
        checks++;
        if (cov != covered_ref(it.tri, sx, sy)) fail("coverage", it);
        if (!cov) continue;
        if (count) {
          int gx = 32 * it.tx + px - cx0, gy = 32 * it.ty + py - cy0;
          (*count)[((int64_t)gy * cw + gx) * 4 + s]++;
        }
        // Depth by the raster's formula
        uint64_t tt = (res.zc + res.za * (uint64_t)u + res.zb * (uint64_t)v) & ((1ull << 48) - 1);
        int64_t ts = (int64_t)(tt << 16) >> 16;
        int64_t z = (ts + (1 << 19)) >> 20;
        z = std::max<int64_t>(0, std::min<int64_t>(z, (1 << 24) - 1));
        i128 num = 0;
        for (int k = 0; k < 3; k++) {
          int a = from[k], b = to[k];
          i128 e = (i128)(t.y[a] - t.y[b]) * (sx - t.x[a]) + (i128)(t.x[b] - t.x[a]) * (sy - t.y[a]);
          num += e * t.z[k];
        }
        i128 diff = (i128)z * area - num;
        if (diff < 0) diff = -diff;
        checks++;
        if (diff > area) fail("depth bound", it);
        worst = std::max(worst, (double)diff / (double)area);
      }
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
static int64_t clamp24(int64_t v) {
  return std::max<int64_t>(-(1 << 23), std::min<int64_t>(v, (1 << 23) - 1));
}

static Tri random_tri(int mode) {
  Tri t;
  for (;;) {
    for (int k = 0; k < 3; k++) {
      switch (mode) {
        case 0:  // guard band
          t.x[k] = rnd(-(1 << 23), (1 << 23) - 1);
          t.y[k] = rnd(-(1 << 23), (1 << 23) - 1);
          break;
        case 1:  // small, near the first tiles
          t.x[k] = rnd(-4000, 40000);
          t.y[k] = rnd(-4000, 40000);
          break;
        case 2:  // on tile corners
          t.x[k] = 8192 * rnd(-2, 6);
          t.y[k] = 8192 * rnd(-2, 6);
          break;
        default:  // on sample positions
          t.x[k] = 256 * rnd(-8, 100) + 16 * SPX[k];
          t.y[k] = 256 * rnd(-8, 100) + 16 * SPY[(k + 1) & 3];
          break;
      }
      t.z[k] = rnd(0, 3) == 0 ? rnd(0, 1) * ((1 << 24) - 1) : rnd(0, (1 << 24) - 1);
    }
    if (mode == 0 && rnd(0, 2) == 0) {  // sliver through the target
      int64_t dx = rnd(-(1 << 22), 1 << 22), dy = rnd(-3, 3);
      if (rnd(0, 1)) std::swap(dx, dy);
      t.x[0] = rnd(0, 60000);
      t.y[0] = rnd(0, 60000);
      t.x[1] = clamp24(t.x[0] + dx);
      t.y[1] = clamp24(t.y[0] + dy);
      t.x[2] = clamp24(t.x[0] - dx + rnd(-2, 2));
      t.y[2] = clamp24(t.y[0] - dy + rnd(-2, 2));
    }
    if (area_of(t) != 0) return t;
  }
}

// Outline of a closed group, counter-clockwise or clockwise
static std::vector<std::pair<int64_t, int64_t>> outline;

// Closed convex fan around a center, sharing every inner edge
static std::vector<Tri> make_fan(int n, int64_t cx, int64_t cy, int64_t radius, bool snap) {
  outline.clear();
  std::vector<Tri> fan;
  std::vector<int64_t> ox, oy, oz;
  double phase = (double)rnd(0, 1000) / 1000.0;
  for (int i = 0; i < n; i++) {
    double ang = 2 * M_PI * (i + phase) / n;
    int64_t x = cx + (int64_t)llround(radius * cos(ang));
    int64_t y = cy + (int64_t)llround(radius * sin(ang));
    if (snap) {
      x = (x / 16) * 16;
      y = (y / 16) * 16;
    }
    ox.push_back(x);
    oy.push_back(y);
    outline.push_back({x, y});
    oz.push_back(rnd(0, (1 << 24) - 1));
  }
  int64_t cz = rnd(0, (1 << 24) - 1);
  for (int i = 0; i < n; i++) {
    int j = (i + 1) % n;
    Tri t;
    t.x[0] = cx;
    t.y[0] = cy;
    t.z[0] = cz;
    bool flip = rnd(0, 1);
    t.x[flip ? 2 : 1] = ox[i];
    t.y[flip ? 2 : 1] = oy[i];
    t.z[flip ? 2 : 1] = oz[i];
    t.x[flip ? 1 : 2] = ox[j];
    t.y[flip ? 1 : 2] = oy[j];
    t.z[flip ? 1 : 2] = oz[j];
    if (area_of(t) != 0) fan.push_back(t);
  }
  return fan;
}

// Eight spokes on the sample lattice of one sample index, so every spoke
// passes through samples shared by two triangles
static std::vector<Tri> make_star(int64_t cx, int64_t cy, int64_t r) {
  static const int dir[8][2] = {{1, 0}, {1, 1}, {0, 1}, {-1, 1}, {-1, 0}, {-1, -1}, {0, -1}, {1, -1}};
  outline.clear();
  std::vector<Tri> fan;
  int64_t cz = rnd(0, (1 << 24) - 1);
  std::vector<int64_t> oz(8);
  for (int i = 0; i < 8; i++) oz[i] = rnd(0, (1 << 24) - 1);
  for (int i = 0; i < 8; i++) {
    outline.push_back({cx + 256 * r * dir[i][0], cy + 256 * r * dir[i][1]});
    int j = (i + 1) % 8;
    Tri t;
    t.x[0] = cx;
    t.y[0] = cy;
    t.z[0] = cz;
    t.x[1] = cx + 256 * r * dir[i][0];
    t.y[1] = cy + 256 * r * dir[i][1];
    t.z[1] = oz[i];
    t.x[2] = cx + 256 * r * dir[j][0];
    t.y[2] = cy + 256 * r * dir[j][1];
    t.z[2] = oz[j];
    if (rnd(0, 1)) {
      std::swap(t.x[1], t.x[2]);
      std::swap(t.y[1], t.y[2]);
      std::swap(t.z[1], t.z[2]);
    }
    fan.push_back(t);
  }
  return fan;
}

// Regular mesh of split quads with jittered inner vertices
static std::vector<Tri> make_mesh(int64_t x0, int64_t y0, int64_t step, int n) {
  outline = {{x0, y0}, {x0 + n * step, y0}, {x0 + n * step, y0 + n * step}, {x0, y0 + n * step}};
  std::vector<int64_t> gx((n + 1) * (n + 1)), gy(gx.size()), gz(gx.size());
  for (int j = 0; j <= n; j++)
    for (int i = 0; i <= n; i++) {
      int idx = j * (n + 1) + i;
      bool inner = i > 0 && j > 0 && i < n && j < n;
      gx[idx] = x0 + step * i + (inner ? rnd(-step / 3, step / 3) : 0);
      gy[idx] = y0 + step * j + (inner ? rnd(-step / 3, step / 3) : 0);
      gz[idx] = rnd(0, (1 << 24) - 1);
    }
  std::vector<Tri> mesh;
  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) {
      int a = j * (n + 1) + i, b = a + 1, c = a + n + 1, d = c + 1;
      int quad[2][3] = {{a, b, d}, {a, d, c}};
      if (rnd(0, 1)) {
        quad[0][0] = a, quad[0][1] = b, quad[0][2] = c;
        quad[1][0] = b, quad[1][1] = d, quad[1][2] = c;
      }
      for (int h = 0; h < 2; h++) {
        Tri t;
        for (int k = 0; k < 3; k++) {
          t.x[k] = gx[quad[h][k]];
          t.y[k] = gy[quad[h][k]];
          t.z[k] = gz[quad[h][k]];
        }
        if (area_of(t) != 0) mesh.push_back(t);
      }
    }
  return mesh;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 10);
  rng.seed(seed);

  std::unique_ptr<Vqm_setup> top(new Vqm_setup);

  // Build the stimulus: phases of binning and render records, with tokens
  std::vector<std::vector<Item>> phases;
  std::vector<std::vector<Tri>> groups;
  std::vector<std::vector<std::pair<int64_t, int64_t>>> outlines;
  uint32_t seq = 1;
  auto tri_item = [&](const Tri &t, bool render, int tx, int ty, int group) {
    Item it{};
    it.kind = KIND_TRI;
    it.render = render;
    it.tri = t;
    it.tx = tx;
    it.ty = ty;
    it.group = group;
    it.seq = seq++;
    it.state = rnd(0, 255);
    it.ref = (uint32_t)rng();
    it.ctx = rnd(0, 3);
    it.flags = rnd(0, 255);
    it.front = rnd(0, 1);
    int64_t mnx = std::min({t.x[0], t.x[1], t.x[2]}), mxx = std::max({t.x[0], t.x[1], t.x[2]});
    int64_t mny = std::min({t.y[0], t.y[1], t.y[2]}), mxy = std::max({t.y[0], t.y[1], t.y[2]});
    auto tc = [](int64_t v) { return (int)std::max<int64_t>(0, std::min<int64_t>(255, (v >> 13))); };
    it.box[0] = tc(mnx);
    it.box[1] = tc(mny);
    it.box[2] = std::max(it.box[0], tc(mxx));
    it.box[3] = std::max(it.box[1], tc(mxy));
    return it;
  };
  auto token = [&](int kind, bool render) {
    Item it{};
    it.kind = kind;
    it.render = render;
    it.seq = seq++;
    it.ref = (uint32_t)rng();
    it.ctx = rnd(0, 3);
    it.tx = rnd(0, 255);
    it.ty = rnd(0, 255);
    it.flags = rnd(0, 255);
    it.group = -1;
    return it;
  };

  const int n_phases = 6;
  for (int p = 0; p < n_phases; p++) {
    bool render = p & 1;
    std::vector<Item> items;
    // Random triangles
    for (int i = 0; i < 400; i++) {
      Tri t = random_tri(i % 4);
      if (render) {
        if (rnd(0, 7) == 0) items.push_back(token(KIND_TILE_START, true));
        items.push_back(tri_item(t, true, rnd(0, 3), rnd(0, 3), -1));
        if (rnd(0, 7) == 0) items.push_back(token(KIND_TILE_END, true));
      } else {
        items.push_back(tri_item(t, false, 0, 0, -1));
      }
    }
    // Extremes: largest areas, area 1 slivers across the guard band
    for (int i = 0; i < 40; i++) {
      const int64_t lo = -(1 << 23), hi = (1 << 23) - 1;
      Tri t;
      if (i % 2 == 0) {
        int64_t xs[3] = {lo, hi, lo}, ys[3] = {lo, lo, hi};
        for (int k = 0; k < 3; k++) {
          t.x[k] = xs[k];
          t.y[k] = ys[k];
        }
      } else {
        int64_t y = rnd(0, 20000);
        int64_t xs[3] = {lo, hi, hi - 1}, ys[3] = {y, y + 1, y + 1};
        for (int k = 0; k < 3; k++) {
          t.x[k] = xs[k];
          t.y[k] = ys[k];
        }
      }
      for (int k = 0; k < 3; k++) {
        t.z[k] = rnd(0, 1) * ((1 << 24) - 1);
        if (i % 4 >= 2) std::swap(t.x[k], t.y[k]);
      }
      if (rnd(0, 1)) {
        std::swap(t.x[1], t.x[2]);
        std::swap(t.y[1], t.y[2]);
      }
      items.push_back(tri_item(t, render, rnd(0, 3), rnd(0, 3), -1));
    }
    // Fans and meshes around shared edges, every tile of a 3x3 window
    if (render) {
      for (int f = 0; f < 5; f++) {
        int g = (int)groups.size();
        std::vector<Tri> tris;
        if (f == 0) tris = make_fan(rnd(5, 12), 8192 + rnd(0, 8191), 8192 + rnd(0, 8191), rnd(3000, 9000), false);
        if (f == 1) tris = make_fan(rnd(5, 12), 16384, 16384, rnd(3000, 9000), true);
        if (f == 2) tris = make_fan(rnd(3, 8), 8192 + 16 * rnd(0, 511), 8192 + 16 * rnd(0, 511), rnd(500, 6000), true);
        if (f == 4) {
          int s = rnd(0, 3);
          tris = make_star(256 * rnd(30, 60) + 16 * SPX[s], 256 * rnd(30, 60) + 16 * SPY[s], rnd(5, 30));
        }
        if (f == 3) tris = make_mesh(rnd(0, 4000), rnd(0, 4000), rnd(1500, 4000), 4);
        groups.push_back(tris);
        outlines.push_back(outline);
        for (const Tri &t : tris)
          for (int ty = 0; ty < 3; ty++)
            for (int tx = 0; tx < 3; tx++) items.push_back(tri_item(t, true, tx, ty, g));
      }
    }
    items.push_back(token(p == n_phases - 1 ? KIND_FRAME_END : (render ? KIND_FRAME_END : KIND_CUT_END), render));
    phases.push_back(items);
  }

  // Run
  std::deque<Item> expect;
  std::vector<Result> results;
  size_t phase = 0, pos = 0;
  bool render = false;
  int cycle = 0, stall_phase = 0;
  long out_beats = 0;
  bool aborted = false;
  std::vector<Item> abort_items;
  for (int i = 0; i < 60; i++) abort_items.push_back(tri_item(random_tri(1), rnd(0, 1), 0, 0, -1));
  size_t abort_pos = 0;
  int abort_at = 2000 + (int)rnd(0, 500), abort_len = 0;

  top->rst_n = 0;
  top->clk = 0;
  top->eval();
  for (int i = 0; i < 5; i++) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;

  const int max_cycles = 400000;
  bool in_valid = false;
  Item cur{};
  while (cycle < max_cycles) {
    cycle++;
    stall_phase = (cycle / 512) % 3;

    // Abort window: a short burst of records, then abort in mid traffic
    bool abort_now = false;
    if (!aborted && cycle >= abort_at) {
      if (abort_len == 0 && !in_valid && abort_pos < abort_items.size()) {
        cur = abort_items[abort_pos++];
        in_valid = true;
        render = cur.render;
        if (abort_pos == abort_items.size()) abort_len = 1;
      }
      if (abort_len > 0) {
        abort_now = true;
        if (++abort_len > 4) {
          aborted = true;
          in_valid = false;
        }
      }
    }

    // Next input record
    if (!in_valid && aborted && phase < phases.size()) {
      if (pos < phases[phase].size()) {
        bool gap = rnd(0, 9) < (stall_phase == 2 ? 5 : 1);
        if (!gap) {
          cur = phases[phase][pos];
          // Switch phase only after the previous phase has left the pipeline
          if (cur.render != render && !expect.empty() && phase % 3 != 2) {
          } else {
            render = cur.render;
            in_valid = true;
            pos++;
          }
        }
      } else {
        phase++;
        pos = 0;
      }
    }

    Bits in = pack_input(cur);
    to_port(top->pw_su_data, in);
    to_port(top->ts_su_data, in);
    top->pw_su_valid = in_valid && !cur.render;
    top->ts_su_valid = in_valid && cur.render;
    top->ts_su_render = render;
    top->ax_abort = abort_now;
    int bp = stall_phase == 0 ? 1 : (stall_phase == 1 ? 5 : 8);
    top->su_bw_ready = rnd(0, 9) >= bp;
    top->su_ra_ready = rnd(0, 9) >= bp;
    top->eval();

    bool in_fire = (top->pw_su_valid && top->pw_su_ready) || (top->ts_su_valid && top->ts_su_ready);
    bool bw_fire = top->su_bw_valid && top->su_bw_ready;
    bool ra_fire = top->su_ra_valid && top->su_ra_ready;
    Bits bw = from_port(top->su_bw_data, BE_W);
    Bits ra = from_port(top->su_ra_data, SU_W);

    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();

    if (bw_fire || ra_fire) {
      out_beats++;
      if (expect.empty()) {
        errors++;
        printf("ERROR output with nothing expected at cycle %d\n", cycle);
      } else {
        Item it = expect.front();
        expect.pop_front();
        checks++;
        if (it.render != ra_fire) fail("output phase", it);
        check_output(it, ra_fire ? ra : bw, results);
      }
    }
    if (in_fire) {
      if (!abort_now) expect.push_back(cur);
      in_valid = false;
    }
    if (abort_now) expect.clear();
    if (aborted && phase >= phases.size() && expect.empty() && !in_valid && top->su_idle) break;
  }
  if (cycle >= max_cycles) {
    errors++;
    printf("ERROR timeout, %zu records outstanding\n", expect.size());
  }

  // Per-sample coverage, depth and watertightness on the rendered results
  int cw = 96, ch = 96;
  std::vector<std::vector<uint16_t>> counts(groups.size(), std::vector<uint16_t>(cw * ch * 4, 0));
  long tiles = 0;
  for (const Result &r : results) {
    if (r.item.group >= 0) {
      check_tile(r, &counts[r.item.group], 0, 0, cw);
      tiles++;
    } else if (rnd(0, 3) == 0) {
      check_tile(r, nullptr, 0, 0, cw);
      tiles++;
    }
  }
  long shared = 0, inner = 0;
  for (size_t g = 0; g < groups.size(); g++) {
    const std::vector<Tri> &tris = groups[g];
    for (int py = 0; py < ch; py++)
      for (int px = 0; px < cw; px++)
        for (int s = 0; s < 4; s++) {
          int64_t sx = 256 * (int64_t)px + 16 * SPX[s], sy = 256 * (int64_t)py + 16 * SPY[s];
          int inside = 0;
          for (const Tri &t : tris) inside += covered_ref(t, sx, sy);
          int got = counts[g][(py * cw + px) * 4 + s];
          checks++;
          if (got != inside || got > 1) {
            errors++;
            if (errors < 20) printf("ERROR group %zu sample (%d,%d,%d) covered %d times\n", g, px, py, s, got);
          }
          // A sample on a shared edge lies on an edge of two triangles
          int on_edge = 0;
          for (const Tri &t : tris) {
            Tri u = t;
            if (area_of(u) < 0) {
              std::swap(u.x[1], u.x[2]);
              std::swap(u.y[1], u.y[2]);
            }
            static const int from[3] = {1, 2, 0}, to[3] = {2, 0, 1};
            for (int k = 0; k < 3; k++) {
              int a = from[k], b = to[k];
              i128 e = (i128)(u.y[a] - u.y[b]) * (sx - u.x[a]) + (i128)(u.x[b] - u.x[a]) * (sy - u.y[a]);
              if (e == 0) on_edge++;
            }
          }
          if (on_edge >= 2 && got == 1) shared++;
          // Strictly inside the closed outline: exactly one triangle
          const auto &ol = outlines[g];
          int pos_side = 0, neg_side = 0;
          for (size_t i = 0; i < ol.size(); i++) {
            const auto &a = ol[i];
            const auto &b = ol[(i + 1) % ol.size()];
            i128 cr = (i128)(b.first - a.first) * (sy - a.second) - (i128)(b.second - a.second) * (sx - a.first);
            if (cr > 0) pos_side++;
            if (cr < 0) neg_side++;
          }
          if ((pos_side == (int)ol.size() || neg_side == (int)ol.size()) && got != 1) {
            errors++;
            if (errors < 20) printf("ERROR group %zu inner sample (%d,%d,%d) covered %d times\n", g, px, py, s, got);
          }
          if (pos_side == (int)ol.size() || neg_side == (int)ol.size()) inner++;
        }
  }

  printf("records %ld, rendered tiles checked %ld, shared-edge samples %ld\n", out_beats, tiles, shared);
  printf("inner samples of closed groups %ld\n", inner);
  printf("worst depth error %.4f LSB\n", worst);
  if (shared == 0) {
    errors++;
    printf("ERROR no shared-edge sample was exercised\n");
  }
  top->final();
  if (errors) {
    printf("FAIL qm_setup: %ld errors in %ld checks\n", errors, checks);
    return 1;
  }
  printf("PASS qm_setup: %ld checks\n", checks);
  return 0;
}
