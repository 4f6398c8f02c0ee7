// =============================================================================
// sys_main.cpp : system testbench entry
// =============================================================================
#include <cstdio>
#include <cstring>
#include <exception>
#include <memory>
#include <string>

#include "sys_bench.h"
#include "sys_case.h"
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
    const sys_tb::SysSpec spec = sys_tb::load_sys_case(path);
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->randSeed(static_cast<int>(itm_tb::seed_of(spec.seed) & 0x7FFFFFFF));
    context->fatalOnError(false);
    sys_tb::Bench bench(spec, *context);
    return bench.run() ? 0 : 1;
  } catch (const std::exception& error) {
    std::string name = path.substr(path.find_last_of('/') + 1);
    name = name.substr(0, name.find('.'));
    std::printf("  ERROR %s\n", error.what());
    std::printf("%s: FAIL\n", name.c_str());
    return 1;
  }
}
