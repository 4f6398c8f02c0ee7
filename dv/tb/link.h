// =============================================================================
// link.h : control link delay line with fault injection
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace tb {

struct LinkWord {
  bool valid = false;
  uint64_t word = 0;
  unsigned epoch = 0;
};

// Cells on the data path travel beside the ingress word, with no faults.
template <typename T>
class DelayLine {
 public:
  explicit DelayLine(int delay) : delay_(delay) {}

  T transfer(T sent) {
    line_.push_back(std::move(sent));
    if (static_cast<int>(line_.size()) <= delay_) return T{};
    T out = std::move(line_.front());
    line_.pop_front();
    return out;
  }

  const std::deque<T>& contents() const { return line_; }

 private:
  int delay_;
  std::deque<T> line_;
};

struct LinkFaults {
  double corrupt = 0.0;
  double drop = 0.0;
  double duplicate = 0.0;
  double stale = 0.0;
  double range = 0.0;             // ingress word with good CRC and a range error
  long stale_age = 1;
  struct Run { long first, last; };
  std::vector<Run> losses;        // traffic slots, inclusive
  int marker_offset = -1;         // stale word this many slots before the echo
  struct SeqLoss { int seq; long from; int count; };
  std::vector<SeqLoss> seq_losses;
  double run_rate = 0.0;          // random loss runs, traffic slots only
  long run_shortest = 1;
  long run_longest = 1;
  long run_end = 0;               // no run starts at or after this traffic slot
};

class Link {
 public:
  Link(int delay, uint64_t seed);

  LinkFaults& faults() { return faults_; }

  // Push the word sent in this slot and return the one delivered.
  LinkWord transfer(const LinkWord& sent, long traffic_slot);

  // The word with one range error of section 6.3, sealed again
  uint64_t range_error(uint64_t word);

  // Replace the word delivered `slots_ahead` slots from now by a copy with
  // good CRC that carries `seq` and no marker echo.
  void plant_stale_seq(long slots_ahead, int seq);

  long faults_applied() const { return faults_applied_; }

  // Word of the last transfer as it was sent, before any fault
  const LinkWord& last_sent() const { return last_sent_; }

  // Traffic slots of the words lost by seq, in order
  const std::vector<long>& seq_loss_slots() const { return seq_loss_slots_; }

 private:
  DelayLine<LinkWord> line_;
  std::deque<LinkWord> history_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  LinkFaults faults_;
  long planted_in_ = -1;
  int planted_seq_ = 0;
  long faults_applied_ = 0;
  long run_left_ = 0;
  LinkWord last_sent_;
  std::vector<long> seq_loss_slots_;
};

}  // namespace tb
