// =============================================================================
// bench_report.h : result printing shared by the ITM testbenches
// =============================================================================
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace itm_tb {

std::string hex(uint64_t value);
std::string hex32(uint32_t value);
std::string fixed(double value, int digits = 4);

// Failed checks in order of their first error, and errors per check
struct Verdict {
  std::vector<std::string> failed;
  std::map<std::string, long> errors;

  void fail(const std::string& check, const std::string& text);
};

void print_figure(const std::string& label, const std::string& value);

}  // namespace itm_tb
