// Coverage save at the end of a test

#include "verilated.h"
#include "verilated_cov.h"

// Write the coverage data of a passing test before the final blocks run. The
// final block of each library wrapper deletes its library model, and the
// closing write of the simulation main loop would then read that model's
// counters from freed memory. That write is sent to /dev/null instead.
extern "C" void cld_coverage_save() {
#if VM_COVERAGE
  VerilatedContext* const contextp = Verilated::threadContextp();
  contextp->coveragep()->write(contextp->coverageFilename());
  contextp->coveragep()->clear();
  contextp->coverageFilename("/dev/null");
#endif
}
