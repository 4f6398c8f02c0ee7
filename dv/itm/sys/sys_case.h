// =============================================================================
// sys_case.h : system testbench case description
// =============================================================================
#pragma once

#include <string>
#include <vector>

#include "itm_case.h"

namespace sys_tb {

#ifndef LPS_SYS_BUILD_NAME
#define LPS_SYS_BUILD_NAME "sys_iq8"
#endif

constexpr int kCards = 8;
constexpr int kEngines = LPS_ENGINES;

struct LinkSpec {
  int port = 0;
  int grant = 0;                  // slots from the scheduler to the card
  int ingress = 1;                // slots from the card to the scheduler, at least 1
};

// Egress of an output stopped for a share of the slots, in runs of a mean length
struct PauseSpec {
  int output = 0;
  double fraction = 0.0;
  double length = 1.0;
};

// Scheduler core reset asserted in a traffic slot and held for at least a length
struct ResetSpec {
  long slot = 0;
  long length = 1;
};

struct SysTarget {
  std::string name;
  double value = 0.0;
};

struct SysSpec {
  std::string name;
  std::string seed;
  std::string build;

  int rtt = 64;                   // R of the scheduler
  int grant_delay = 24;           // GRANT_DELAY of every card
  int links_max = -1;             // largest g + i drawn per port, -1 for R - 1 - D
  std::vector<LinkSpec> links;    // ports with set delays
  int offset_max = 7;             // card reset released up to this many slots late
  int egress_drain = 1;           // cells per slot and output
  int xoff_threshold = 16;        // egress cells that set XOFF (IQ)
  std::vector<PauseSpec> pauses;
  int credit_capacity = 128;      // CREDIT_CFG, written before bring-up when not 128
  bool apb_shared = false;        // PENABLE shown to every APB device
  double grant_corrupt = 0.0;     // grant words with one bit flipped during traffic
  std::vector<ResetSpec> resets;  // scheduler core resets during traffic, in order

  long slots = 3000;              // traffic slots
  long drain = 4000;              // slots allowed to drain
  long watchdog = 1500;           // slots without a cell while packets are owed

  // packet sources, DRAM models and card registers, the same for every card
  itm_tb::CaseSpec card;
  std::vector<SysTarget> targets;
};

// Throws std::runtime_error with the file name and line on a bad line.
SysSpec load_sys_case(const std::string& path);

}  // namespace sys_tb
