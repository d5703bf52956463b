// Coverage file writer for the top-level harness

#include "verilated.h"
#include "verilated_cov.h"

// Write the coverage file named by +verilator+coverage+file+, because the
// harness has its own main and never writes it
extern "C" void hgm_cover_save() {
#if VM_COVERAGE
  VerilatedContext* context = Verilated::threadContextp();
  if (context) context->coveragep()->write();
#endif
}
