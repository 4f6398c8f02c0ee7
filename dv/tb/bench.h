// =============================================================================
// bench.h : top-level testbench around the scheduler
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_master.h"
#include "case_file.h"
#include "fabric.h"
#include "line_card.h"
#include "link.h"
#include "lps_model.h"
#include "traffic.h"

class Vtop;
class VerilatedContext;

namespace tb {

class Bench {
 public:
  Bench(const CaseSpec& spec, VerilatedContext& context);
  ~Bench();

  bool run();

 private:
  static constexpr int kLatency = 2;      // internal latency L
  static constexpr int kRtt = 64;         // R after reset
  static constexpr int kRing = 128;
  static constexpr int kErrorLimit = 5;

  // ---------------------------------------------------------------------------
  // Clocks, resets and registers
  // ---------------------------------------------------------------------------
  void advance();
  void clk_fall();
  void run_cycles(long cycles);
  void run_slots(long slots);
  void reset_both();
  void reset_core();
  void release_core();
  void configure();
  bool wait_links_up(long limit);

  uint32_t reg_read(uint32_t address);
  void reg_write(uint32_t address, uint32_t data);
  bool reg_access(bool write, uint32_t address, uint32_t data, uint32_t& rdata);

  // ---------------------------------------------------------------------------
  // Slot work
  // ---------------------------------------------------------------------------
  void slot_work();
  void phase_checks();
  void read_outputs();
  void compare_outputs();
  void observe_grants();
  void observe_sampled(int port, const LinkWord& word);
  void step_model();
  void drive_idle();

  long traffic_slot() const;
  long traffic_slot_of(long dut_slot) const;
  int delay_of(int port) const { return kRtt - grant_delay_[port] - ingress_delay_[port]; }

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  void fail(const std::string& check, const std::string& text);
  void mismatch(int port, const std::string& what, uint64_t expected, uint64_t seen);
  bool drained() const;
  void check_status_registers();
  void finish_checks();
  void report_targets();
  void figure(const std::string& label, const std::string& value);

  const CaseSpec& spec_;
  VerilatedContext& context_;
  std::unique_ptr<Vtop> top_;
  std::mt19937_64 rng_;
  uint64_t fill_state_;

  // time
  uint64_t now_ = 0;
  uint64_t next_clk_ = 0;
  uint64_t next_pclk_ = 0;
  bool clk_ = false;
  bool pclk_ = false;
  int phase_ = 0;
  bool core_in_reset_ = true;
  bool release_pending_ = false;
  bool apb_in_reset_ = true;
  bool apb_release_pending_ = false;

  // slots
  long bench_slot_ = -1;
  long dut_slot_ = -1;
  long dut_base_ = 0;
  long traffic_start_ = -1;
  bool generating_ = false;
  unsigned epoch_ = 0;

  // registers
  ApbMaster apb_;
  lps::ModelConfig model_cfg_;
  std::vector<std::array<int, kClasses>> quantum_;
  std::vector<bool> quantum_written_;

  // line side
  std::vector<int> grant_delay_;
  std::vector<int> ingress_delay_;
  std::vector<Link> grant_links_;
  std::vector<Link> ingress_links_;
  std::vector<DelayLine<std::vector<Cell>>> data_lines_;
  std::vector<LineCard> cards_;
  std::vector<Egress> egress_;
  Crossbar crossbar_;
  TrafficGenerator generator_;
  uint64_t next_cell_id_ = 0;

  // block outputs of the current slot
  uint64_t tx_valid_ = 0;
  std::array<uint64_t, kPorts> tx_word_{};
  XbarConfig xbar_;
  std::vector<uint32_t> xbar_raw_;
  std::array<uint64_t, kPorts> rx_word_{};
  uint64_t rx_valid_ = 0;

  // reference model
  std::unique_ptr<lps::Model> model_;
  bool model_failed_ = false;
  struct Expected {
    std::array<bool, kPorts> tx_valid{};
    std::array<uint64_t, kPorts> tx_word{};
    XbarConfig xbar;
  } expected_;
  std::vector<std::vector<uint16_t>> image_ring_;   // [slot][voq] before commit
  std::vector<std::vector<uint64_t>> outputs_used_; // [slot][engine]

  // bring-up
  std::vector<long> marker_slot_;
  std::vector<int> marker_seq_;
  std::vector<long> up_slot_;
  long all_up_slot_ = -1;

  // measurement
  struct Stats {
    long generated = 0;
    long delivered = 0;
    long duplicates = 0;
    long offered_in_window = 0;
    long granted_in_window = 0;
    long grants = 0;
    std::vector<uint8_t> seen;
    std::array<std::array<long, kClasses>, kPorts> share_dut{};
    std::array<std::array<long, kClasses>, kPorts> share_model{};
    std::vector<long> served_arrival;               // first record sampled
    std::vector<long> served_last;                  // last matching granting it
    std::vector<long> served_wait;                  // longest wait for a grant
    std::vector<long> served_count;
    std::vector<std::vector<std::deque<long>>> probe_arrivals;  // [probe][voq]
    std::vector<long> latency_min;
    std::vector<long> latency_max;
    std::vector<long> latency_count;
  } stats_;

  // verdict
  std::vector<std::string> checks_failed_;
  long errors_ = 0;
  long mismatches_ = 0;
  bool stop_ = false;
  bool assert_reported_ = false;
  bool had_core_reset_ = false;
};

}  // namespace tb
