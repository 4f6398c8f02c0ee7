// =============================================================================
// link.cpp : control link delay line with fault injection
// =============================================================================
#include "link.h"

#include "words.h"

namespace tb {

Link::Link(int delay, uint64_t seed) : line_(delay), rng_(seed) {}

void Link::plant_stale_seq(long slots_ahead, int seq) {
  planted_in_ = slots_ahead;
  planted_seq_ = seq;
}

LinkWord Link::transfer(const LinkWord& sent, long traffic_slot) {
  LinkWord out = line_.transfer(sent);
  const LinkWord clean = out;
  last_sent_ = clean;

  // faults at the receiving end
  bool faulty = false;
  for (const LinkFaults::Run& run : faults_.losses)
    if (traffic_slot >= run.first && traffic_slot <= run.last) {
      out.valid = false;
      faulty = true;
    }
  if (faults_.run_rate > 0.0 && traffic_slot >= 0) {
    if (run_left_ == 0 && traffic_slot < faults_.run_end && unit_(rng_) < faults_.run_rate)
      run_left_ = faults_.run_shortest + static_cast<long>(rng_() % (faults_.run_longest - faults_.run_shortest + 1));
    if (run_left_ > 0) {
      --run_left_;
      out.valid = false;
      faulty = true;
    }
  }
  for (LinkFaults::SeqLoss& loss : faults_.seq_losses)
    if (!faulty && out.valid && loss.count > 0 && traffic_slot >= loss.from &&
        decode_ingress(out.word).seq == loss.seq) {
      out.valid = false;
      faulty = true;
      --loss.count;
      seq_loss_slots_.push_back(traffic_slot);
    }
  if (!faulty && faults_.drop > 0.0 && unit_(rng_) < faults_.drop) {
    out.valid = false;
    faulty = true;
  }
  if (!faulty && faults_.duplicate > 0.0 && !history_.empty() &&
      unit_(rng_) < faults_.duplicate) {
    out = history_.back();
    faulty = true;
  }
  if (!faulty && faults_.stale > 0.0 && static_cast<long>(history_.size()) >= faults_.stale_age &&
      unit_(rng_) < faults_.stale) {
    out = history_[history_.size() - faults_.stale_age];
    faulty = true;
  }
  if (!faulty && out.valid && faults_.range > 0.0 && unit_(rng_) < faults_.range) {
    out.word = range_error(out.word);
    faulty = true;
  }
  if (!faulty && out.valid && faults_.corrupt > 0.0 && unit_(rng_) < faults_.corrupt) {
    out.word ^= uint64_t{1} << (rng_() % 64);
    faulty = true;
  }
  if (planted_in_ == 0) {
    IngressWord stale = decode_ingress(out.word);
    stale.seq = planted_seq_;
    stale.marker_echo = false;
    out.valid = true;
    out.word = encode(stale);
    faulty = true;
  }
  if (planted_in_ >= 0) --planted_in_;
  if (faulty) ++faults_applied_;

  history_.push_back(clean);
  if (history_.size() > 256) history_.pop_front();
  return out;
}

uint64_t Link::range_error(uint64_t word) {
  enum Kind { kCountThree, kUnusedRecord, kOutputAbove, kEcho, kFlowBits, kKinds };
  IngressWord fields = decode_ingress(word);
  int kind = static_cast<int>(rng_() % kKinds);
  if (kind == kOutputAbove && kPorts == 64) kind = kEcho;
  if (kind == kFlowBits && LPS_ENGINES != 1) kind = kCountThree;

  switch (kind) {
    case kCountThree:
      return seal(word | uint64_t{3} << 54);
    case kUnusedRecord: {
      // output 1 class 1 in the second record, which the count leaves unused
      if (fields.arr_count == 2) fields.arr_count = 1;
      const uint64_t bits = encode(fields) & ~uint64_t{0xFFFF};
      return seal(bits | uint64_t{5} << 38);
    }
    case kOutputAbove:
      fields.arr_count = fields.arr_count == 0 ? 1 : fields.arr_count;
      fields.arr[0].out_port = kPorts + static_cast<int>(rng_() % (64 - kPorts));
      break;
    case kEcho:
      fields.marker_echo = true;
      break;
    default:
      if (rng_() % 2) fields.egress_fc |= 0x2;
      else fields.egress_empty = true;
      break;
  }
  return encode(fields);
}

}  // namespace tb
