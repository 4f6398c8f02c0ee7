// =============================================================================
// case_line.cpp : case file reading shared by the ITM testbenches
// =============================================================================
#include "case_line.h"

#include <fstream>
#include <stdexcept>

namespace itm_tb {

// =============================================================================
// Words of a line
// =============================================================================

void CaseLine::fail(const std::string& what) const { throw std::runtime_error(where + ": " + what); }

std::string CaseLine::word() {
  std::string text;
  if (!(in >> text)) fail("missing argument");
  return text;
}

bool CaseLine::more() {
  in >> std::ws;
  return !in.eof();
}

long CaseLine::integer() {
  const std::string text = word();
  try {
    size_t used = 0;
    const long value = std::stol(text, &used, 0);
    if (used != text.size()) fail("bad number " + text);
    return value;
  } catch (const std::logic_error&) {
    fail("bad number " + text);
  }
}

double CaseLine::real() {
  const std::string text = word();
  try {
    size_t used = 0;
    const double value = std::stod(text, &used);
    if (used != text.size()) fail("bad number " + text);
    return value;
  } catch (const std::logic_error&) {
    fail("bad number " + text);
  }
}

double CaseLine::probability() {
  const double value = real();
  if (value < 0.0 || value > 1.0) fail("probability out of range");
  return value;
}

// =============================================================================
// File
// =============================================================================

std::string case_name(const std::string& path) {
  const std::string name = path.substr(path.find_last_of('/') + 1);
  return name.substr(0, name.find('.'));
}

void read_case_file(const std::string& path, const KeywordReader& keyword) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error(path + ": cannot open");

  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    const size_t hash = text.find('#');
    if (hash != std::string::npos) text.erase(hash);
    CaseLine line{path + ":" + std::to_string(number), std::istringstream(text)};
    if (!line.more()) continue;
    const std::string key = line.word();
    keyword(line, key);
    if (line.more()) line.fail("extra text");
  }
}

// =============================================================================
// Settings common to both testbenches
// =============================================================================

void read_sizes(CaseLine& line, long smallest, long largest, const std::string& limits, std::vector<int>& sizes) {
  sizes.clear();
  while (line.more()) {
    const std::string size = line.word();
    if (size == "mix") {
      sizes.push_back(kSizeMix);
      continue;
    }
    const size_t dots = size.find("..");
    CaseLine low{line.where, std::istringstream(dots == std::string::npos ? size : size.substr(0, dots))};
    const long bytes = low.integer();
    long upto = bytes;
    if (dots != std::string::npos) {
      CaseLine high{line.where, std::istringstream(size.substr(dots + 2))};
      upto = high.integer();
    }
    if (bytes < smallest || upto > largest || upto < bytes) line.fail("size outside " + limits);
    for (long length = bytes; length <= upto; ++length) sizes.push_back(static_cast<int>(length));
  }
  if (sizes.empty()) line.fail("no size");
}

bool read_latency(CaseLine& line, const std::string& what, DramSpec& dram) {
  if (what == "write") {
    dram.write_min = static_cast<int>(line.integer());
    dram.write_max = static_cast<int>(line.integer());
  } else if (what == "read") {
    dram.read_min = static_cast<int>(line.integer());
    dram.read_max = static_cast<int>(line.integer());
    if (line.more()) {
      dram.read_tail = line.probability();
      dram.read_tail_extra = static_cast<int>(line.integer());
    }
  } else {
    return false;
  }
  return true;
}

void check_latency(const CaseLine& line, const DramSpec& dram) {
  if (dram.write_min < 1 || dram.write_max < dram.write_min || dram.read_min < 1 || dram.read_max < dram.read_min)
    line.fail("bad latency range");
}

}  // namespace itm_tb
