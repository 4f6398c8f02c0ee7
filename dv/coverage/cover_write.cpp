// =============================================================================
// cover_write.cpp : coverage data writer for the coverage builds
// =============================================================================
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

VerilatedContext* scope_context() {
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  return scope->contextp();
}

// NAME.dat becomes NAME.N.EXTENSION for the N-th run of the process
std::string run_file(VerilatedContext* context, int run, const std::string& extension) {
  std::string name = context->coverageFilename();
  const std::string::size_type dot = name.rfind(".dat");
  if (dot != std::string::npos) name.erase(dot);
  if (run > 0) name += "." + std::to_string(run);
  return name + extension;
}

}  // namespace

// Counts at the first clock edge in reset, which the report subtracts to
// show what happened after reset. Verilator counts many combinational blocks
// only in the first evaluation, made from the random initial state.
extern "C" void lps_cover_mark() {
  static int marked = 0;
  VerilatedContext* context = scope_context();
  context->coveragep()->write(run_file(context, marked++, ".start"));
}

// The testbench main never writes coverage, so the final block of the cover
// module calls this. A case with an error-free reference run holds two
// contexts, and the second one writes NAME.1.dat next to NAME.dat.
extern "C" void lps_cover_write() {
  static int written = 0;
  VerilatedContext* context = scope_context();
  context->coveragep()->write(run_file(context, written++, ".dat"));
}
