// =============================================================================
// bench_report.cpp : result printing shared by the ITM testbenches
// =============================================================================
#include "bench_report.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

namespace itm_tb {

namespace {

constexpr long kErrorLimit = 12;        // errors printed per check

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016" PRIx64, value);
  return text;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08" PRIx32, value);
  return text;
}

std::string fixed(double value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

// Each check prints its first errors, so that one check cannot hide another.
void Verdict::fail(const std::string& check, const std::string& text) {
  if (std::find(failed.begin(), failed.end(), check) == failed.end()) failed.push_back(check);
  const long count = ++errors[check];
  if (count <= kErrorLimit) std::printf("  %s: %s\n", check.c_str(), text.c_str());
  if (count == kErrorLimit) std::printf("  %s: further errors not printed\n", check.c_str());
}

void print_figure(const std::string& label, const std::string& value) {
  std::printf("  %-34s %s\n", (label + ":").c_str(), value.c_str());
}

}  // namespace itm_tb
