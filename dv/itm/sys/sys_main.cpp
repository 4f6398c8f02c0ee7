// =============================================================================
// sys_main.cpp : system testbench entry
// =============================================================================
#include "bench_main.h"
#include "sys_bench.h"
#include "sys_case.h"

int main(int argc, char** argv) { return itm_tb::run_case<sys_tb::Bench>(argc, argv, sys_tb::load_sys_case); }
