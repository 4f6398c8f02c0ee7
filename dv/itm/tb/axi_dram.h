// =============================================================================
// axi_dram.h : AXI4 DRAM model with latency, stalls and response errors
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "itm_case.h"

namespace itm_tb {

struct AxiAddress {
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int burst = 0;
  int lock = 0;
  int cache = 0;
  int prot = 0;
  int qos = 0;

  bool operator==(const AxiAddress& other) const {
    return id == other.id && addr == other.addr && len == other.len && size == other.size &&
           burst == other.burst && lock == other.lock && cache == other.cache && prot == other.prot &&
           qos == other.qos;
  }
};

// Master side of the port just before a rising edge
struct AxiSample {
  bool awvalid = false;
  AxiAddress aw;
  bool wvalid = false;
  std::array<uint8_t, 128> wdata{};
  std::array<bool, 128> wstrb{};
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  AxiAddress ar;
  bool rready = false;
};

// Slave side driven for one cycle
struct AxiDrive {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  int bid = 0;
  int bresp = 0;
  bool arready = false;
  bool rvalid = false;
  int rid = 0;
  int rresp = 0;
  bool rlast = false;
  std::array<uint8_t, 128> rdata{};
};

struct WriteDone {
  uint64_t addr = 0;
  long cycle = 0;                 // B handshake
  bool error = false;
  std::array<uint8_t, kCellBytes> cell{};
};

struct WriteBurst {
  uint64_t addr = 0;
  long cycle = 0;                 // last W handshake
  std::array<uint8_t, kCellBytes> cell{};
};

struct ReadIssue {
  uint64_t addr = 0;
  long cycle = 0;                 // AR handshake
};

struct ReadDone {
  uint64_t addr = 0;
  long issued = 0;                // AR handshake
  long cycle = 0;                 // last R handshake
  bool error = false;
  std::array<uint8_t, kCellBytes> cell{};
};

class AxiDram {
 public:
  AxiDram(const CaseSpec& spec, uint64_t seed, uint64_t base, int pages);

  // Handshakes of the rising edge that ends `cycle`
  void edge(const AxiSample& sample, const AxiDrive& driven, long cycle, bool in_reset);

  // Slave outputs for `cycle`
  const AxiDrive& drive(long cycle);

  // Reset with the core: every access in flight is dropped, the bytes stay.
  void reset();

  std::deque<WriteBurst>& bursts() { return bursts_; }
  std::deque<WriteDone>& writes_done() { return writes_done_; }
  std::deque<ReadIssue>& reads_issued() { return reads_issued_; }
  std::deque<ReadDone>& reads_done() { return reads_done_; }
  std::vector<std::string>& errors() { return errors_; }
  std::vector<std::string>& reset_errors() { return reset_errors_; }

  long writes_outstanding() const { return static_cast<long>(aw_open_.size() + b_queue_.size()); }
  long write_errors() const { return write_errors_; }
  long read_errors() const { return read_errors_; }
  long read_latency_max() const { return read_latency_max_; }
  long writes_open_max() const { return writes_open_max_; }
  long reads_open_max() const { return reads_open_max_; }
  long rewrites_failed() const { return rewrites_failed_; }
  long rewrites_other_voq() const { return rewrites_other_voq_; }
  long writes_good() const { return writes_good_; }
  long r_busy_cycles() const { return r_busy_cycles_; }
  bool idle() const { return aw_open_.empty() && b_queue_.empty() && reads_.empty(); }

 private:
  struct Write {
    uint64_t addr;
    int beats = 0;
    std::array<uint8_t, kCellBytes> data{};
  };
  struct Response {
    long ready;
    WriteDone done;
  };
  struct Read {
    uint64_t addr;
    long issued;
    long ready;
    int beat = 0;
    int error_beat = -1;
    std::array<uint8_t, kCellBytes> data{};
  };

  void check_address(const AxiAddress& a, int id, const char* channel, long cycle);
  void error(long cycle, const std::string& text);
  bool stall(Channel channel) { return spec_.dram.stall[channel] > 0.0 && unit_(rng_) < spec_.dram.stall[channel]; }
  int uniform(int low, int high) { return low + static_cast<int>(rng_() % static_cast<uint64_t>(high - low + 1)); }

  const CaseSpec& spec_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  uint64_t base_;
  uint64_t size_;
  std::vector<uint8_t> memory_;
  std::vector<bool> good_cell_;   // per cell location, a good write of the run

  AxiDrive out_;
  std::deque<Write> aw_open_;     // AW taken, W not complete
  std::deque<Response> b_queue_;
  std::deque<Read> reads_;
  bool aw_held_ = false;
  AxiAddress aw_last_;
  bool ar_held_ = false;
  AxiAddress ar_last_;
  bool w_held_ = false;
  bool b_held_ = false;
  bool r_held_ = false;
  std::array<uint8_t, 128> w_last_{};

  std::deque<WriteBurst> bursts_;
  std::deque<WriteDone> writes_done_;
  std::deque<ReadIssue> reads_issued_;
  std::deque<ReadDone> reads_done_;
  std::vector<std::string> errors_;
  std::vector<std::string> reset_errors_;
  long write_errors_ = 0;
  long read_errors_ = 0;
  long read_latency_max_ = 0;
  long r_busy_cycles_ = 0;
  long writes_open_max_ = 0;
  long reads_open_max_ = 0;
  long rewrites_failed_ = 0;
  long rewrites_other_voq_ = 0;
  long writes_good_ = 0;
};

}  // namespace itm_tb
