// =============================================================================
// apb_master.h : APB4 master on pclk
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>

namespace tb {

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

struct ApbResult {
  bool done = false;
  bool error = false;
  bool timeout = false;
  uint32_t rdata = 0;
  uint64_t setup_edge = 0;        // ps of the pclk edge that samples the setup phase
  uint64_t ready_edge = 0;        // ps of the pclk edge that samples pready high
};

class ApbMaster {
 public:
  // One access at a time. The result is valid once done is set.
  void start(bool write, uint32_t address, uint32_t data, uint32_t strobe = 0xF);

  // Put the setup phase on the pins at once, for an access in the first
  // cycle after a reset. Only allowed while idle.
  void start_now(bool write, uint32_t address, uint32_t data);

  // APB reset: back to idle with the pins released
  void reset();
  const ApbResult& result() const { return result_; }
  bool idle() const { return state_ == kIdle && !pending_; }

  // Called just before each rising edge of pclk with the slave outputs and
  // the time of the edge.
  void rising_edge(bool pready, uint32_t prdata, bool pslverr, uint64_t time);

  const ApbPins& pins() const { return pins_; }

 private:
  static constexpr long kTimeoutCycles = 1000;

  enum State { kIdle, kSetup, kAccess };
  State state_ = kIdle;
  bool pending_ = false;
  ApbPins request_;
  ApbPins pins_;
  ApbResult result_;
  long wait_cycles_ = 0;
};

}  // namespace tb
