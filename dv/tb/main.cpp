// =============================================================================
// main.cpp : top-level testbench entry
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <exception>
#include <memory>
#include <string>

#include "bench.h"
#include "case_file.h"
#include "verilated.h"

int main(int argc, char** argv) {
  std::string path;
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], "+case=", 6) == 0) path = argv[i] + 6;
  if (path.empty()) {
    std::fprintf(stderr, "usage: %s +case=FILE [+verilator+...]\n", argv[0]);
    return 2;
  }

  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  try {
    const tb::CaseSpec spec = tb::load_case(path);
    const auto make_context = [&] {
      auto context = std::make_unique<VerilatedContext>();
      context->commandArgs(argc, argv);
      context->randSeed(static_cast<int>(tb::seed_hash(spec.seed) & 0x7FFFFFFF));
      context->fatalOnError(false);
      return context;
    };

    // same traffic without link faults, for the errorfree target
    double error_free_ratio = -1.0;
    bool reference_pass = true;
    const bool reference = std::any_of(spec.targets.begin(), spec.targets.end(), [](const tb::TargetSpec& target) {
      return target.kind == tb::TargetSpec::kErrorFree;
    });
    if (reference) {
      tb::CaseSpec clean = spec;
      clean.name += "_errorfree";
      clean.injections.clear();
      clean.targets.erase(std::remove_if(clean.targets.begin(), clean.targets.end(),
                                         [](const tb::TargetSpec& target) {
                                           return target.kind == tb::TargetSpec::kErrorFree;
                                         }),
                          clean.targets.end());
      auto context = make_context();
      tb::Bench bench(clean, *context);
      reference_pass = bench.run();
      error_free_ratio = bench.carried_ratio();
    }

    auto context = make_context();
    tb::Bench bench(spec, *context);
    bench.set_error_free_ratio(error_free_ratio);
    const bool pass = bench.run();
    return pass && reference_pass ? 0 : 1;
  } catch (const std::exception& error) {
    std::string name = path.substr(path.find_last_of('/') + 1);
    name = name.substr(0, name.find('.'));
    std::printf("  ERROR %s\n", error.what());
    std::printf("%s: FAIL\n", name.c_str());
    return 1;
  }
}
