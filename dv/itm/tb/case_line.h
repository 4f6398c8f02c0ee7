// =============================================================================
// case_line.h : case file reading shared by the ITM testbenches
// =============================================================================
#pragma once

#include <functional>
#include <sstream>
#include <string>
#include <vector>

#include "itm_case.h"

namespace itm_tb {

// One case line, consumed word by word
struct CaseLine {
  std::string where;
  std::istringstream in;

  [[noreturn]] void fail(const std::string& what) const;
  std::string word();
  bool more();
  long integer();
  double real();
  double probability();
};

using KeywordReader = std::function<void(CaseLine& line, const std::string& key)>;

// file name without folder and extension
std::string case_name(const std::string& path);

// Calls keyword for every line that holds more than a comment, with its first
// word taken, and fails a line that keyword leaves text on.
void read_case_file(const std::string& path, const KeywordReader& keyword);

// packet sizes, single lengths, ranges such as 129..256 or mix
void read_sizes(CaseLine& line, long smallest, long largest, const std::string& limits, std::vector<int>& sizes);

// dram write or read latency, false for any other setting
bool read_latency(CaseLine& line, const std::string& what, DramSpec& dram);
void check_latency(const CaseLine& line, const DramSpec& dram);

}  // namespace itm_tb
