// =============================================================================
// case_file.h : top-level test case description
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <set>
#include <string>
#include <vector>

namespace tb {

struct PortRange {
  int first = 0;
  int last = -1;
  bool contains(int port) const { return port >= first && port <= last; }
};

struct DelaySpec {
  enum Kind { kAll, kRandom, kMixed } kind = kRandom;
  int grant = 32;
  int ingress = 32;
  struct Override { int port, grant, ingress; };
  std::vector<Override> overrides;
};

struct FlowSpec {
  PortRange inputs;
  int out_port = 0;
  int tclass = 0;
  double load = 1.0;
  long cells = 0;                 // per input, 0 for no limit
  long start = 0;                 // first traffic slot
  long period = 1;                // one cell every period slots
};

struct QuantumSpec {
  PortRange outputs;
  bool random = false;
  std::array<int, 4> quantum{1, 1, 1, 1};
};

struct PauseSpec {
  PortRange outputs;
  double fraction = 0.0;
  double mean_length = 1.0;
};

struct InjectSpec {
  enum Direction { kGrant, kIngress, kBoth } direction = kBoth;
  PortRange ports;
  enum Kind { kCorrupt, kDrop, kDuplicate, kStale, kLoss, kStaleMarker, kSeqLoss, kRange, kRuns } kind = kCorrupt;
  double rate = 0.0;
  long at = 0;                    // traffic slot of a loss run
  long length = 0;                // loss run length, stale age, marker offset
  long longest = 0;               // longest random loss run
  int seq = 0;                    // seq of the word lost by kSeqLoss
};

// Downstream of the outputs paused for a fixed run of traffic slots
struct HoldSpec {
  PortRange outputs;
  long at = 0;
  long length = 0;
};

struct TargetSpec {
  enum Kind {
    kThroughput,
    kLatency,
    kServed,
    kShare,
    kEgress,
    kErrorFree,
    kImage,
    kStreak,
    kNulls,
    kFirst,
    kSnapshot,
    kDownGrant,
    kCounted,
    kSnapInFlight,
    kPeak,
    kStranded
  } kind = kThroughput;
  double value = 0.0;
  double tolerance = 0.0;
  int port = 0;
  int out_port = 0;
  int tclass = 0;
  int other_class = 0;
  long within = 0;
};

// Register access at a traffic slot, or at configuration when at is -1
struct AccessSpec {
  long at = -1;
  bool write = true;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t mask = 0xFFFFFFFFu;    // read compare mask
  uint32_t strobe = 0xF;          // write byte lanes
  bool error = false;             // pslverr expected
  bool from_model = false;        // read compared with the register model
};

// One port register of every listed port read in turn during traffic
struct WatchSpec {
  uint32_t offset = 0;
  PortRange ports;
  long from = 0;
  long until = 0;
};

// A reset of one domain or of both, asserted while an access waits for the
// core when `during` is set
struct ResetSpec {
  enum Domain { kCore, kApb, kBoth } domain = kCore;
  long at = 0;
  long pulse = 0;                 // ps of a pulse shorter than one cycle of its clock, 0 for none
  long cycles = 0;                // cycles of its own clock, 0 for the default length
  int phase = -1;                 // rst_n falls on the falling clk edge of this phase, -1 for any
  long wait = 1;                  // clk cycles into the access phase of the access cut
  bool early = false;             // CTRL reads from the first pclk cycle after the release
  bool during = false;
  bool write = true;
  uint32_t address = 0;
  uint32_t data = 0;
  bool late = false;              // APB reset after the first edge of the access phase
};

// Ports whose ingress words never reach the block, or not before a slot
// counted from core reset
struct SilentSpec {
  PortRange ports;
  long until = -1;                // -1 for always
};

struct CaseSpec {
  std::string name;
  std::string seed;
  std::string build;  // iq8, cioq8, iq64 or cioq2
  DelaySpec delay;

  double load = 0.0;
  double burst = 1.0;
  double hotspot = 0.0;
  std::array<double, 4> class_mix{1.0, 0.0, 0.0, 0.0};
  std::vector<FlowSpec> flows;
  std::vector<int> probes;
  int probe_cells = 12;
  int probe_gap = 24;

  std::vector<QuantumSpec> quanta;
  std::vector<PauseSpec> pauses;
  std::vector<HoldSpec> holds;
  int xoff_threshold = 16;
  std::vector<InjectSpec> injections;
  std::vector<ResetSpec> resets;
  std::vector<AccessSpec> accesses;
  std::vector<WatchSpec> watches;
  int rtt = 64;                   // R written at configuration
  PortRange down{0, -1};          // ports expected never to come up
  std::vector<SilentSpec> silent;
  bool assertions = true;         // RTL assertions checked

  long slots = 1000;
  long drain = 0;
  long warmup = 0;
  long window = 0;
  std::vector<TargetSpec> targets;
  std::set<std::string> checks;

  bool check(const std::string& check_name) const { return checks.count(check_name) != 0; }

  // listed as down, or silent for good
  bool never_up(int port) const {
    if (down.contains(port)) return true;
    for (const SilentSpec& entry : silent)
      if (entry.until < 0 && entry.ports.contains(port)) return true;
    return false;
  }
};

// Throws std::runtime_error with the file name and line on a bad line.
CaseSpec load_case(const std::string& path);

uint64_t seed_hash(const std::string& text);

}  // namespace tb
