// =============================================================================
// sys_bench.h : scheduler and eight line cards in one fabric
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_master.h"
#include "axi_dram.h"
#include "bench_report.h"
#include "cell_check.h"
#include "fabric.h"
#include "link.h"
#include "packet_source.h"
#include "sys_case.h"
#include "words.h"

class Vtop;
class VerilatedContext;

namespace sys_tb {

// A cell on its way from a card to the crossbar
struct SysCell {
  int input = 0;
  int sub = 0;
  itm_tb::CellBytes bytes{};
};

class Bench {
 public:
  Bench(const SysSpec& spec, VerilatedContext& context);
  ~Bench();

  bool run();

 private:
  static constexpr int kPhases = 8;
  static constexpr int kHistory = 128;          // grant words kept per port
  static constexpr int kScheduler = kCards;     // APB device of the scheduler
  static constexpr int kResetStages = 2;        // clk edges from rst_n to the core reset

  // phase of a cycle, those before cycle 0 included
  static int phase_of(long cycle) { return static_cast<int>(((cycle % kPhases) + kPhases) % kPhases); }

  // cells of one VOQ in departure order, those dropped at the crossbar included
  struct Reassembly {
    int expect_seq = 0;
    bool open = false;
    bool lost = false;
    int length = 0;
  };

  struct Card {
    Card(const SysSpec& spec, int port, int grant, int ingress, int offset, uint64_t seed);

    int port;
    int grant_link_delay;
    int ingress_link_delay;
    int offset;                   // scheduler slot of the card's slot 0
    bool released = false;
    bool enabled = false;
    bool ready = false;

    itm_tb::PacketSource source;
    itm_tb::AxiDram dram;
    itm_tb::PacketBeat beat;
    itm_tb::AxiDrive axi;
    tb::Link grant_link;
    tb::Link ingress_link;
    tb::DelayLine<std::vector<SysCell>> data_line;

    // outputs of the slot in progress
    bool ing_valid = false;
    uint64_t ing_word = 0;
    std::array<bool, kPhases> beat_valid{};
    std::array<bool, kPhases> beat_first{};
    std::array<itm_tb::CellBytes, 2> cells{};

    long writes = 0;
    long corrupted_words = 0;     // grant words that reached the card with a bad CRC
    long missed_grants = 0;       // grants of those words
    long data_cells = 0;
    long null_cells = 0;
    std::array<long, tb::kClasses> class_packets{};
    std::array<uint64_t, tb::kClasses> class_bytes{};

    // receipt checks and lock, from the grant words delivered
    int receive_count = 0;
    bool locked = false;
    int error_run = 0;
    long withhold_end = -1;       // last slot of a withhold
    long missing_words = 0;
    long seq_errors = 0;
    long lock_losses = 0;

    // packets lost with cells dropped at the crossbar by a core reset
    std::array<long, tb::kClasses> lost_packets{};
    std::array<uint64_t, tb::kClasses> lost_bytes{};
    std::array<Reassembly, itm_tb::kVoqs> reassembly{};
  };

  struct TxRecord {
    long slot = -1;
    bool valid = false;
    uint64_t word = 0;
    bool lost = false;            // corrupted on its way to the card
  };

  // ---------------------------------------------------------------------------
  // Clocks, resets and registers
  // ---------------------------------------------------------------------------
  void advance();
  void clk_rise();
  void clk_fall();
  void run_slots(long slots);
  void reset_all();
  tb::ApbResult transfer(int device, bool write, uint32_t address, uint32_t data);
  uint32_t reg_read(int device, uint32_t address);
  void reg_write(int device, uint32_t address, uint32_t data);
  void configure();
  void configure_scheduler();
  bool bring_up(bool first);
  bool scheduler_up() const;
  void check_reset_outputs(const std::string& when);
  static uint64_t core_up_time(uint64_t release);
  uint64_t fall_time(long cycle) const;
  long restart_slot(long earliest, int& edges_between) const;
  tb::ApbResult probe(uint32_t address);
  void core_reset(const ResetSpec& reset);

  // ---------------------------------------------------------------------------
  // Cycle and slot work
  // ---------------------------------------------------------------------------
  void card_rise(Card& card, int phase);
  void card_fall(Card& card);
  void card_events(Card& card);
  void slot_work();
  void scheduler_outputs(long slot);
  std::vector<SysCell> card_cells(Card& card, long slot);
  void switch_cells(long slot, const std::vector<SysCell>& arriving);
  void egress_step(long slot);
  int card_rtt(const Card& card) const;
  const TxRecord* answered(int port, long slot) const;
  void receive(Card& card, long slot, const tb::LinkWord& word);
  bool dropped_by_reset(long departure, long arrival) const;
  void drop_cell(Card& card, const SysCell& sent, const tb::Grant& grant, bool configured, const std::string& where);
  void reassemble(Card& card, const itm_tb::Header& header, const itm_tb::CellBytes& bytes, bool dropped,
                  const std::string& where);

  // ---------------------------------------------------------------------------
  // End of the run
  // ---------------------------------------------------------------------------
  bool drained();
  void finish();
  void check_card(Card& card);
  void check_scheduler();
  long delivered(int input) const;
  long lost(const Card& card) const;

  void fail(const std::string& check, const std::string& text);
  void figure(const std::string& label, const std::string& value);

  const SysSpec& spec_;
  VerilatedContext& context_;
  std::unique_ptr<Vtop> top_;
  std::mt19937_64 rng_;

  // time
  uint64_t now_ = 0;
  uint64_t next_clk_ = 0;
  uint64_t next_pclk_ = 0;
  bool clk_ = false;
  bool pclk_ = false;
  bool core_in_reset_ = true;     // scheduler rst_n low
  bool release_pending_ = false;
  bool apb_in_reset_ = true;
  bool apb_release_pending_ = false;
  bool running_ = false;          // cycles counted from the first release
  long cycle_ = -1;               // 0 is phase 0 of the scheduler's first slot 0
  long slot_ = -1;
  uint64_t cycle_fall_ = 0;       // ps of the falling edge within cycle_
  long release_cycle_ = 0;        // cycle in which the scheduler's rst_n is released
  long epoch_ = 0;                // slot that is the scheduler's slot 0
  long pclk_rises_ = 0;

  // scheduler core resets during traffic
  bool reset_fall_pending_ = false;
  long reset_fall_rises_ = 0;
  std::vector<long> reset_slots_; // slots in which rst_n fell
  std::array<long, kCards> scheduler_missed_{};  // grants of corrupted words since the last restart
  int lock_loss_ = 4;

  // registers
  tb::ApbMaster apb_;
  int apb_device_ = 0;
  int pages_ = itm_tb::kBuildPages;

  // line side
  std::vector<std::unique_ptr<Card>> cards_;
  std::vector<tb::Egress> egress_;
  std::vector<std::vector<itm_tb::CellChecker>> checkers_;  // [output][input]
  std::vector<std::array<TxRecord, kHistory>> tx_history_;  // [port]
  std::array<std::array<tb::XbarEntry, kCards>, 2> xbar_{};
  uint64_t next_cell_id_ = 0;

  // traffic
  long traffic_start_ = -1;
  long traffic_end_ = -1;
  bool generating_ = false;
  bool links_up_ = false;

  // CIOQ2 credits: grants departed and freed cells reported, per (output, class)
  std::array<std::array<long, tb::kClasses>, kCards> departed_{};
  std::array<std::array<long, tb::kClasses>, kCards> reported_{};
  std::array<std::array<int, tb::kClasses>, kCards> last_freed_{};
  std::array<std::array<long, tb::kClasses>, kCards> outstanding_max_{};

  // measurement
  struct Stats {
    long data_cells_window = 0;
    long null_cells = 0;
    long grants = 0;
    long last_cell_slot = 0;
    long drain_slots = 0;
    long dropped_data = 0;
    long dropped_null = 0;
    std::array<int, kCards> egress_peak{};
    std::array<int, kCards> class_peak{};
  } stats_;

  // verdict
  itm_tb::Verdict verdict_;
  bool stop_ = false;
  bool assert_reported_ = false;
};

}  // namespace sys_tb
