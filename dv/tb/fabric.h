// =============================================================================
// fabric.h : crossbar and egress buffers
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "case_file.h"
#include "line_card.h"
#include "lps_model.h"
#include "traffic.h"

namespace tb {

struct XbarEntry {
  bool valid = false;
  int in_port = 0;
};

using XbarConfig = std::vector<std::array<XbarEntry, kPorts>>;  // [engine][output]

class Egress {
 public:
  Egress(const PauseSpec& pause, int xoff_threshold, uint64_t seed);

  void receive(const Cell& cell);

  // Downstream side of one slot, true when a cell was sent on.
  bool drain(Cell& sent);

  EgressReport report() const;
  int occupancy() const { return occupancy_; }
  int queued(int tclass) const { return static_cast<int>(queue_[tclass].size()); }
  int freed(int tclass) const { return freed_[tclass]; }
  int peak() const { return peak_; }
  long xoff_slots() const { return xoff_slots_; }

 private:
  std::array<std::deque<Cell>, kClasses> queue_;
  std::array<int, kClasses> freed_{};
  int occupancy_ = 0;
  int peak_ = 0;
  int xoff_threshold_;
  double pause_start_ = 0.0;
  double pause_end_ = 1.0;
  bool paused_ = false;
  long xoff_slots_ = 0;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
};

class Crossbar {
 public:
  explicit Crossbar(int engines) : engines_(engines) {}

  // Switch the cells reaching the crossbar in one slot. Faults go to
  // `errors`. Cells of an earlier scheduler epoch are counted and dropped.
  void switch_cells(long slot, unsigned epoch, const XbarConfig& config,
                    const std::vector<Cell>& cells, std::vector<Egress>& egress,
                    std::vector<std::string>& errors);

  // A granted cell that will never be sent and never be resolved, because
  // its grant word was lost and its input went down before the status.
  void strand(int out_port, int tclass) { ++ledger_[out_port][tclass].stranded; }

  // Called once per slot after the model step. Every (output, class) in
  // LINK_UP and outside an audit must hold credit + returns gathered +
  // cells in flight + egress cells + freed cells not yet reported = capacity.
  void check_credits(long slot, unsigned epoch, int capacity, const lps::Model& model,
                     const std::vector<Egress>& egress, std::vector<std::string>& errors);

  long null_cells() const { return null_cells_; }
  long reset_losses() const { return reset_losses_; }
  long unused_configs() const { return unused_configs_; }

 private:
  static constexpr int kEgressCells = 128;  // per class, CIOQ2

  static constexpr long kLedgerSlots = 1024;  // arrivals kept per slot

  // Commits and grant returns come from the model, so a run adopted after a
  // control write brings its own. Arrivals are facts of the fabric, kept per
  // slot so that the base of the model's last closed slot can be looked up.
  struct Ledger {
    long arrived = 0;             // cells and null cells at the egress
    long stranded = 0;            // never sent, never resolved
    long base_slot = -1;          // closed slot of the cached bases
    long base_arrived = 0;
    long base_stranded = 0;
    long reported = 0;            // last discrepancy reported
  };
  struct LedgerSlot {
    long slot = -1;
    std::array<std::array<long, kClasses>, kPorts> arrived{};
    std::array<std::array<long, kClasses>, kPorts> stranded{};
  };

  int engines_;
  long null_cells_ = 0;
  long reset_losses_ = 0;
  long unused_configs_ = 0;
  unsigned ledger_epoch_ = 0;
  std::array<std::array<Ledger, kClasses>, kPorts> ledger_{};
  std::vector<LedgerSlot> ledger_slots_ = std::vector<LedgerSlot>(kLedgerSlots);
  std::vector<std::string> overflow_errors_;
};

}  // namespace tb
