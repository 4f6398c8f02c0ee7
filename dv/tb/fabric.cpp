// =============================================================================
// fabric.cpp : crossbar and egress buffers
// =============================================================================
#include "fabric.h"

#include <sstream>

#include "lps_regs.h"

namespace tb {

// ---------------------------------------------------------------------------
// Egress buffer
// ---------------------------------------------------------------------------
Egress::Egress(const PauseSpec& pause, int xoff_threshold, uint64_t seed)
    : xoff_threshold_(xoff_threshold), rng_(seed) {
  if (pause.fraction > 0.0) {
    pause_end_ = 1.0 / pause.mean_length;
    pause_start_ = pause.fraction / (pause.mean_length * (1.0 - pause.fraction) + pause.fraction);
  }
}

void Egress::receive(const Cell& cell) {
  if (cell.null) {
    ++freed_[cell.tclass];
    return;
  }
  queue_[cell.tclass].push_back(cell);
  ++occupancy_;
  if (occupancy_ > peak_) peak_ = occupancy_;
}

bool Egress::drain(Cell& sent) {
  if (paused_) {
    paused_ = unit_(rng_) >= pause_end_;
  } else if (pause_start_ > 0.0) {
    paused_ = unit_(rng_) < pause_start_;
  }
  if (occupancy_ >= xoff_threshold_) ++xoff_slots_;
  if (paused_) return false;

  for (int c = 0; c < kClasses; ++c) {
    if (queue_[c].empty()) continue;
    sent = queue_[c].front();
    queue_[c].pop_front();
    ++freed_[c];
    --occupancy_;
    return true;
  }
  return false;
}

EgressReport Egress::report() const {
  EgressReport report;
  report.xoff = occupancy_ >= xoff_threshold_;
  report.freed = freed_;
  for (int c = 0; c < kClasses; ++c) report.empty[c] = queue_[c].empty();
  return report;
}

// ---------------------------------------------------------------------------
// Crossbar
// ---------------------------------------------------------------------------
void Crossbar::switch_cells(long slot, unsigned epoch, const XbarConfig& config,
                            const std::vector<Cell>& cells, std::vector<Egress>& egress,
                            std::vector<std::string>& errors) {
  std::vector<std::array<bool, kPorts>> used(engines_);
  for (auto& row : used) row.fill(false);

  for (const Cell& cell : cells) {
    if (cell.epoch != epoch) {
      ++reset_losses_;
      continue;
    }
    const XbarEntry& entry = config[cell.engine][cell.out_port];
    bool& taken = used[cell.engine][cell.out_port];
    if (!entry.valid || entry.in_port != cell.in_port || taken) {
      std::ostringstream text;
      text << "slot " << slot << " cell " << cell.id << " from input " << cell.in_port
           << " to output " << cell.out_port << " sub-slot " << cell.engine
           << " finds configuration "
           << (entry.valid ? "input " + std::to_string(entry.in_port) : std::string("invalid"))
           << (taken ? " already used" : "");
      errors.push_back(text.str());
      continue;
    }
    taken = true;
    if (cell.null) ++null_cells_;
    if (engines_ == 2) {
      ++ledger_[cell.out_port][cell.tclass].arrived;
      if (!cell.null && egress[cell.out_port].queued(cell.tclass) >= kEgressCells) {
        std::ostringstream text;
        text << "slot " << slot << " cell " << cell.id << " from input " << cell.in_port
             << " overflows egress " << cell.out_port << " class " << cell.tclass << " ("
             << kEgressCells << " cells) and is dropped";
        overflow_errors_.push_back(text.str());
        continue;
      }
    }
    egress[cell.out_port].receive(cell);
  }

  for (int e = 0; e < engines_; ++e)
    for (int o = 0; o < kPorts; ++o)
      if (config[e][o].valid && !used[e][o]) ++unused_configs_;
}

// ---------------------------------------------------------------------------
// Credit conservation
// ---------------------------------------------------------------------------
void Crossbar::check_credits(long slot, unsigned epoch, int capacity, const lps::Model& model,
                             const std::vector<Egress>& egress, std::vector<std::string>& errors) {
  errors.insert(errors.end(), overflow_errors_.begin(), overflow_errors_.end());
  overflow_errors_.clear();

  // A core reset restarts the model, so every count starts again.
  if (epoch != ledger_epoch_) {
    ledger_epoch_ = epoch;
    for (auto& row : ledger_)
      for (Ledger& entry : row) entry = Ledger{};
    for (LedgerSlot& entry : ledger_slots_) entry.slot = -1;
  }

  // fabric counts of this slot
  LedgerSlot& record = ledger_slots_[static_cast<size_t>(slot % kLedgerSlots)];
  record.slot = slot;
  for (int o = 0; o < kPorts; ++o)
    for (int c = 0; c < kClasses; ++c) {
      record.arrived[o][c] = ledger_[o][c].arrived;
      record.stranded[o][c] = ledger_[o][c].stranded;
    }

  for (int o = 0; o < kPorts; ++o) {
    for (int c = 0; c < kClasses; ++c) {
      Ledger& entry = ledger_[o][c];
      const lps::Model::Closed closed = model.last_closed(o, c);

      // A class leaves its audit with nothing in flight, so the counts of
      // its last closed slot are the baseline.
      if (closed.slot == slot) {
        entry.reported = 0;
        continue;
      }
      const LedgerSlot& base = ledger_slots_[static_cast<size_t>((closed.slot + kLedgerSlots) % kLedgerSlots)];
      if (closed.slot >= 0 && base.slot == closed.slot) {
        entry.base_slot = closed.slot;
        entry.base_arrived = base.arrived[o][c];
        entry.base_stranded = base.stranded[o][c];
      } else if (entry.base_slot != closed.slot) {
        std::ostringstream text;
        text << "slot " << slot << " output " << o << " class " << c << " closed in slot " << closed.slot
             << ", which the credit ledger no longer holds";
        errors.push_back(text.str());
        continue;
      }

      const long in_flight = (model.commit_total(o, c) - closed.commits) -
                             (entry.arrived - entry.base_arrived) -
                             (model.grant_returns(o, c) - closed.returns) -
                             (entry.stranded - entry.base_stranded);
      const int unreported = (egress[o].freed(c) - model.egress_seen(o, c)) & 0xFF;
      const long total = model.credit(o, c) + model.credit_returns(o, c) + in_flight +
                         egress[o].queued(c) + unreported;
      const long discrepancy = total - capacity;
      if (discrepancy == entry.reported) continue;
      entry.reported = discrepancy;

      std::ostringstream text;
      text << "slot " << slot << " output " << o << " class " << c << " credit "
           << model.credit(o, c) << " + returns " << model.credit_returns(o, c) << " + in flight "
           << in_flight << " + egress " << egress[o].queued(c) << " + unreported " << unreported
           << " = " << total << ", capacity " << capacity;
      errors.push_back(text.str());
    }
  }
}

}  // namespace tb
