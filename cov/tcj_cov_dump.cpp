// Coverage dump for the top-level testbench

#include <cstdio>

#include "verilated.h"
#include "verilated_cov.h"

// Write the data from the bound module's final block, because the testbench
// main never writes it. The file name comes from +verilator+coverage+file+.
extern "C" void tcj_cov_write() {
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write();
  std::printf("coverage written to %s\n", context->coverageFilename().c_str());
}
