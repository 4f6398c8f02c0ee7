// =============================================================================
// apb_master.cpp : APB4 master on pclk
// =============================================================================
#include "apb_master.h"

namespace tb {

void ApbMaster::start(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  request_.psel = true;
  request_.pwrite = write;
  request_.paddr = address;
  request_.pwdata = write ? data : 0;
  request_.pstrb = write ? strobe & 0xF : 0;
  pending_ = true;
  result_ = ApbResult{};
}

void ApbMaster::start_now(bool write, uint32_t address, uint32_t data) {
  start(write, address, data);
  pending_ = false;
  pins_ = request_;
  pins_.penable = false;
  state_ = kSetup;
}

void ApbMaster::reset() {
  state_ = kIdle;
  pending_ = false;
  pins_ = ApbPins{};
  result_ = ApbResult{};
  wait_cycles_ = 0;
}

void ApbMaster::rising_edge(bool pready, uint32_t prdata, bool pslverr, uint64_t time) {
  switch (state_) {
    case kSetup:
      state_ = kAccess;
      pins_.penable = true;
      wait_cycles_ = 0;
      result_.setup_edge = time;
      break;
    case kAccess:
      if (pready || ++wait_cycles_ > kTimeoutCycles) {
        result_.done = true;
        result_.ready_edge = time;
        result_.timeout = !pready;
        result_.error = pslverr;
        result_.rdata = prdata;
        state_ = kIdle;
        pins_ = ApbPins{};
      }
      break;
    case kIdle:
      break;
  }

  if (state_ == kIdle && pending_) {
    pending_ = false;
    pins_ = request_;
    pins_.penable = false;
    state_ = kSetup;
  }
}

}  // namespace tb
