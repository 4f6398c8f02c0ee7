// =============================================================================
// packet_source.h : paced on-off packet source of the card input
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "itm_case.h"

namespace itm_tb {

struct Packet {
  uint64_t id = 0;
  int out_port = 0;
  int tclass = 0;
  int length = 0;                 // length field
  int delivered = 0;              // bytes on the wire
  bool err = false;               // err on the end beat
  long start_cycle = -1;          // cycle its start beat was taken
  long start_slot = -1;
  long end_cycle = -1;

  int voq() const { return out_port * kClasses + tclass; }
  bool aborted() const { return err || delivered != length; }
  int stored() const { return delivered < length ? delivered : length; }
};

// Packet byte k, the same for the source and the checkers
uint8_t packet_byte(uint64_t id, int k);

struct PacketBeat {
  bool valid = false;
  bool sop = false;
  bool eop = false;
  int empty = 0;
  bool err = false;
  int out_port = 0;
  int tclass = 0;
  int length = 0;
  uint8_t data[kBeatBytes] = {};
};

class PacketSource {
 public:
  PacketSource(const CaseSpec& spec, uint64_t seed);

  // Beat offered in this cycle. taken() is called when it was accepted.
  const PacketBeat& offer(long cycle, bool generating);
  void taken(long cycle, long slot);

  // Packets whose end beat was taken, in order, until popped by the bench
  std::deque<Packet>& ended() { return ended_; }

  long packets_started() const { return packets_started_; }
  long bytes_started() const { return bytes_started_; }
  bool busy() const { return in_packet_ || have_next_; }

  // Core reset: the packet in progress is lost, and cycles count from 0.
  void abandon();

 private:
  void next_packet(long cycle);
  int draw_size();
  void fill_beat();

  const CaseSpec& spec_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  double bytes_per_cycle_ = 12.5e9 / 480e6;

  bool in_packet_ = false;
  bool have_next_ = false;
  Packet current_;
  int beat_ = 0;
  int beats_ = 0;
  double start_time_ = 0.0;       // cycles, wire pacing
  double gap_ = 0.0;              // idle cycles after the current packet
  long burst_left_ = 0;
  int burst_out_ = 0;
  int burst_class_ = 0;
  PacketBeat beat_out_;
  uint64_t next_id_ = 0;
  long bytes_started_ = 0;
  long packets_started_ = 0;
  std::deque<Packet> ended_;
};

}  // namespace itm_tb
