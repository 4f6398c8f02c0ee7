// =============================================================================
// line_card.cpp : ingress line card with VOQs and link lock
// =============================================================================
#include "line_card.h"

#include <algorithm>

namespace tb {

LineCard::LineCard(int port, int engines, uint8_t first_seq)
    : port_(port), engines_(engines), seq_(first_seq) {}

void LineCard::accept(const Cell& cell) { pending_.push_back(cell); }

long LineCard::queued() const {
  long total = static_cast<long>(pending_.size());
  for (const auto& row : voq_)
    for (const auto& queue : row) total += static_cast<long>(queue.size());
  return total;
}

uint64_t LineCard::step(const GrantDelivery& delivery, const EgressReport& egress,
                        std::vector<Cell>& dispatched) {
  ++seq_;
  ++positions_since_lock_;

  // grant word
  const bool good = delivery.valid && crc_ok(delivery.word);
  const GrantWord grant = decode_grant(delivery.word);
  bool apply = false;
  bool echo = false;
  if (good && grant.marker) {
    locked_ = true;
    seq_ = static_cast<uint8_t>(grant.seq);
    positions_since_lock_ = 0;
    applied_.fill(false);
    echo = true;
    apply = true;
  } else if (locked_) {
    // A good word whose seq is not the expected one is treated as missed,
    // because applying a stale copy would send cells for old grants.
    apply = good && grant.seq == seq_;
  }
  applied_[seq_] = apply;

  if (apply) {
    for (int e = 0; e < engines_; ++e) {
      const Grant& g = grant.grant[e];
      if (!g.valid) continue;
      auto& queue = voq_[g.out_port][g.tclass];
      Cell cell;
      if (queue.empty()) {
        cell.null = true;
        cell.in_port = port_;
        cell.out_port = g.out_port;
        cell.tclass = g.tclass;
      } else {
        cell = queue.front();
        queue.pop_front();
      }
      cell.engine = e;
      cell.epoch = delivery.epoch;
      dispatched.push_back(cell);
    }
  }

  // ingress word
  IngressWord word;
  word.seq = seq_;
  word.marker_echo = echo;
  if (locked_) {
    for (int k = 0; k < 3; ++k)
      if (k <= positions_since_lock_ && applied_[static_cast<uint8_t>(seq_ - k)])
        word.status |= 1 << k;
  }

  const int snap_out = seq_ >> 2;
  const int snap_class = seq_ & 3;
  word.snap_count = static_cast<int>(
      std::min<size_t>(voq_[snap_out][snap_class].size(), kSnapMax));

  if (engines_ == 1) {
    word.egress_fc = egress.xoff ? 1 : 0;
  } else {
    word.egress_fc = egress.freed[snap_class] & 0xFF;
    word.egress_empty = egress.empty[snap_class];
  }

  // arrivals, at most two records per word
  while (word.arr_count < 2 && !pending_.empty()) {
    const Cell cell = pending_.front();
    pending_.pop_front();
    word.arr[word.arr_count++] = {cell.out_port, cell.tclass};
    voq_[cell.out_port][cell.tclass].push_back(cell);
  }

  return encode(word);
}

}  // namespace tb
