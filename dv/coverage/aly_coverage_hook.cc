#include <unistd.h>

#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

VerilatedContext* context_of_caller() { return static_cast<const VerilatedScope*>(svGetScope())->contextp(); }

// one file per model and run, named after the testbench top, so that no run overwrites another
std::string data_file() {
  static int models = 0;
  std::string top = svGetNameFromScope(svGetScope());
  size_t end = top.rfind('.');
  if (end != std::string::npos) top = top.substr(0, end);
  size_t start = top.rfind('.');
  if (start != std::string::npos) top = top.substr(start + 1);
  return std::string(ALY_COVERAGE_DIR) + "/" + top + "-" + std::to_string(getpid()) + "-" + std::to_string(models++) + ".dat";
}

}  // namespace

// the generated main of a --binary build writes its data at the end too, so it is pointed at the same file
extern "C" void aly_coverage_open() { context_of_caller()->coverageFilename(data_file()); }

extern "C" void aly_coverage_write() {
  VerilatedContext* context = context_of_caller();
  context->coveragep()->write(context->coverageFilename());
}
