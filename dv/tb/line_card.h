// =============================================================================
// line_card.h : ingress line card with VOQs and link lock
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "traffic.h"
#include "words.h"

namespace tb {

// What the card received on its grant link in one slot.
struct GrantDelivery {
  bool valid = false;
  uint64_t word = 0;
  unsigned epoch = 0;
};

// Flow-control view of the egress buffer that the card reports.
struct EgressReport {
  bool xoff = false;
  std::array<int, kClasses> freed{};  // cumulative, CIOQ2
  std::array<bool, kClasses> empty{};
};

class LineCard {
 public:
  LineCard(int port, int engines, uint8_t first_seq);

  void accept(const Cell& cell);

  // One slot: apply the grant word, build the ingress word and hand out
  // the cells that travel with it.
  uint64_t step(const GrantDelivery& delivery, const EgressReport& egress,
                std::vector<Cell>& dispatched);

  long queued() const;
  int voq_size(int out_port, int tclass) const {
    return static_cast<int>(voq_[out_port][tclass].size());
  }
  long pending() const { return static_cast<long>(pending_.size()); }

 private:
  int port_;
  int engines_;
  bool locked_ = false;
  uint8_t seq_;
  int positions_since_lock_ = 0;
  std::array<bool, 256> applied_{};
  std::deque<Cell> pending_;
  std::array<std::array<std::deque<Cell>, kClasses>, kPorts> voq_;
};

}  // namespace tb
