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

}  // namespace

// The testbench main never writes coverage, so the final block of the cover
// module calls this. A case with an error-free reference run holds two
// contexts, and the second one writes NAME.1.dat next to NAME.dat.
extern "C" void lps_cover_write() {
  static int written = 0;
  VerilatedContext* context = scope_context();

  std::string name = context->coverageFilename();
  if (written > 0) {
    const std::string::size_type dot = name.rfind(".dat");
    const std::string suffix = "." + std::to_string(written);
    if (dot == std::string::npos) name += suffix;
    else name.insert(dot, suffix);
  }
  ++written;

  context->coveragep()->write(name);
}
