// =============================================================================
// qm_directed_steps.h : register steps shared by directed tests
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <initializer_list>
#include <string>
#include <vector>

#include "qm_harness.h"

namespace qm {

// Names of DirectedSteps that a directed test uses unqualified, because its
// base depends on Top. The base is also made a friend, so that run_watched
// can call the test's own watch() and body().
#define QM_DIRECTED_STEPS           \
  using Steps = DirectedSteps<Top>; \
  friend Steps;                     \
  using Steps::all_idle;            \
  using Steps::clear_status;        \
  using Steps::clock_to;            \
  using Steps::h_;                  \
  using Steps::kIrqAll;             \
  using Steps::note;                \
  using Steps::read_regs

template <class Top>
class DirectedSteps {
 protected:
  static constexpr uint32_t kIrqAll = QM_IRQ_CLEAR_DONE_MASK | QM_IRQ_CLEAR_ABORT_MASK | QM_IRQ_CLEAR_ERROR_MASK;

  DirectedSteps(Harness<Top> &harness, const char *test) : h_(harness), test_(test) {}

  template <class Done>
  bool clock_to(Done done, const char *what) {
    for (uint64_t k = 0; k < h_.knobs_.idle_limit; k++) {
      if (done()) return true;
      h_.clock();
    }
    note("%s not reached within %llu cycles", what, (unsigned long long)h_.knobs_.idle_limit);
    return false;
  }

  bool all_idle() const {
    for (int i = 0; i < h_.active(); i++)
      if (!h_.apbs_[i]->idle()) return false;
    return true;
  }

  std::vector<uint32_t> read_regs(int i, std::initializer_list<uint16_t> addrs) {
    h_.apbs_[i]->results.clear();
    for (uint16_t addr : addrs) h_.apbs_[i]->read(addr);
    clock_to([&] { return h_.apbs_[i]->idle(); }, "a register read");
    std::vector<uint32_t> values;
    for (const ApbResult &r : h_.apbs_[i]->results)
      if (!r.write) values.push_back(r.data);
    values.resize(addrs.size(), 0xdeadbeefu);
    return values;
  }

  // IRQ_STATUS and ERR cleared on every instance, then 20 quiet cycles
  bool clear_status() {
    for (int i = 0; i < h_.active(); i++) {
      h_.apbs_[i]->results.clear();
      h_.apbs_[i]->write(QM_REG_IRQ_CLEAR, kIrqAll);
      h_.apbs_[i]->write(QM_REG_ERR, 0xffffffffu);
    }
    if (!clock_to([&] { return all_idle(); }, "the status clear")) return false;
    for (int k = 0; k < 20; k++) h_.clock();
    return true;
  }

  // Runs body with watch called on every sample after the harness's own
  template <class Watch, class Body>
  bool watched(Watch watch, Body body) {
    auto outer = h_.on_sample;
    h_.on_sample = [watch, outer](const Top &top, int instance, uint64_t cycle) {
      if (outer) outer(top, instance, cycle);
      if (instance < kMaxInstances) watch(top, instance, cycle);
    };
    bool passed = body();
    h_.on_sample = outer;
    return passed;
  }

  // The test's body, with its watch called on every sample
  template <class Test>
  bool run_watched(Test &test) {
    return watched([&test](const Top &top, int instance, uint64_t cycle) { test.watch(top, instance, cycle); },
                   [&test] { return test.body(); });
  }

  template <class... Args>
  void note(const char *format, Args... args) {
    char text[300];
    std::snprintf(text, sizeof text, format, args...);
    h_.note(std::string(test_) + ": " + text);
  }

  Harness<Top> &h_;

 private:
  const char *test_;
};

}  // namespace qm
