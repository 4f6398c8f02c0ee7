// =============================================================================
// bench_main.h : entry shared by the ITM testbenches
// =============================================================================
#pragma once

#include <cstdio>
#include <cstring>
#include <exception>
#include <memory>
#include <string>

#include "case_file.h"
#include "case_line.h"
#include "verilated.h"

namespace itm_tb {

// Loads the case named by +case=, runs it on a Bench and returns the exit code
template <typename Bench, typename Spec>
int run_case(int argc, char** argv, Spec (*load)(const std::string& path)) {
  std::string path;
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], "+case=", 6) == 0) path = argv[i] + 6;
  if (path.empty()) {
    std::fprintf(stderr, "usage: %s +case=FILE [+verilator+...]\n", argv[0]);
    return 2;
  }

  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  try {
    const Spec spec = load(path);
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->randSeed(static_cast<int>(tb::seed_hash(spec.seed) & 0x7FFFFFFF));
    context->fatalOnError(false);
    Bench bench(spec, *context);
    return bench.run() ? 0 : 1;
  } catch (const std::exception& error) {
    std::printf("  ERROR %s\n", error.what());
    std::printf("%s: FAIL\n", case_name(path).c_str());
    return 1;
  }
}

}  // namespace itm_tb
