// =============================================================================
// packet_source.cpp : paced on-off packet source of the card input
// =============================================================================
#include "packet_source.h"

#include <algorithm>
#include <cmath>
#include <numeric>

namespace itm_tb {

uint8_t packet_byte(uint64_t id, int k) {
  uint64_t x = id * 0x9E3779B97F4A7C15ull + static_cast<uint64_t>(k) * 0xBF58476D1CE4E5B9ull + 0x632BE59BD9B4E019ull;
  x ^= x >> 31;
  x *= 0x94D049BB133111EBull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x);
}

PacketSource::PacketSource(const CaseSpec& spec, uint64_t seed) : spec_(spec), rng_(seed) {}

int PacketSource::draw_size() {
  const int size = spec_.sizes[rng_() % spec_.sizes.size()];
  if (size != kSizeMix) return size;

  // mixed sizes: the three named sizes and lengths between them
  const double draw = unit_(rng_);
  if (draw < 0.40) return 64;
  if (draw < 0.50) return 65 + static_cast<int>(rng_() % (1500 - 65));
  if (draw < 0.85) return 1500;
  if (draw < 0.95) return 1501 + static_cast<int>(rng_() % (9216 - 1501));
  return 9216;
}

void PacketSource::next_packet(long cycle) {
  if (burst_left_ == 0) {
    long length = 1;
    if (spec_.burst > 1.0) {
      std::geometric_distribution<long> extra(1.0 / spec_.burst);
      length += extra(rng_);
    }
    burst_left_ = length;
    const int first = spec_.output_first;
    const int last = spec_.output_last < 0 ? kSchedulerPorts - 1 : spec_.output_last;
    burst_out_ = unit_(rng_) < spec_.hotspot ? 0 : first + static_cast<int>(rng_() % (last - first + 1));

    const double total = std::accumulate(spec_.class_mix.begin(), spec_.class_mix.end(), 0.0);
    double draw = unit_(rng_) * total;
    burst_class_ = kClasses - 1;
    for (int c = 0; c < kClasses; ++c) {
      if (draw < spec_.class_mix[c]) {
        burst_class_ = c;
        break;
      }
      draw -= spec_.class_mix[c];
    }
  }
  --burst_left_;

  current_ = Packet{};
  current_.id = next_id_++;
  current_.out_port = burst_out_;
  current_.tclass = burst_class_;
  current_.length = draw_size();
  current_.delivered = current_.length;
  if (spec_.short_rate > 0.0 && unit_(rng_) < spec_.short_rate) {
    const int change = 1 + static_cast<int>(rng_() % 64);
    current_.delivered = rng_() % 2 ? current_.length + change : std::max(1, current_.length - change);
  }
  current_.err = spec_.abort_rate > 0.0 && unit_(rng_) < spec_.abort_rate;
  beats_ = (current_.delivered + kBeatBytes - 1) / kBeatBytes;
  have_next_ = true;

  // idle gap after a burst, sized for the offered load
  const double wire = (current_.delivered + 20) / bytes_per_cycle_;
  if (!spec_.paced) start_time_ = static_cast<double>(cycle);
  if (burst_left_ == 0 && spec_.load < 1.0) {
    std::exponential_distribution<double> gap(spec_.load / (wire * spec_.burst * (1.0 - spec_.load)));
    gap_ = gap(rng_);
  } else {
    gap_ = 0.0;
  }
}

void PacketSource::fill_beat() {
  const bool last = beat_ == beats_ - 1;
  beat_out_.valid = true;
  beat_out_.sop = beat_ == 0;
  beat_out_.eop = last;
  beat_out_.empty = last ? beats_ * kBeatBytes - current_.delivered : 0;
  beat_out_.err = last && current_.err;
  beat_out_.out_port = current_.out_port;
  beat_out_.tclass = current_.tclass;
  beat_out_.length = current_.length & 0x3FFF;
  const int base = beat_ * kBeatBytes;
  for (int k = 0; k < kBeatBytes; ++k)
    beat_out_.data[k] = base + k < current_.delivered ? packet_byte(current_.id, base + k)
                                                      : static_cast<uint8_t>(rng_());
}

const PacketBeat& PacketSource::offer(long cycle, bool generating) {
  if (!in_packet_) {
    beat_out_.valid = false;
    const bool more = spec_.load > 0.0 && (spec_.packets == 0 || static_cast<long>(next_id_) < spec_.packets);
    if (!have_next_ && generating && more) next_packet(cycle);
    const bool due = !spec_.paced || static_cast<double>(cycle) + 1e-9 >= std::ceil(start_time_ - 1e-9);
    if (have_next_ && due) {
      in_packet_ = true;
      beat_ = 0;
      fill_beat();
    }
  }
  return beat_out_;
}

void PacketSource::abandon() {
  in_packet_ = false;
  have_next_ = false;
  beat_out_.valid = false;
  burst_left_ = 0;
  start_time_ = 0.0;
  gap_ = 0.0;
}

void PacketSource::taken(long cycle, long slot) {
  if (!in_packet_) return;
  if (beat_ == 0) {
    current_.start_cycle = cycle;
    current_.start_slot = slot;
    bytes_started_ += current_.delivered;
    ++packets_started_;
    // the next start by wire time, counted from the later of plan and fact
    const double wire = (current_.delivered + 20) / bytes_per_cycle_;
    start_time_ = std::max(start_time_, static_cast<double>(cycle)) + wire + gap_;
  }
  ++beat_;
  if (beat_ == beats_) {
    current_.end_cycle = cycle;
    ended_.push_back(current_);
    in_packet_ = false;
    have_next_ = false;
    beat_out_.valid = false;
  } else {
    fill_beat();
  }
}

}  // namespace itm_tb
