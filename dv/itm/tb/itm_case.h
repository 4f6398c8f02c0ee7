// =============================================================================
// itm_case.h : ITM testbench case description
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <set>
#include <string>
#include <vector>

namespace itm_tb {

// ---------------------------------------------------------------------------
// Build under test
// ---------------------------------------------------------------------------
#ifndef LPS_ITM_GRANTS
#define LPS_ITM_GRANTS 1
#endif
#ifndef LPS_ITM_OUTPUTS
#define LPS_ITM_OUTPUTS 8
#endif
#ifndef LPS_ITM_BUILD_NAME
#define LPS_ITM_BUILD_NAME "itm_iq8"
#endif

constexpr int kGrants = LPS_ITM_GRANTS;
constexpr int kOutputs = LPS_ITM_OUTPUTS;
constexpr int kClasses = 4;
constexpr int kVoqs = kOutputs * kClasses;
constexpr int kAxiBits = kGrants == 1 ? 512 : 1024;
constexpr int kAxiBytes = kAxiBits / 8;
constexpr int kBeatsPerBurst = 256 / kAxiBytes;
constexpr int kAxiSize = kGrants == 1 ? 6 : 7;
constexpr int kBuildPages = kOutputs == 8 ? 64 : 16384;
constexpr int kWriteCells = kOutputs == 8 ? 8 : 64;
constexpr int kHeadCells = kOutputs == 8 ? 64 : 128;
constexpr int kSchedulerPorts = 8;
constexpr int kPhases = 8;

constexpr int kCellBytes = 256;
constexpr int kHeaderBytes = 16;
constexpr int kPayloadBytes = 240;
constexpr int kSegmentHeader = 4;
constexpr int kSegmentMax = 236;
constexpr int kBeatBytes = 64;
constexpr int kPacketMin = 64;
constexpr int kPacketMax = 9216;
constexpr int kSizeMix = 0;         // size drawn from the mixed distribution

// ---------------------------------------------------------------------------
// Case
// ---------------------------------------------------------------------------
struct DramSpec {
  int write_min = 16;             // cycles from the last W beat to B
  int write_max = 40;
  int read_min = 30;              // cycles from AR to the first R beat
  int read_max = 60;
  double read_tail = 0.0;         // probability of a late read
  int read_tail_extra = 0;        // cycles added to a late read
  double write_error = 0.0;
  double read_error = 0.0;
  double rewrite_error = 0.0;     // writes over a good cell of the run that fail
  std::array<double, 5> stall{};  // aw, w, b, ar, r: probability of a dead cycle
};

enum Channel { kAw, kW, kB, kAr, kR };

struct TargetSpec {
  std::string name;
  double value = 0.0;
};

// Faults on the card's control link, as the scheduler testbench applies them
struct FaultSpec {
  bool grant = true;              // grant direction, else ingress
  std::string kind;               // corrupt, drop, duplicate, stale, loss, slip,
                                  // phantom or unlocked
  double rate = 0.0;
  long at = 0;                    // traffic slot of a loss run or of the slip
  long length = 0;                // loss run length or stale age
};

// Egress of an output not drained for a run of traffic slots
struct HoldSpec {
  int output = 0;
  long from = 0;
  long length = 0;
};

struct RegisterWrite {
  uint32_t address = 0;
  uint32_t data = 0;
};

// APB access made while the core reset alone is held
struct ResetAccess {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
};

struct CaseSpec {
  std::string name;
  std::string seed;
  std::string build;

  int rtt = 64;                   // R of the scheduler
  int grant_delay = 24;
  int grant_link = 2;             // slots, card port of the scheduler
  int ingress_link = 2;
  double background = 0.0;        // load of the line cards on the other ports
  int egress_drain = 1;           // cells per slot per output
  int xoff_threshold = 16;        // egress cells that set XOFF (IQ)
  std::vector<HoldSpec> holds;
  std::vector<FaultSpec> faults;

  // packet source
  double load = 0.0;
  double burst = 1.0;
  double hotspot = 0.0;
  std::vector<int> sizes{64};     // drawn uniformly
  std::array<double, 4> class_mix{1.0, 0.0, 0.0, 0.0};
  int output_first = 0;
  int output_last = -1;           // all outputs of the scheduler
  bool paced = true;
  long packets = 0;               // 0 for no limit
  double abort_rate = 0.0;        // end beats with err set
  double short_rate = 0.0;        // packets delivered one beat short

  DramSpec dram;
  int pages = 0;                  // DRAM_PAGES, 0 for the build's
  uint64_t dram_base = 0x0012340000ull;
  std::vector<RegisterWrite> writes;
  std::vector<RegisterWrite> refused;  // written after CTRL.enable, pslverr expected
  std::vector<std::pair<long, RegisterWrite>> traffic_writes;  // at a traffic slot

  uint64_t pclk_half = 5000;      // ps, 100 MHz
  long apb_reset_at = -1;         // traffic slot of an APB reset alone
  bool apb_reset_write = false;   // a write waits for the core when presetn falls
  bool apb_reset_late = false;    // that write was taken before the last pclk edge
  RegisterWrite apb_reset_access;
  long core_reset_at = -1;        // traffic slot of a core reset alone
  int core_reset_delay = 0;       // GRANT_DELAY after the core reset, 0 to keep it
  std::vector<ResetAccess> core_reset_accesses;  // the first is on the bus when rst_n falls
  long scheduler_reset_at = -1;   // traffic slot of a scheduler core reset
  long early_packets = 0;         // packets offered from CTRL.enable on, before STATUS.ready
  long slots = 2000;
  long drain = 2000;
  long warmup = 200;
  long window = 0;                // 0 for the rest of the traffic slots
  long watchdog = 2000;           // slots without progress before a failure
  bool model = true;              // compare with the card reference model
  bool reset_pins = false;        // outputs at the core reset boundary checked
  bool walk_reads = false;        // STATUS read every slot of the free list walk
  bool stranded = false;          // the card link stays down, so packets stay in the card
  std::vector<uint32_t> watches;  // registers read in turn during traffic and the drain
  std::vector<TargetSpec> targets;
};

CaseSpec load_case(const std::string& path);

}  // namespace itm_tb
