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

  // cells carried over cells offered in the measurement window
  double carried_ratio() const;
  void set_error_free_ratio(double ratio) { error_free_ratio_ = ratio; }

 private:
  static constexpr int kLatency = 2;      // internal latency L
  static constexpr int kRtt = 64;         // R after reset, and the largest r
  static constexpr int kRing = 128;
  static constexpr int kErrorLimit = 5;
  static constexpr size_t kLiveRuns = 64;     // model runs kept for writes not yet told apart

  // ---------------------------------------------------------------------------
  // Clocks, resets and registers
  // ---------------------------------------------------------------------------
  void advance();
  void advance_to(uint64_t time);
  void clk_fall();
  void run_cycles(long cycles);
  void run_slots(long slots);
  void reset_both();
  void reset_core(const ResetSpec& reset);
  void place_core_fall(const ResetSpec& reset);
  void fall_core();
  void release_rst_n();
  void core_released();
  void release_core();
  void check_reset_outputs();
  void drive_release_words();
  void configure();
  bool wait_links_up(long limit);

  uint32_t reg_read(uint32_t address);
  void reg_write(uint32_t address, uint32_t data);
  bool reg_access(bool write, uint32_t address, uint32_t data, uint32_t& rdata);
  ApbResult transfer(bool write, uint32_t address, uint32_t data, uint32_t strobe = 0xF);

  // ---------------------------------------------------------------------------
  // Case events during traffic
  // ---------------------------------------------------------------------------
  void run_traffic();
  void run_until(long tslot);
  void case_access(const AccessSpec& access);
  bool model_register(uint32_t address, uint32_t data, lps::ModelConfig& cfg, uint32_t strobe = 0xF) const;
  void reset_apb(const ResetSpec& reset);
  void reset_together(const ResetSpec& reset);
  void start_waiting_access(const ResetSpec& reset);
  bool cut_too_late(const ResetSpec& reset);
  void read_after_cut(const ResetSpec& reset);
  void prime_access(uint32_t expected_ctrl, long after_rises, const std::string& which);
  ApbResult finish_primed_access();
  void early_accesses();
  std::string early_outcome(const ApbResult& result, uint32_t expected) const;

  // pclk edges after a reset changes, counted from 1
  struct ResetEdge {
    long rises = 0;               // pclk rises before the change
    bool near_edge = false;       // changed within the setup time of the next rise
  };
  ResetEdge reset_edge() const;
  long edges_after(const ResetEdge& change) const { return pclk_rises_ - change.rises; }
  long edges_after(const ResetEdge& change, uint64_t edge_time) const;
  void wait_core_seen();
  bool config_in_time(uint32_t address) const;

  // ---------------------------------------------------------------------------
  // Control writes whose slot of effect is free
  // ---------------------------------------------------------------------------
  struct ControlChange {
    long slot;                    // applied in the model step of this slot
    lps::ModelConfig cfg;
    int point = lps::Model::POINT_WORDS;
  };
  struct SlotRecord {
    uint64_t tx_valid = 0;
    std::array<uint64_t, kPorts> tx_word{};
    XbarConfig xbar;
  };
  std::unique_ptr<lps::Model> replay(const std::vector<ControlChange>& changes, long from,
                                     std::vector<SlotRecord>* outputs, bool fill_images);
  void resolve_control();
  std::string effect_text() const;
  std::vector<int> effect_points(uint32_t address) const;

  // ---------------------------------------------------------------------------
  // Status written through the registers: IRQ_STATUS and the counters
  // ---------------------------------------------------------------------------
  struct ModelClear {
    long slot;                    // applied after the model step of this slot
    uint32_t irq_bits;
    int port;                     // counter cleared, or -1
    int event;
  };
  void apply_clear(lps::Model& model, const ModelClear& clear) const;
  void clear_status(const lps::RegisterWrite& write, const std::array<long, 3>& irq_events_before,
                    int counter_before);
  std::array<long, 3> irq_events() const;
  void check_irq();
  std::string record_difference(const SlotRecord& expected, const SlotRecord& seen, long slot) const;

  // ---------------------------------------------------------------------------
  // Register reads compared with the register model
  // ---------------------------------------------------------------------------
  struct PortSample {
    long slot = -1;
    uint64_t phase4 = 0;                              // ps of the edge that starts phase 4
    std::vector<std::vector<lps::RegisterValue>> values;  // [run][2 * port + CREDIT]
  };
  void model_read(uint32_t address, uint32_t mask, const std::string& where, bool quiet);
  void image_data_read(const std::string& where);
  std::string timed_read(uint32_t address, uint32_t seen, uint32_t mask, const ApbResult& result, long start_slot);
  void record_port_sample();
  bool watching() const;
  void watch_read();

  std::unique_ptr<lps::Registers> registers_;
  std::vector<PortSample> port_samples_;              // [slot % kRing]
  size_t watch_next_ = 0;
  long timed_reads_ = 0;
  long timed_spread_ = 0;                             // reads whose slots held different values
  long timed_wrong_ = 0;
  std::array<long, 8> timed_slot_used_{};             // matching slot, counted from the first of the access
  long model_reads_ = 0;
  long model_reads_wrong_ = 0;
  long image_model_reads_ = 0;
  long image_model_busy_ = 0;

  // ---------------------------------------------------------------------------
  // Image read port
  // ---------------------------------------------------------------------------
  void track_card(int port, uint64_t word, const std::vector<Cell>& dispatched);
  void track_commits();
  void probe_image();
  int true_image(int in_port, int voq) const;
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
  uint64_t next_fill();

  bool silenced(int port) const;
  long traffic_slot() const;
  long traffic_slot_of(long dut_slot) const;
  int delay_of(int port) const { return rtt_applied_ - grant_delay_[port] - ingress_delay_[port]; }

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  void fail(const std::string& check, const std::string& text);
  void mismatch(int port, const std::string& what, uint64_t expected, uint64_t seen);
  bool drained() const;
  bool held(int output, long tslot) const;
  void check_status_after_reset();
  void check_status_registers();
  void check_ports();
  void check_counters();
  void check_credit_registers();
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
  int release_edges_ = 0;               // clk rises left until the core reset is released
  uint64_t rst_release_at_ = 0;         // ps at which rst_n rises after a reset of set length, or 0
  bool reset_outputs_reported_ = false;
  bool apb_in_reset_ = true;
  bool apb_release_pending_ = false;
  long pclk_rises_ = 0;
  bool prime_ = false;
  long prime_after_rises_ = 0;
  uint32_t prime_expected_ = 0;
  std::string prime_name_;
  ResetEdge core_fall_;
  ResetEdge rst_release_;
  ResetEdge core_release_;
  bool pready_in_reset_ = false;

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
  int rtt_applied_ = kRtt;
  lps::ModelConfig initial_cfg_;
  std::vector<ControlChange> changes_;
  std::vector<ModelClear> clears_;
  std::vector<std::array<int, lps::EVENT_COUNT>> counter_slack_;  // events that a clear may have kept
  uint32_t irq_enable_ = 0;
  uint32_t irq_free_ = 0;                             // IRQ_STATUS bits that may or may not be set
  long irq_quiet_until_ = -1;
  static constexpr int kIrqLag = 3;                   // slots of expectations kept for the pin
  struct IrqLevel { bool must; bool may; };
  std::deque<IrqLevel> irq_levels_;                   // newest first
  long apb_release_rises_ = 0;
  long irq_compared_ = 0;
  long irq_high_ = 0;
  std::vector<std::vector<bool>> history_valid_;      // [slot][port] since core reset
  std::vector<std::vector<uint64_t>> history_word_;
  struct Deferred {
    bool active = false;
    bool apply = false;
    long first = 0;
    long last = 0;
    long resolve_at = 0;
    uint32_t address = 0;
    lps::ModelConfig cfg;
    std::vector<SlotRecord> seen;                     // slots first + 1 on
    struct ImageCheck { long matching; int voq; std::string where; };
    std::vector<ImageCheck> image_checks;
  } deferred_;

  // Runs of the model for slots of effect that the outputs have not told
  // apart yet. The adopted run is model_.
  struct Candidate {
    long slot;                    // -1 for a write that was refused
    int point;
    std::unique_ptr<lps::Model> model;
    std::vector<ControlChange> changes;
    SlotRecord expected;
  };
  std::vector<Candidate> live_;
  long adopted_slot_ = -1;
  int adopted_point_ = 0;
  SlotRecord current_record() const;
  SlotRecord expected_record() const;
  SlotRecord model_record(const lps::Model& model) const;
  bool compare_live();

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

  // image read port
  std::vector<DelayLine<std::vector<std::pair<int, int>>>> card_lines_;  // (voq, change)
  std::vector<std::vector<int>> seen_occupancy_;      // [input][voq] as sampled by the block
  std::vector<std::vector<int>> inflight_;            // [input][voq] committed, not yet reported
  std::deque<std::tuple<long, int, int>> inflight_until_;  // (slot, input, voq)
  std::vector<std::vector<long>> last_change_;        // [input][voq]
  std::vector<long> last_bad_;
  std::vector<long> faults_seen_;
  std::vector<int> probe_cursor_;
  int probe_input_ = 0;
  long image_reads_ = 0;
  long image_compared_ = 0;
  long image_nonzero_ = 0;
  long image_busy_ = 0;
  long image_wrong_ = 0;
  long image_model_wrong_ = 0;
  long image_settle_ = 256;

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
    long carried_in_window = 0;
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
    std::vector<long> reference_slot;              // first and snapshot targets
    std::vector<long> first_grant;
    std::vector<long> streak_first;
    std::vector<long> streak_last;
    std::vector<long> streak_count;
    std::vector<long> snapshots;
    std::vector<long> snapshots_inflight;
  } stats_;
  double error_free_ratio_ = -1.0;
  std::vector<bool> was_up_;
  std::vector<long> last_commit_;
  std::vector<long> downs_;
  std::vector<long> downs_after_commit_;
  std::vector<std::vector<long>> down_slots_;         // [port] slots leaving LINK_UP
  std::vector<std::vector<unsigned>> down_epochs_;    // [port] core reset epoch of each
  std::vector<std::vector<long>> lost_grant_slots_;   // [port] departures of lost words with grants
  struct LostGrants {
    long departed;
    unsigned epoch;
    std::array<Grant, 2> grants;
  };
  std::vector<std::vector<LostGrants>> lost_grants_;  // [port] not yet settled
  void settle_lost_grants();

  // verdict
  std::vector<std::string> checks_failed_;
  long errors_ = 0;
  long mismatches_ = 0;
  bool stop_ = false;
  bool assert_reported_ = false;
  bool had_core_reset_ = false;
};

}  // namespace tb
