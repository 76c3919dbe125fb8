// Writes the coverage counters of a test run
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

namespace {

bool written = false;

// Each run writes its own file into the directory named by TN_COVERAGE_DIR,
// because the runners start many runs side by side and the benches parse
// their own arguments.
void write_coverage() {
  const char* dir = std::getenv("TN_COVERAGE_DIR");
  VerilatedContext* context = Verilated::threadContextp();
  if (written || !dir || !context) {
    return;
  }
  written = true;
  context->coveragep()->write(std::string(dir) + "/run_" + std::to_string(getpid()) + ".dat");
}

// The unit benches leave through std::exit with their model alive, so a
// static destructor still finds the counters. The top-level bench deletes its
// model first, so there the final block of tn_cov_final writes them earlier.
struct CoverageWriter {
  ~CoverageWriter() { write_coverage(); }
};

CoverageWriter writer;

}  // namespace

extern "C" void tn_cov_write() { write_coverage(); }
