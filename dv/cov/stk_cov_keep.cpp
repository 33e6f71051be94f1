// ============================================================================
// stk_cov_keep.cpp
// Writes coverage data when a run stops on a fatal error
// ============================================================================

#include "verilated.h"
#include "verilated_cov.h"

// $fatal and a failed assertion exit the run before main() writes the
// coverage data. The exit callback writes it first, and the run still exits
// with its error status.
static void write_coverage(void* context) {
  static_cast<VerilatedContext*>(context)->coveragep()->write();
}

extern "C" void stk_cov_keep_data() {
  Verilated::addExitCb(write_coverage, Verilated::threadContextp());
}
