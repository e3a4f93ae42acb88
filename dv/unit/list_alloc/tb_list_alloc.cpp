// =============================================================================
// tb_list_alloc.cpp : free ring allocator testbench
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vqm_list_alloc.h"
#include "verilated.h"

static std::mt19937_64 rng;
static uint64_t checks = 0;
static int errors = 0;

#define CHECK(cond, ...)                    \
  do {                                      \
    ++checks;                               \
    if (!(cond)) {                          \
      if (errors < 20) {                    \
        std::printf("ERROR: " __VA_ARGS__); \
        std::printf("\n");                  \
      }                                     \
      ++errors;                             \
    }                                       \
  } while (0)

static uint64_t urand(uint64_t lo, uint64_t hi) { return lo + rng() % (hi - lo + 1); }
static bool chance(int percent) { return (int)(rng() % 100) < percent; }

struct Read {
  uint64_t addr;
  int beat;
  uint64_t due;
  uint32_t gen;
};

struct Tb {
  std::unique_ptr<Vqm_list_alloc> top{new Vqm_list_alloc};
  uint64_t cycle = 0;
  uint64_t ring_addr = 0x12'3456'7880ull;
  uint32_t size = 64;
  uint32_t wm = 16;
  uint32_t gen = 0;                       // ring contents change with each job
  std::deque<Read> reads;
  uint64_t last_due = 0;
  uint64_t pos = 0;                       // ring position of the next grant
  uint64_t taken = 0;                     // blocks taken in the epoch
  bool oom_expected = false;

  uint32_t entry(uint32_t g, uint64_t p) const {
    return 0x100000u * (g + 1) + (uint32_t)(p % size);
  }

  void tick(uint8_t req) {
    top->req = req;
    top->mc_ar_ready = chance(70);
    top->mc_r_valid = !reads.empty() && reads.front().due <= cycle;
    top->mc_r_last = 0;
    if (top->mc_r_valid) {
      const Read& r = reads.front();
      uint64_t first = (r.addr - ring_addr) / 4 + 8 * r.beat;
      for (int i = 0; i < 8; ++i) top->mc_r_data[i] = entry(r.gen, first + i);
      top->mc_r_last = (r.beat == 3);
    }
    top->clk = 0;
    top->eval();

    // Grants in bank order
    int rank = 0;
    if (!top->rst_n) req = 0;
    bool short_seen = false;
    for (int b = 0; b < 4; ++b) {
      bool g = top->rst_n && ((top->grant >> b) & 1);
      bool r = (req >> b) & 1;
      CHECK(!g || r, "grant without request");
      if (g) {
        CHECK(top->block[b] == entry(gen, pos + rank), "bank %d block %x expected %x", b,
              top->block[b], entry(gen, pos + rank));
        ++rank;
      } else if (r) {
        short_seen = true;
      } else {
        continue;
      }
      if (g && short_seen) CHECK(false, "grant after a refused lower bank");
    }
    CHECK(taken + rank <= size, "epoch takes more than the ring at cycle %llu",
          (unsigned long long)cycle);
    bool live = top->rst_n;
    bool ar = live && top->mc_ar_valid && top->mc_ar_ready;
    uint64_t ar_addr = top->mc_ar_addr;
    int ar_len = top->mc_ar_len;
    bool r_fire = live && top->mc_r_valid && top->mc_r_ready;
    top->clk = 1;
    top->eval();
    ++cycle;

    pos += rank;
    taken += rank;
    if (ar) {
      CHECK(ar_len == 3 && ((ar_addr - ring_addr) % 128) == 0, "ring read not a 128-byte chunk");
      CHECK(ar_addr >= ring_addr && ar_addr < ring_addr + 4ull * size, "ring read outside");
      uint64_t due = std::max(last_due, cycle + urand(2, 60));
      last_due = due;
      reads.push_back({ar_addr, 0, due, gen});
    }
    if (r_fire) {
      if (++reads.front().beat == 4) reads.pop_front();
    }
  }

  void start_job(uint32_t ring_size, uint32_t watermark) {
    size = ring_size;
    wm = watermark;
    ++gen;
    top->cfg_ring_addr = ring_addr;
    top->cfg_ring_size = size;
    top->cfg_list_wm = wm;
    pos = 0;
    taken = 0;
    top->job_start = 1;
    tick(0);
    top->job_start = 0;
  }

  // Job done, then the next descriptor's ring size stored ahead of its start
  void finish_job(uint32_t next_size, int gap) {
    top->job_done = 1;
    tick(0);
    top->job_done = 0;
    for (int i = 0; i < gap; ++i) tick(0);
    top->cfg_ring_size = next_size;
    for (int i = 0; i < gap; ++i) tick(0);
  }

  void release() {
    top->epoch_release = 1;
    tick(0);
    top->epoch_release = 0;
    taken = 0;
  }
};

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  rng.seed(seed);
  Tb tb;
  tb.top->rst_n = 0;
  tb.top->job_start = 0;
  tb.top->epoch_release = 0;
  tb.top->job_abort = 0;
  tb.top->job_done = 0;
  tb.top->mc_r_resp = 0;
  for (int i = 0; i < 3; ++i) tb.tick(0);
  tb.top->rst_n = 1;

  // Ring change between completed jobs: 1024 entries with one block taken,
  // then 64. The allocator's checkers stay bound through the gap.
  tb.start_job(1024, 10);
  for (int n = 0; tb.taken == 0 && n < 2000; ++n) tb.tick(1);
  CHECK(tb.taken == 1, "first job took %llu blocks", (unsigned long long)tb.taken);
  tb.finish_job(64, 8);
  tb.start_job(64, 10);
  for (int c = 0; c < 300; ++c) {
    uint8_t req = chance(30) ? (uint8_t)urand(0, 15) : 0;
    if (tb.top->oom || tb.taken + 8 > tb.size) req = 0;
    tb.tick(req);
  }
  tb.release();
  tb.finish_job(256, 4);

  for (int job = 0; job < 12; ++job) {
    // Job start may come while ring reads are in flight; their data is dropped
    tb.start_job(job % 3 == 2 ? 64 : 256, (uint32_t)urand(4, 40));
    int epochs = (int)urand(1, 4);
    for (int e = 0; e < epochs; ++e) {
      int cycles = (int)urand(50, 400);
      for (int c = 0; c < cycles; ++c) {
        uint8_t req = chance(40) ? (uint8_t)urand(0, 15) : 0;
        if (tb.top->oom) req = 0;
        tb.tick(req);
        uint32_t free_now = tb.size - (uint32_t)tb.taken;
        tb.tick(0);
        CHECK(tb.top->stop_req == (free_now < tb.wm), "stop request %d with %u free, mark %u",
              tb.top->stop_req, free_now, tb.wm);
        CHECK(tb.top->oom == 0 || tb.taken + 4 > tb.size, "out of memory with blocks free");
      }
      if (tb.top->oom) break;
      tb.release();
    }
    if (tb.top->oom || chance(30)) {
      // Abort, then wait for the reads to drain
      tb.top->job_abort = 1;
      int n = 0;
      while ((!tb.top->idle || !tb.reads.empty()) && n++ < 5000) tb.tick(0);
      CHECK(tb.top->idle && tb.reads.empty(), "abort did not drain");
      tb.tick(0);
      CHECK(!tb.top->oom && !tb.top->stop_req, "status held after abort");
      tb.top->job_abort = 0;
    }
    for (int i = 0; i < (int)urand(0, 20); ++i) tb.tick(0);
  }

  tb.top->final();
  if (errors) {
    std::printf("FAIL qm_list_alloc: %d errors in %llu checks\n", errors,
                (unsigned long long)checks);
    return 1;
  }
  std::printf("PASS qm_list_alloc: %llu checks\n", (unsigned long long)checks);
  return 0;
}
