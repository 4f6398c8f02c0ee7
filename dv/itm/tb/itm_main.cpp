// =============================================================================
// itm_main.cpp : ITM testbench entry
// =============================================================================
#include "bench_main.h"
#include "itm_bench.h"
#include "itm_case.h"

int main(int argc, char** argv) { return itm_tb::run_case<itm_tb::Bench>(argc, argv, itm_tb::load_case); }
