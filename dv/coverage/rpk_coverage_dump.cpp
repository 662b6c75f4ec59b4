#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// each model of a run gets a file of its own under RPK_COVERAGE_DIR, so that
// targets running one binary twice keep both; without the variable nothing
// is written
extern "C" void rpk_coverage_write() {
  static int count = 0;
  const char* dir = std::getenv("RPK_COVERAGE_DIR");
  if (!dir || !*dir) return;
  std::string name = std::string(dir) + "/" + std::to_string(getpid()) + "-" + std::to_string(count++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(name);
}
