// =============================================================================
// itm_bench.h : top-level testbench of the ingress traffic manager
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "apb_master.h"
#include "axi_dram.h"
#include "bench_report.h"
#include "case_file.h"
#include "cell_check.h"
#include "fabric.h"
#include "itm_case.h"
#include "line_card.h"
#include "link.h"
#include "lps_model.h"
#include "packet_source.h"
#include "traffic.h"

#ifdef LPS_ITM_MODEL
#include "itm_model.h"
#endif

class Vtop;
class VerilatedContext;

namespace itm_tb {

class Bench {
 public:
  Bench(const CaseSpec& spec, VerilatedContext& context);
  ~Bench();

  bool run();

 private:
  static constexpr int kPorts = kSchedulerPorts;
  static constexpr int kCardPort = 0;

  // ---------------------------------------------------------------------------
  // Clocks, resets and registers
  // ---------------------------------------------------------------------------
  void advance();
  void clk_rise();
  void clk_fall();
  void run_slots(long slots);
  void reset_both();
  void reset_apb();
  void reset_core();
  struct ResetEdge {
    long rises = 0;               // pclk rising edges before the change
    bool near_edge = false;       // changed within the setup time of the next edge
  };
  ResetEdge reset_edge() const;
  long edges_after(const ResetEdge& change) const { return pclk_rises_ - change.rises; }
  void wait_edges_after(const ResetEdge& change, long edges);
  void core_reset_accesses(const ResetEdge& fall);
  void core_release_accesses();
  void reset_scheduler();
  void traffic_write(const RegisterWrite& write);
  void wait_ready();
  tb::ApbResult transfer(bool write, uint32_t address, uint32_t data);
  uint32_t reg_read(uint32_t address, bool to_model = true);
  void reg_write(uint32_t address, uint32_t data);
  tb::ApbResult model_write(uint32_t address, uint32_t data);
  void configure();

  // ---------------------------------------------------------------------------
  // Cycle work
  // ---------------------------------------------------------------------------
  void sample_axi(AxiSample& sample) const;
  void drive_axi(const AxiDrive& drive);
  void drive_packet(const PacketBeat& beat);
  void capture_cell_beat(int phase);
  void handle_axi_events();
  void reset_pins();
  void measure_cycle(bool valid, bool ready);

  // ---------------------------------------------------------------------------
  // Slot work
  // ---------------------------------------------------------------------------
  void slot_work();
  bool receive(long slot, bool valid, uint64_t word);
  void card_outputs(long slot);
  void check_records(long slot, const tb::IngressWord& word);
  void scheduler_slot(long slot);
  void track_progress(long slot);
  bool drained() const;
  void read_drops();
  long open_packets() const;
  void watch_read();
  uint64_t fault_grant(uint64_t word);
  void count_full_slot();

  // ---------------------------------------------------------------------------
  // Card reference model
  // ---------------------------------------------------------------------------
#ifdef LPS_ITM_MODEL
  using ModelCall = std::function<void(itm::CardModel&)>;
  struct Candidate {
    long enable_slot;
    std::unique_ptr<itm::CardModel> model;
    size_t errors_seen = 0;
  };
  itm::Settings model_settings() const;
  void model_call(const ModelCall& call);
  void model_candidates(long first_slot, long last_slot);
  void model_select(long slot);
  void model_report();
  std::vector<Candidate> candidates_;
  std::vector<ModelCall> model_log_;
  bool model_logging_ = true;
  long select_at_ = -1;
  long model_enable_slot_ = -1;
  std::map<uint64_t, int> model_ids_;      // source packet id to model packet id
  int model_packets_ = 0;
  int model_id(uint64_t packet_id) const;
#endif
  bool model_on() const;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  void fail(const std::string& check, const std::string& text);
  void finish();
  void check_irq();
  void check_voq_window();
  void check_image();
  void target(const std::string& name, double value, bool minimum, double limit);
  void figure(const std::string& label, const std::string& value);

  const CaseSpec& spec_;
  VerilatedContext& context_;
  std::unique_ptr<Vtop> top_;
  std::mt19937_64 rng_;

  // time
  uint64_t now_ = 0;
  uint64_t next_clk_ = 0;
  uint64_t next_pclk_ = 0;
  bool clk_ = false;
  bool pclk_ = false;
  long pclk_rises_ = 0;
  ResetEdge core_release_;        // last rise of rst_n
  bool core_in_reset_ = true;
  bool release_pending_ = false;
  bool apb_in_reset_ = true;
  bool apb_release_pending_ = false;
  long cycle_ = -1;               // card cycle in progress, 0 is phase 0 of slot 0
  long slot_ = -1;
  bool grid_started_ = false;     // slots of the scheduler, from the first core release
  long grid_cycle_ = -1;
  long grid_slot_ = -1;
  long card_base_slot_ = 0;       // grid slot of the card's slot 0
  long card_slots_ = 0;           // slots since the core reset was released
  bool card_ready_ = false;       // STATUS.ready seen since the last core reset
  long traffic_start_ = -1;       // slot
  long traffic_end_ = -1;
  bool generating_ = false;

  // registers
  tb::ApbMaster apb_;
  int pages_ = kBuildPages;

  // card input and DRAM
  PacketSource source_;
  PacketBeat beat_;
  AxiDram dram_;
  AxiDrive axi_;
  CellChecker checker_;

  // card outputs of the slot in progress
  bool ing_valid_ = false;
  uint64_t ing_word_ = 0;
  std::array<bool, kPhases> beat_valid_{};
  std::array<bool, kPhases> beat_first_{};
  std::array<CellBytes, 2> cells_{};
  std::vector<tb::Cell> card_dispatched_;

  // port 0 link
  struct GrantIn {
    long slot;
    bool valid;
    uint64_t word;
    bool accepted;
    uint64_t scheduled;           // the word as the scheduler sent it
    unsigned epoch;
  };
  struct Lock {
    bool locked = false;
    bool ever_locked = false;
    int count = 0;                // receive count
    int errors = 0;               // consecutive sequence errors
    long withhold_until = -1;
  } lock_;
  int lock_loss_ = 4;
  uint32_t irq_enable_ = 0;
  std::deque<GrantIn> grants_in_;          // words driven to the card, by card slot
  bool grant_valid_next_ = false;
  uint64_t grant_word_next_ = 0;
  uint64_t grant_scheduled_next_ = 0;
  unsigned grant_epoch_next_ = 0;
  int grant_delay_ = 24;
  long early_until_ = 0;                   // packets offered before STATUS.ready
  bool card_enabled_ = false;
  long enable_first_cycle_ = -1;
  long enable_last_cycle_ = -1;
  struct Record {
    int voq;
    long cycle;
    bool queue_empty;
  };
  std::deque<Record> records_;             // write responses not yet announced
  long last_silent_slot_ = -1;             // last slot without an ingress word
  long drops_seen_ = -1;                   // drop counters at the last quiet read
  long packets_base_ = 0;                  // packets taken before the last core reset
  long packets_lost_ = 0;
  long write_errors_base_ = 0;
  long read_errors_base_ = 0;
  long writes_good_base_ = 0;
  struct ClassTally {
    long packets = 0;
    uint32_t bytes = 0;           // length fields, wrapping as the counters
  };
  std::array<ClassTally, kClasses> class_taken_{};
  struct IrqBase {
    long write_errors = 0;
    long read_errors = 0;
    long discarded = 0;
    long lock_losses = 0;
  } irq_base_;
  std::array<int, kVoqs> occupancy_{};     // announced, not departed or discarded
  std::array<int, kVoqs> expect_seq_{};

  // scheduler side, card on port 0
  std::unique_ptr<lps::Model> scheduler_;
  lps::ModelConfig scheduler_cfg_;
  unsigned epoch_ = 0;                     // scheduler core resets
  tb::CaseSpec background_spec_;
  tb::TrafficGenerator background_;
  std::vector<tb::Link> grant_links_;
  std::vector<tb::Link> ingress_links_;
  std::vector<tb::DelayLine<std::vector<tb::Cell>>> data_lines_;
  std::vector<tb::LineCard> cards_;        // ports 1 and up
  std::vector<tb::Egress> egress_;
  tb::Crossbar crossbar_;
  std::array<bool, kPorts> tx_valid_{};
  std::array<uint64_t, kPorts> tx_word_{};
  std::array<unsigned, kPorts> tx_epoch_{};
  tb::XbarConfig xbar_;
  uint64_t next_cell_id_ = 0;
  bool links_up_ = false;

  // card port link after the bring-up
  long slip_at_ = -1;                      // traffic slot from which grant words come a slot later
  tb::LinkWord slip_held_;
  int card_link_state_ = -1;
  long card_link_downs_ = 0;
  long card_relinks_ = 0;
  long rtt_errors_base_ = 0;
  double phantom_rate_ = 0.0;              // grants moved to a class without packets
  double unlocked_rate_ = 0.0;             // grants added to words for an unlocked card
  std::mt19937_64 fault_rng_;
  long phantom_injected_ = 0;
  long unlocked_injected_ = 0;

  // measurement
  struct Stats {
    long held = 0;                // valid && !ready
    long held_with_room = 0;      // and the write buffer had room, outside the start-beat hold
    long first_held_with_room = -1;
    long last_start = -100;
    long window_first = -1;
    long window_last = -1;
    long written_in_window = 0;
    long departed_in_window = 0;
    long nulls = 0;
    long phantom = 0;
    long discarded = 0;
    long double_grants = 0;
    long two_cell_slots = 0;
    long lock_losses = 0;
    long r_busy_start = 0;
    long cycle_start = 0;
    long watch_reads = 0;
    long watch_wrong = 0;
    long record_max = 0;
    long record_late = 0;         // against the latency table
    long records = 0;
    long progress = 0;
    long progress_seen = 0;
    long progress_slot = 0;
    long full_slots = 0;          // every VOQ holds a page and the buffer is full
  } stats_;

  // verdict
  Verdict verdict_;
  bool stop_ = false;
  bool assert_reported_ = false;
  std::set<std::string> reset_reported_;
};

}  // namespace itm_tb
