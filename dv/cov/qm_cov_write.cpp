// =============================================================================
// qm_cov_write.cpp : coverage file writer for the unit testbenches
// =============================================================================
#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// The unit testbenches delete their model without writing coverage, and the
// counters live in the model, so the coverage flow patches the model's
// constructor and destructor to call these hooks. The first destructor
// writes every model of the context while all of them still exist.
namespace {

VerilatedContext *live_context = nullptr;
int live_models = 0;
bool written = false;

void write_coverage(VerilatedContext *context) {
  if (written || !context) return;
  written = true;
  const char *dir = std::getenv("QM_COVERAGE_DIR");
  std::string name = dir ? std::string(dir) + "/unit_" + std::to_string((long)getpid()) + ".dat"
                         : context->coverageFilename();
  context->coveragep()->write(name);
}

// A testbench that exits with its model alive still writes
void write_at_exit() {
  if (live_models > 0) write_coverage(live_context);
}

}  // namespace

void qm_coverage_hold(VerilatedContext *context) {
  if (!live_context) std::atexit(write_at_exit);
  live_context = context;
  live_models++;
}

void qm_coverage_release(VerilatedContext *context) {
  write_coverage(context);
  live_models--;
}
