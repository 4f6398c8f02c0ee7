// =============================================================================
// traffic.h : cell records and the traffic generator
// =============================================================================
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "case_file.h"

namespace tb {

struct Cell {
  uint64_t id = 0;
  int in_port = 0;
  int out_port = 0;
  int tclass = 0;
  bool null = false;
  int engine = 0;                 // crossbar sub-slot
  unsigned epoch = 0;             // scheduler reset generation of its grant
};

struct Destination {
  int out_port;
  int tclass;
};

class TrafficGenerator {
 public:
  TrafficGenerator(const CaseSpec& spec, uint64_t seed);

  // Destinations of the cells of one input in one traffic slot.
  void generate(int in_port, long traffic_slot, std::vector<Destination>& cells);

 private:
  struct Source {
    std::mt19937_64 rng;
    long burst_left = 0;
    Destination burst{0, 0};
  };

  int pick_class(std::mt19937_64& rng);

  const CaseSpec& spec_;
  double start_probability_ = 0.0;
  std::vector<Source> sources_;
  std::vector<std::vector<long>> flow_sent_;     // [flow][input]
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
};

}  // namespace tb
