// =============================================================================
// pack_tb.cpp : lps_itm_pack unit testbench with its own packer
// =============================================================================
#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vpack_dut.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kVoqs         = PACK_VOQS;
constexpr int kCellBytes    = 256;
constexpr int kHeaderBytes  = 16;
constexpr int kPayloadBytes = 240;
constexpr int kSegHeader    = 4;
constexpr int kSegDataMax   = 236;
constexpr int kMinFree      = 5;
constexpr int kBeatBytes    = 64;
constexpr int kSlotCycles   = 8;
constexpr int kSweepSlots   = (kVoqs + kSlotCycles - 1) / kSlotCycles;
constexpr int kLengthMin    = 64;
constexpr int kLengthMax    = 9216;
constexpr int kStartSpacing = 3;
constexpr int kReadySettle  = 4;   // cycles after reset before pack_ready is checked
constexpr int kReadyWindow  = 6;   // cycles of close_ready high that must free pack_ready
constexpr int kHeldWindow   = 3;   // cycles after an end beat in which the close is decided
constexpr int kOpenLate     = 8;
constexpr double kLineBytes = 100e9 / 8 / 480e6;  // bytes per cycle at 100 Gb/s
constexpr int kFraming      = 20;  // preamble and gap of each packet on the wire
constexpr int kStuckCycles  = 2000;     // an offered beat left waiting this long ends the run
constexpr int64_t kWatchdog = 4000000;  // cycles of one run
constexpr size_t kOpenLimit = 8;   // cells of one VOQ opened and not yet handed over
constexpr int kReports      = 3;   // printed findings of each check

// =============================================================================
// Random source
// =============================================================================

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    state_ += 0x9e3779b97f4a7c15ull;
    uint64_t z = state_;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }
  int range(int low, int high) { return low + static_cast<int>(next() % uint64_t(high - low + 1)); }
  bool chance(double probability) { return (next() >> 11) * (1.0 / 9007199254740992.0) < probability; }
  uint32_t word() { return static_cast<uint32_t>(next()); }

 private:
  uint64_t state_;
};

uint64_t name_hash(const std::string& text) {
  uint64_t hash = 1469598103934665603ull;
  for (unsigned char c : text) hash = (hash ^ c) * 1099511628211ull;
  return hash;
}

// =============================================================================
// Port access
// =============================================================================

template <class Signal>
uint8_t get_byte(const Signal& signal, int index) {
  return static_cast<uint8_t>(signal[index / 4] >> (8 * (index % 4)));
}

// =============================================================================
// Cell format
// =============================================================================

uint16_t header_crc(const uint8_t* header) {
  uint16_t crc = 0xFFFF;
  for (int bit = 127; bit >= 16; --bit) {
    const int data = (header[bit / 8] >> (bit % 8)) & 1;
    const int feedback = ((crc >> 15) & 1) ^ data;
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

void seal_header(uint8_t* cell, int voq, int source, int seq, int used) {
  std::memset(cell, 0, kHeaderBytes);
  cell[2] = static_cast<uint8_t>(used);
  cell[3] = static_cast<uint8_t>(seq);
  cell[4] = static_cast<uint8_t>(seq >> 8);
  cell[5] = static_cast<uint8_t>(voq & 0xFF);  // class in bits 41:40, output in 47:42
  cell[6] = static_cast<uint8_t>(source & 0x3F);
  const uint16_t crc = header_crc(cell);
  cell[0] = static_cast<uint8_t>(crc);
  cell[1] = static_cast<uint8_t>(crc >> 8);
}

void put_segment_header(uint8_t* at, int length, bool first, bool last, bool aborted, int pkt_len) {
  at[0] = static_cast<uint8_t>(length);
  at[1] = static_cast<uint8_t>((first ? 1 : 0) | (last ? 2 : 0) | (aborted ? 4 : 0));
  at[2] = static_cast<uint8_t>(first ? pkt_len : 0);
  at[3] = static_cast<uint8_t>(first ? (pkt_len >> 8) & 0x3F : 0);
}

int packet_cells(int length) { return (length + kSegDataMax - 1) / kSegDataMax; }
int packet_pages(int cells) { return (cells > 0) + (cells > 16) + (cells > 32); }

// =============================================================================
// Sequences
// =============================================================================

enum class Held { kZero, kRandom, kFromCloses, kOne };
enum class Voqs { kOne, kFew, kAll, kRoundRobin };

struct Sequence {
  std::string name;
  std::string situation;
  int packets = 2000;
  Voqs voqs = Voqs::kAll;
  int length_low = kLengthMin;
  int length_high = kLengthMax;
  double small_share = 0.4;
  double abort_share = 0.05;
  double trim_share = 0.05;
  double edge_share = 0.0;      // trimmed packets whose length fills the cell exactly
  double gap_share = 0.1;       // idle cycles between beats
  double packet_gap_share = 0.3;
  int packet_gap_max = 20;
  double stall_share = 0.0;     // close_ready low
  int stall_burst = 1;
  Held held = Held::kRandom;
  int release_low = 20;
  int release_high = 400;
  int flush_timeout = 8;
  int bucket_rate = 2;
  int bucket_depth = 8;
  int warmup_slots = 0;         // slots before traffic, to fill the bucket
  bool must_close = false;      // every end with a token and no held cell closes the cell
  bool sweep_live = false;      // every old idle cell closes in time
  bool line_rate = false;       // beats paced to 100 Gb/s with framing
  int reset_every = 0;          // cycles between core resets, 0 for none
  int settings_every = 0;       // cycles between settings changes, 0 for none
  std::vector<int> timeouts;    // FLUSH_TIMEOUT values of the changes
  std::vector<int> rates;
  std::vector<int> depths;
  std::vector<std::string> targets;
};

std::vector<Sequence> make_sequences() {
  std::vector<Sequence> list;
  Sequence s;

  s = Sequence{};
  s.name = "random-mixed-amber";
  s.situation = "Random packets over all VOQs with aborts, trims, gaps and back-pressure";
  s.stall_share = 0.15;
  s.stall_burst = 4;
  s.targets = {"FULL_CLOSE", "EARLY_CLOSE", "ABORTED", "TRIMMED", "STALLED", "MULTI_PACKET_CELL"};
  list.push_back(s);

  s = Sequence{};
  s.name = "one-voq-basalt";
  s.situation = "Back-to-back packets of every size to VOQ 5, no gaps, no back-pressure";
  s.voqs = Voqs::kOne;
  s.gap_share = 0.0;
  s.packet_gap_share = 0.0;
  s.held = Held::kFromCloses;
  s.targets = {"FULL_CLOSE", "MULTI_PACKET_CELL", "BACK_TO_BACK", "START_AT_ONCE", "HELD_END"};
  list.push_back(s);

  s = Sequence{};
  s.name = "start-spacing-cedar";
  s.situation = "64-byte packets every third cycle spread over all VOQs, plenty of tokens";
  s.packets = 3000;
  s.voqs = Voqs::kRoundRobin;
  s.length_low = 64;
  s.length_high = 64;
  s.small_share = 1.0;
  s.abort_share = 0.0;
  s.trim_share = 0.0;
  s.gap_share = 0.0;
  s.packet_gap_share = 0.0;
  s.held = Held::kZero;
  s.bucket_rate = 1;
  s.bucket_depth = 255;
  s.warmup_slots = 270;
  s.flush_timeout = 2000;
  s.must_close = true;
  s.targets = {"EARLY_CLOSE", "BACK_TO_BACK", "MUST_CLOSE_MET"};
  list.push_back(s);

  s = Sequence{};
  s.name = "backpressure-dune";
  s.situation = "close_ready low most of the time in long bursts";
  s.stall_share = 0.6;
  s.stall_burst = 30;
  s.targets = {"FULL_CLOSE", "STALLED", "READY_LOW"};
  list.push_back(s);

  s = Sequence{};
  s.name = "held-release-ibis";
  s.situation = "voq_held follows the closes and releases after 20 to 3,000 cycles";
  s.voqs = Voqs::kFew;
  s.held = Held::kFromCloses;
  s.release_low = 20;
  s.release_high = 3000;
  s.bucket_rate = 1;
  s.bucket_depth = 64;
  s.flush_timeout = 40;
  s.targets = {"EARLY_CLOSE", "HELD_END", "MULTI_PACKET_CELL"};
  list.push_back(s);

  s = Sequence{};
  s.name = "bucket-starved-kestrel";
  s.situation = "One token every 255 slots, depth 1, nothing held";
  s.packets = 1500;
  s.held = Held::kZero;
  s.bucket_rate = 255;
  s.bucket_depth = 1;
  s.flush_timeout = 4;
  s.targets = {"EARLY_CLOSE", "MULTI_PACKET_CELL"};
  list.push_back(s);

  s = Sequence{};
  s.name = "flush-sweep-heron";
  s.situation = "Sparse packets, every VOQ held, timeout 3, plenty of tokens";
  s.packets = 800;
  s.packet_gap_share = 0.8;
  s.packet_gap_max = 200;
  s.held = Held::kOne;
  s.bucket_rate = 1;
  s.bucket_depth = 255;
  s.warmup_slots = 270;
  s.flush_timeout = 3;
  s.sweep_live = true;
  s.targets = {"SWEEP_CLOSE", "SWEEP_WATCHED", "HELD_END"};
  list.push_back(s);

  s = Sequence{};
  s.name = "held-high-plover";
  s.situation = "Every VOQ held, timeout 1,000, so only full closes until the drain";
  s.packets = 1500;
  s.held = Held::kOne;
  s.flush_timeout = 1000;
  s.bucket_rate = 1;
  s.bucket_depth = 255;
  s.targets = {"FULL_CLOSE", "HELD_END", "MULTI_PACKET_CELL"};
  list.push_back(s);

  s = Sequence{};
  s.name = "abort-trim-tern";
  s.situation = "Half the packets aborted or trimmed, a quarter filling a cell exactly";
  s.voqs = Voqs::kFew;
  s.abort_share = 0.25;
  s.trim_share = 0.25;
  s.edge_share = 0.25;
  s.held = Held::kZero;
  s.bucket_rate = 1;
  s.bucket_depth = 255;
  s.warmup_slots = 270;
  s.targets = {"ABORTED", "TRIMMED", "EXACT_FIT_TRIM", "FULL_CLOSE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "max-length-osprey";
  s.situation = "Packets of 8,000 to 9,216 bytes back to back over all VOQs";
  s.packets = 400;
  s.length_low = 8000;
  s.small_share = 0.0;
  s.gap_share = 0.0;
  s.packet_gap_share = 0.0;
  s.stall_share = 0.05;
  s.targets = {"FULL_CLOSE", "START_AT_ONCE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "sweep-burst-marten";
  s.situation = "One short packet to every VOQ, all held, then a full bucket sweeps every cell";
  s.packets = 32;
  s.voqs = Voqs::kRoundRobin;
  s.length_low = 64;
  s.length_high = 200;
  s.small_share = 1.0;
  s.abort_share = 0.0;
  s.trim_share = 0.0;
  s.packet_gap_share = 0.0;
  s.held = Held::kOne;
  s.bucket_rate = 1;
  s.bucket_depth = 255;
  s.warmup_slots = 270;
  s.flush_timeout = 20;
  s.sweep_live = true;
  s.targets = {"SWEEP_CLOSE", "SWEEP_WATCHED"};
  list.push_back(s);

  s = Sequence{};
  s.name = "settings-change-lynx";
  s.situation = "FLUSH_TIMEOUT and BUCKET changed every 3,000 cycles during traffic";
  s.packets = 2500;
  s.packet_gap_share = 0.5;
  s.packet_gap_max = 60;
  s.held = Held::kRandom;
  s.settings_every = 3000;
  s.timeouts = {1, 3, 40, 1000, 2};
  s.rates = {1, 2, 255, 7};
  s.depths = {255, 1, 16, 3};
  s.flush_timeout = 1000;
  s.bucket_rate = 255;
  s.bucket_depth = 1;
  s.sweep_live = true;
  s.targets = {"SETTINGS", "SWEEP_CLOSE", "SWEEP_WATCHED", "EARLY_CLOSE", "CLOSE_FEW_FREE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "line-rate-stoat";
  s.situation = "As settings-change-lynx with the beats paced to 100 Gb/s";
  s.packets = 2500;
  s.gap_share = 0.0;
  s.packet_gap_share = 0.5;
  s.packet_gap_max = 60;
  s.line_rate = true;
  s.held = Held::kRandom;
  s.settings_every = 3000;
  s.timeouts = {1, 3, 40, 1000, 2};
  s.rates = {1, 2, 255, 7};
  s.depths = {255, 1, 16, 3};
  s.flush_timeout = 1000;
  s.bucket_rate = 255;
  s.bucket_depth = 1;
  s.sweep_live = true;
  s.targets = {"SETTINGS", "SWEEP_CLOSE", "SWEEP_WATCHED", "EARLY_CLOSE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "reset-midflight-wren";
  s.situation = "Core reset every 1,500 to 4,000 cycles in the middle of traffic";
  s.packets = 2500;
  s.stall_share = 0.1;
  s.stall_burst = 3;
  s.reset_every = 2500;
  s.targets = {"RESETS", "FULL_CLOSE", "EARLY_CLOSE"};
  list.push_back(s);

  return list;
}

// =============================================================================
// Model state
// =============================================================================

struct Packet {
  int voq = 0;
  int length = 0;
  int cells = 0;
  int pages = 0;
  bool aborted = false;
  bool trimmed = false;
  bool ended = false;
  bool edge = false;
  std::vector<uint8_t> stored;
  std::vector<int64_t> byte_cycle;  // handshake cycle of each stored byte
  int64_t start_cycle = -1;
  int64_t end_cycle = -1;
  int opened = 0;
  bool placed = false;
  bool end_seen = false;
  int end_cells_seen = 0;
  bool tokens_plenty = false;  // a token was certain at the end beat
  bool assumed_more = false;   // a cell closed full before the packet's end was known
};

struct Voq {
  std::deque<int> packets;  // packets with bytes not yet in a closed cell
  int offset = 0;           // bytes of the front packet already in closed cells
  int seq = 0;
  std::deque<int64_t> opens;  // cycles of opens not yet matched by a close
  int64_t last_close = -1;
  int64_t last_end = -1;
  int closed = 0;
  std::deque<int64_t> releases;  // release cycles of closed cells, kFromCloses
  bool held = false;
  int overdue = 0;                // slots past the sweep deadline with tokens to spare
};

// =============================================================================
// Bench
// =============================================================================

class Bench {
 public:
  Bench(const Sequence& sequence, VerilatedContext& context)
      : seq_(sequence), random_(name_hash(sequence.name)), context_(context), dut_(new Vpack_dut(&context)) {}

  bool run();

 private:
  // stimulus
  void new_packet();
  void drive();
  void build_beat(const Packet& packet, int beat);
  void drive_held();

  // checks
  void sample();
  void on_close();
  void on_end_event();
  bool early_legal(int voq, const Packet& packet, int64_t close_cycle, int64_t open_cycle, std::string& why);
  void check_ready();
  void trace() const;
  void tick_bucket();
  void change_settings();
  int timeout_since(int64_t cycle) const;
  void check_sweep();
  void reset_model();
  void fail(const char* check, const std::string& detail);
  void violation(const char* check, const std::string& detail);
  int slot_of(int64_t cycle) const { return static_cast<int>((cycle - reset_cycle_) / kSlotCycles); }

  void clock();
  void core_reset(int cycles);
  bool drained() const;

  const Sequence& seq_;
  Random random_;
  VerilatedContext& context_;
  std::unique_ptr<Vpack_dut> dut_;

 public:
  bool trace_ = false;

 private:
  int64_t cycle_ = 0;
  int64_t reset_cycle_ = 0;
  bool failed_ = false;
  int card_port_ = 0;

  std::vector<Packet> packets_;
  std::vector<Voq> voqs_ = std::vector<Voq>(kVoqs);
  int sending_ = -1;       // packet whose beats are being sent
  int beat_ = 0;           // next beat of that packet
  int beats_ = 0;
  std::vector<int> beat_raw_;
  int64_t last_start_ = -1000;
  int64_t last_end_event_ = -1000;
  bool offered_ = false;     // a beat was offered and not taken, so it stays
  int waiting_ = 0;          // cycles the offered beat has waited
  double line_clock_ = 0;    // first cycle of the next beat at line rate
  int64_t next_start_ = 0;
  int rr_voq_ = 0;
  int sent_ = 0;
  bool traffic_ = true;
  std::vector<int> few_voqs_;

  // per-cycle inputs and history
  std::vector<uint32_t> held_history_;
  std::vector<uint8_t> ready_history_;
  bool close_ready_ = true;
  int stall_left_ = 0;
  bool prev_close_wait_ = false;
  std::vector<uint8_t> prev_cell_;
  std::deque<int> expected_ends_;

  // bucket bounds
  int bucket_high_ = 0;
  int bucket_low_ = 0;
  int last_bucket_slot_ = -1;
  int high_next_ = 0;   // slot of the next token of each bound
  int low_next_ = 0;

  // settings in force, and the cycle of the last change
  int timeout_ = 0;
  int rate_ = 1;
  int depth_ = 1;
  int64_t settings_cycle_ = 0;
  int settings_step_ = 0;
  std::vector<std::pair<int64_t, int>> timeout_log_;
  std::deque<int64_t> recent_ends_;

  // counters
  int64_t closes_ = 0;
  int64_t early_ = 0;
  int64_t closed_pulses_ = 0;
  int64_t early_pulses_ = 0;
  std::map<std::string, int64_t> tally_;
  std::map<std::string, int64_t> violations_;
};

void Bench::fail(const char* check, const std::string& detail) {
  if (failed_) return;
  failed_ = true;
  std::printf("MISMATCH seed %s cycle %" PRId64 " slot %d %s: %s\n", seq_.name.c_str(), cycle_,
              slot_of(cycle_), check, detail.c_str());
}

// A rule broken without harm to the model is counted and the run goes on, so
// that one finding does not hide the others. The run still fails.
void Bench::violation(const char* check, const std::string& detail) {
  if (++violations_[check] <= kReports)
    std::printf("MISMATCH seed %s cycle %" PRId64 " slot %d %s: %s\n", seq_.name.c_str(), cycle_,
                slot_of(cycle_), check, detail.c_str());
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

void Bench::new_packet() {
  Packet packet;
  switch (seq_.voqs) {
    case Voqs::kOne: packet.voq = 5 % kVoqs; break;
    case Voqs::kFew: packet.voq = few_voqs_[random_.range(0, int(few_voqs_.size()) - 1)]; break;
    case Voqs::kRoundRobin: packet.voq = rr_voq_; rr_voq_ = (rr_voq_ + 1) % kVoqs; break;
    default: packet.voq = random_.range(0, kVoqs - 1); break;
  }

  int length;
  if (random_.chance(seq_.small_share)) {
    length = random_.range(seq_.length_low, std::min(seq_.length_high, 300));
  } else if (random_.chance(0.3)) {
    length = std::clamp(kSegDataMax * random_.range(1, 39) + random_.range(-8, 8), seq_.length_low,
                        seq_.length_high);
  } else {
    length = random_.range(std::min(seq_.length_high, std::max(seq_.length_low, 300)), seq_.length_high);
  }
  length = std::clamp(length, kLengthMin, kLengthMax);

  int delivered = length;
  bool err = false;
  if (random_.chance(seq_.edge_share)) {
    // The length ends a cell opened by this packet, and the end beat comes later with no byte.
    length = kSegDataMax * random_.range(1, 3);
    delivered = length + random_.range(kBeatBytes, 3 * kBeatBytes);
    packet.edge = true;
  } else if (random_.chance(seq_.abort_share)) {
    if (random_.chance(0.5)) {
      delivered = random_.range(1, length - 1);
    } else {
      err = true;
    }
  } else if (random_.chance(seq_.trim_share)) {
    delivered = length + random_.range(1, 300);
  }

  packet.length = length;
  packet.cells = packet_cells(length);
  packet.pages = packet_pages(packet.cells);
  packet.aborted = err || delivered != length;
  packet.trimmed = delivered > length;
  packets_.push_back(packet);
  sending_ = int(packets_.size()) - 1;
  beat_ = 0;
  beats_ = (delivered + kBeatBytes - 1) / kBeatBytes;
  beat_raw_.assign(beats_, kBeatBytes);
  beat_raw_.back() = delivered - kBeatBytes * (beats_ - 1);
  if (packet.aborted) ++tally_["ABORTED"];
  if (packet.trimmed) ++tally_["TRIMMED"];
}

void Bench::build_beat(const Packet& packet, int beat) {
  for (int word = 0; word < kBeatBytes / 4; ++word) dut_->beat_data[word] = random_.word();
  const int before = kBeatBytes * beat;
  const int bytes = std::max(0, std::min(packet.length, before + beat_raw_[beat]) - before);
  const bool sop = beat == 0;
  const bool eop = beat == beats_ - 1;
  dut_->beat_sop = sop;
  dut_->beat_eop = eop;
  dut_->beat_bytes = bytes;
  dut_->beat_aborted = eop && packet.aborted;
  dut_->beat_voq = sop ? packet.voq : random_.range(0, 255);
  dut_->beat_length = sop ? packet.length : random_.range(0, 16383);
  dut_->beat_cells = sop ? packet.cells : random_.range(0, 63);
  dut_->beat_pages = sop ? packet.pages : random_.range(0, 3);
}

void Bench::drive() {
  if (sending_ < 0 && traffic_ && sent_ < seq_.packets && cycle_ >= next_start_ &&
      cycle_ >= last_start_ + kStartSpacing && expected_ends_.empty() && cycle_ >= last_end_event_ + 2 &&
      slot_of(cycle_) >= seq_.warmup_slots) {
    new_packet();
    ++sent_;
  }

  const bool paced = seq_.line_rate && cycle_ < line_clock_;
  const bool gap = !offered_ && sending_ >= 0 && ((beat_ > 0 && random_.chance(seq_.gap_share)) || paced);
  if (sending_ >= 0 && !gap) {
    dut_->pack_valid = 1;
    build_beat(packets_[sending_], beat_);
  } else {
    dut_->pack_valid = 0;
    for (int word = 0; word < kBeatBytes / 4; ++word) dut_->beat_data[word] = random_.word();
    dut_->beat_sop = random_.chance(0.5);
    dut_->beat_eop = random_.chance(0.5);
    dut_->beat_bytes = random_.range(0, 64);
    dut_->beat_aborted = random_.chance(0.5);
    dut_->beat_voq = random_.range(0, 255);
    dut_->beat_length = random_.range(0, 16383);
    dut_->beat_cells = random_.range(0, 63);
    dut_->beat_pages = random_.range(0, 3);
  }

  if (stall_left_ > 0) {
    --stall_left_;
    close_ready_ = false;
  } else if (traffic_ && random_.chance(seq_.stall_share / std::max(1, seq_.stall_burst))) {
    stall_left_ = random_.range(0, 2 * seq_.stall_burst);
    close_ready_ = false;
  } else {
    close_ready_ = true;
  }
  dut_->close_ready = close_ready_;
  drive_held();
}

void Bench::drive_held() {
  uint32_t held = 0;
  for (int v = 0; v < kVoqs; ++v) {
    Voq& voq = voqs_[v];
    switch (seq_.held) {
      case Held::kZero: voq.held = false; break;
      case Held::kOne: voq.held = traffic_; break;
      case Held::kRandom:
        if (random_.chance(1.0 / 600)) voq.held = !voq.held;
        if (!traffic_) voq.held = false;
        break;
      case Held::kFromCloses:
        while (!voq.releases.empty() && (voq.releases.front() < cycle_ || !traffic_)) voq.releases.pop_front();
        voq.held = !voq.releases.empty();
        break;
    }
    if (voq.held) held |= 1u << v;
  }
  dut_->voq_held = held;
  held_history_.push_back(held);
}

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------

bool Bench::early_legal(int voq, const Packet& packet, int64_t close_cycle, int64_t open_cycle,
                        std::string& why) {
  const int age = slot_of(close_cycle) - slot_of(open_cycle);
  if (age >= timeout_since(open_cycle)) return true;
  const Voq& state = voqs_[voq];
  for (int64_t c = packet.end_cycle; c <= std::min(packet.end_cycle + kHeldWindow, close_cycle); ++c) {
    const bool held = (held_history_[c] >> voq) & 1u;
    if (!held && state.last_close < c) return true;
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "cell open %d slots (timeout %d), end beat at cycle %" PRId64
                ", voq_held %d there, previous cell of the VOQ handed over at cycle %" PRId64,
                age, timeout_since(open_cycle), packet.end_cycle,
                int((held_history_[packet.end_cycle] >> voq) & 1u), state.last_close);
  why = text;
  return false;
}

void Bench::on_close() {
  uint8_t cell[kCellBytes];
  for (int i = 0; i < kCellBytes; ++i) cell[i] = get_byte(dut_->close_cell, i);
  const int voq_index = cell[5];
  const int evt_voq = dut_->evt_close_voq;
  if (voq_index >= kVoqs) {
    fail("CELL_VOQ", "header output and class " + std::to_string(voq_index) + " outside the build");
    return;
  }
  if (evt_voq != voq_index) {
    fail("EVT_CLOSE_VOQ", "pack_evt.close_voq " + std::to_string(evt_voq) + ", cell header VOQ " +
                              std::to_string(voq_index));
    return;
  }
  Voq& voq = voqs_[voq_index];
  const int used = cell[2];

  if (voq.opens.empty()) {
    fail("CLOSE_WITHOUT_OPEN", "VOQ " + std::to_string(voq_index) + " closed a cell that no open reported");
    return;
  }
  const int64_t open_cycle = voq.opens.front();

  // Lay the cell out from the pending packets of the VOQ, and stop at the
  // first place where it can end with the used bytes seen.
  uint8_t expect[kCellBytes];
  std::memset(expect, 0, sizeof expect);
  int f = 0;
  int index = 0;
  int offset = voq.offset;
  bool matched = false;
  bool full_close = false;
  int boundary_packet = -1;
  std::string reason = "no place to end the cell at used " + std::to_string(used);
  std::vector<int> openers;
  int64_t first_byte_cycle = -1;
  while (index < int(voq.packets.size())) {
    Packet& packet = packets_[voq.packets[index]];
    if (kPayloadBytes - f < kMinFree) break;
    const int capacity = kPayloadBytes - f - kSegHeader;
    const int known = int(packet.stored.size()) - offset;
    if (known <= 0 && !packet.ended) break;
    const bool first = offset == 0;
    if (f == 0) {
      openers.push_back(voq.packets[index]);
      first_byte_cycle = packet.byte_cycle[offset];
    }
    if (known > capacity || (known == capacity && !packet.ended)) {
      // segment fills the cell and the packet continues
      put_segment_header(expect + kHeaderBytes + f, capacity, first, false, false, packet.length);
      std::memcpy(expect + kHeaderBytes + f + kSegHeader, packet.stored.data() + offset, capacity);
      f = kPayloadBytes;
      if (used == f) {
        matched = true;
        full_close = true;
        if (known == capacity) packet.assumed_more = true;
        offset += capacity;
      } else {
        reason = "a segment of packet in progress fills the cell, used " + std::to_string(used);
      }
      break;
    }
    if (!packet.ended) {
      reason = "cell ends at used " + std::to_string(used) + " while the packet at payload byte " +
               std::to_string(f) + " has not ended";
      break;
    }
    put_segment_header(expect + kHeaderBytes + f, known, first, true, packet.aborted, packet.length);
    std::memcpy(expect + kHeaderBytes + f + kSegHeader, packet.stored.data() + offset, known);
    f += kSegHeader + known;
    if (used == f) {
      matched = true;
      full_close = kPayloadBytes - f < kMinFree;
      if (full_close && f < kPayloadBytes) ++tally_["CLOSE_FEW_FREE"];
      boundary_packet = index;
      break;
    }
    if (packet.tokens_plenty && seq_.must_close && kPayloadBytes - f >= kMinFree &&
        voq.last_close < packet.end_cycle - kHeldWindow) {
      violation("MISSED_EARLY_CLOSE", "VOQ " + std::to_string(voq_index) +
                                          " kept its cell open after the packet ending at cycle " +
                                          std::to_string(packet.end_cycle) + " with tokens and no held cell");
    }
    ++index;
    offset = 0;
  }

  if (!matched) {
    fail("CELL_LAYOUT", "VOQ " + std::to_string(voq_index) + " seq " + std::to_string(voq.seq) + ": " + reason);
    return;
  }

  seal_header(expect, voq_index, card_port_, voq.seq, used);
  for (int i = 0; i < kCellBytes; ++i) {
    if (cell[i] != expect[i]) {
      char text[240];
      std::snprintf(text, sizeof text,
                    "VOQ %d seq %d used %d: byte %d expected 0x%02x, seen 0x%02x (payload byte %d)",
                    voq_index, voq.seq, used, i, expect[i], cell[i], i - kHeaderBytes);
      fail("CELL_BYTES", text);
      return;
    }
  }

  // open timing of this cell
  int stalled = 0;
  for (int64_t c = first_byte_cycle; c < open_cycle && c < int64_t(ready_history_.size()); ++c)
    stalled += !ready_history_[c];
  if (open_cycle < first_byte_cycle || open_cycle > first_byte_cycle + kOpenLate + stalled) {
    violation("OPEN_CYCLE", "VOQ " + std::to_string(voq_index) + " open reported at cycle " +
                                std::to_string(open_cycle) + ", first byte of the cell taken at cycle " +
                                std::to_string(first_byte_cycle));
  }

  // early close rules
  if (!full_close) {
    const Packet& last = packets_[voq.packets[boundary_packet]];
    std::string why;
    if (!early_legal(voq_index, last, cycle_, open_cycle, why))
      violation("EARLY_CLOSE_ILLEGAL", "VOQ " + std::to_string(voq_index) + " seq " + std::to_string(voq.seq) + ": " + why);
    ++early_;
    ++tally_["EARLY_CLOSE"];
    if (slot_of(cycle_) - slot_of(open_cycle) >= timeout_since(open_cycle) && last.end_cycle + 16 < cycle_)
      ++tally_["SWEEP_CLOSE"];
    if (last.tokens_plenty && seq_.must_close) ++tally_["MUST_CLOSE_MET"];
    --bucket_high_;
    bucket_low_ = std::max(0, bucket_low_ - 1);
    if (bucket_high_ < 0) {
      violation("BUCKET_OVERDRAW", "early close with no token left (rate " + std::to_string(rate_) +
                                       ", depth " + std::to_string(depth_) + ")");
      bucket_high_ = 0;
    }
  } else {
    ++tally_["FULL_CLOSE"];
  }
  if (boundary_packet > 0 || (boundary_packet < 0 && index > 0)) ++tally_["MULTI_PACKET_CELL"];

  // retire the packets now in closed cells
  for (int opener : openers) ++packets_[opener].opened;
  const int retired = boundary_packet >= 0 ? boundary_packet + 1 : index;
  for (int n = 0; n < retired; ++n) {
    Packet& packet = packets_[voq.packets.front()];
    packet.placed = true;
    if (packet.end_seen && packet.cells - packet.opened != packet.end_cells_seen) {
      fail("END_CELLS", "packet of VOQ " + std::to_string(voq_index) + " length " + std::to_string(packet.length) +
                            ": end_cells expected " + std::to_string(packet.cells - packet.opened) + ", seen " +
                            std::to_string(packet.end_cells_seen));
      return;
    }
    voq.packets.pop_front();
  }
  voq.offset = boundary_packet >= 0 ? 0 : offset;

  voq.opens.pop_front();
  voq.seq = (voq.seq + 1) & 0xFFFF;
  voq.last_close = cycle_;
  ++voq.closed;
  ++closes_;
  if (seq_.held == Held::kFromCloses)
    voq.releases.push_back(cycle_ + random_.range(seq_.release_low, seq_.release_high));
}

void Bench::on_end_event() {
  if (expected_ends_.empty()) {
    fail("END_UNEXPECTED", "end_valid with no end beat waiting");
    return;
  }
  Packet& packet = packets_[expected_ends_.front()];
  expected_ends_.pop_front();
  const int voq = dut_->end_voq;
  const int cells = dut_->end_cells;
  const int pages = dut_->end_pages;
  if (voq != packet.voq || pages != packet.pages) {
    fail("END_EVENT", "expected VOQ " + std::to_string(packet.voq) + " pages " + std::to_string(packet.pages) +
                          ", seen VOQ " + std::to_string(voq) + " pages " + std::to_string(pages));
    return;
  }
  if (cycle_ > packet.end_cycle + 1) {
    fail("END_LATE", "end beat taken at cycle " + std::to_string(packet.end_cycle));
    return;
  }
  packet.end_seen = true;
  last_end_event_ = cycle_;
  packet.end_cells_seen = cells;
  if (packet.placed && packet.cells - packet.opened != cells) {
    fail("END_CELLS", "VOQ " + std::to_string(voq) + ": end_cells expected " +
                          std::to_string(packet.cells - packet.opened) + ", seen " + std::to_string(cells));
  }
}

void Bench::check_ready() {
  const bool ready = dut_->pack_ready;
  ready_history_.push_back(close_ready_ ? 1 : 0);
  if (cycle_ < reset_cycle_ + kReadySettle) return;
  // Only an offered beat counts. The admission handshake of the next packet
  // leaves the cycle after end_valid without a start beat.
  waiting_ = !ready && dut_->pack_valid ? waiting_ + 1 : 0;
  if (waiting_ > kStuckCycles) fail("READY_STUCK", "beat offered for " + std::to_string(waiting_) + " cycles");
  if (!ready && dut_->pack_valid) {
    ++tally_["READY_LOW"];
    bool stalled = false;
    for (int64_t c = std::max(reset_cycle_, cycle_ - kReadyWindow); c <= cycle_; ++c)
      stalled = stalled || !ready_history_[c];
    if (!stalled) violation("READY_LOW", "pack_ready low under a beat with close_ready high for the last " +
                                             std::to_string(kReadyWindow + 1) + " cycles");
  }
}

void Bench::tick_bucket() {
  if (dut_->phase != 0) return;
  const int slot = slot_of(cycle_);
  if (slot == last_bucket_slot_) return;
  last_bucket_slot_ = slot;
  // The upper bound adds a token one slot early and starts with one, the
  // lower bound adds one slot late, so the unit's own count lies between.
  // The upper bound is never cut by the depth, because a lower depth may
  // leave the unit's count above it.
  if (slot >= high_next_) {
    if (bucket_high_ < depth_ + 2) ++bucket_high_;
    high_next_ = slot + rate_;
  }
  if (slot >= low_next_) {
    bucket_low_ = std::min(depth_, bucket_low_ + 1);
    low_next_ = slot + rate_;
  }
}

// A new setting takes effect in some cycle after the change, so the bounds
// assume the earliest effect for the upper bound and the latest for the lower.
void Bench::change_settings() {
  const int index = settings_step_++;
  timeout_ = seq_.timeouts[index % seq_.timeouts.size()];
  rate_ = seq_.rates[index % seq_.rates.size()];
  depth_ = seq_.depths[index % seq_.depths.size()];
  dut_->flush_timeout = timeout_;
  dut_->bucket_rate = rate_;
  dut_->bucket_depth = depth_;
  settings_cycle_ = cycle_;
  timeout_log_.push_back({cycle_, timeout_});
  const int slot = slot_of(cycle_);
  ++bucket_high_;
  high_next_ = slot + rate_;
  bucket_low_ = 0;
  low_next_ = slot + 2 * rate_ + 1;
  ++tally_["SETTINGS"];
}

// smallest FLUSH_TIMEOUT in force from a cycle to now
int Bench::timeout_since(int64_t cycle) const {
  int smallest = timeout_;
  int in_force = timeout_log_.empty() ? timeout_ : timeout_log_.front().second;
  for (const auto& [at, value] : timeout_log_) {
    if (at <= cycle) in_force = value;
    else smallest = std::min(smallest, value);
  }
  return std::min(smallest, in_force);
}

// An idle cell past its timeout and a sweep round must close once the bucket
// holds a token for every cell past its timeout, because the sweep queue is
// served in order, one close per token. The slots in which that holds are
// counted per VOQ.
void Bench::check_sweep() {
  if (!seq_.sweep_live || dut_->phase != 0) return;
  const int slot = slot_of(cycle_);
  std::vector<int> overdue;
  int aged = 0;  // cells the sweep may have queued, each waiting for a token
  for (int v = 0; v < kVoqs; ++v) {
    Voq& voq = voqs_[v];
    const bool busy = sending_ >= 0 && packets_[sending_].voq == v;
    const int age = voq.opens.empty() ? 0 : slot - slot_of(std::max(voq.opens.front(), settings_cycle_));
    aged += !voq.opens.empty() && age >= timeout_;
    if (voq.opens.empty() || busy || voq.last_end + 16 * kSlotCycles > cycle_ || age <= timeout_ + kSweepSlots + 4)
      voq.overdue = 0;
    else
      overdue.push_back(v);
  }
  if (bucket_low_ < 3 + aged) return;
  if (aged) ++tally_["SWEEP_WATCHED"];
  for (int v : overdue) {
    if (++voqs_[v].overdue > kSweepSlots + 4)
      violation("SWEEP_MISSED", "VOQ " + std::to_string(v) + " cell open since cycle " +
                                    std::to_string(voqs_[v].opens.front()) + ", FLUSH_TIMEOUT " + std::to_string(timeout_) +
                                    " and BUCKET rate " + std::to_string(rate_) + " depth " + std::to_string(depth_) +
                                    " since cycle " + std::to_string(settings_cycle_) + ", at least " +
                                    std::to_string(bucket_low_) + " tokens for " + std::to_string(aged) +
                                    " cells past the timeout");
  }
}

void Bench::trace() const {
  std::printf("%8" PRId64 " %d.%d beat %d/%d sop %d eop %d bytes %2d voq %2d | close %d/%d voq %2d used %3d | "
              "open %d/%2d end %d/%2d/%d | held %08x\n",
              cycle_, slot_of(cycle_), int(dut_->phase), int(dut_->pack_valid), int(dut_->pack_ready),
              int(dut_->beat_sop), int(dut_->beat_eop), int(dut_->beat_bytes),
              dut_->pack_valid && dut_->beat_sop ? int(dut_->beat_voq) : -1, int(dut_->close_valid),
              int(dut_->close_ready), get_byte(dut_->close_cell, 5), get_byte(dut_->close_cell, 2),
              int(dut_->open_valid), int(dut_->open_voq), int(dut_->end_valid), int(dut_->end_voq),
              int(dut_->end_cells), dut_->voq_held);
}

void Bench::sample() {
  if (trace_) trace();
  // close handshake
  const bool close_valid = dut_->close_valid;
  const bool close_ready = dut_->close_ready;
  const bool handshake = close_valid && close_ready;
  if (bool(dut_->evt_close_valid) != handshake) {
    fail("EVT_CLOSE", std::string("pack_evt.close_valid ") + (dut_->evt_close_valid ? "1" : "0") +
                          " with close_valid " + (close_valid ? "1" : "0") + " and close_ready " +
                          (close_ready ? "1" : "0"));
    return;
  }
  if (prev_close_wait_) {
    bool same = close_valid;
    for (int i = 0; same && i < kCellBytes; ++i) same = get_byte(dut_->close_cell, i) == prev_cell_[i];
    if (!same) {
      fail("CLOSE_HOLD", "close_valid dropped or close_cell changed before close_ready");
      return;
    }
  }
  prev_close_wait_ = close_valid && !close_ready;
  if (prev_close_wait_) {
    ++tally_["STALLED"];
    prev_cell_.resize(kCellBytes);
    for (int i = 0; i < kCellBytes; ++i) prev_cell_[i] = get_byte(dut_->close_cell, i);
  }

  // opens are recorded before the close of the same cycle, which can be the
  // close of a cell that opened in this cycle
  if (dut_->open_valid) {
    const int voq = dut_->open_voq;
    if (voq >= kVoqs) {
      fail("OPEN_VOQ", "open_voq " + std::to_string(voq));
      return;
    }
    voqs_[voq].opens.push_back(cycle_);
    if (voqs_[voq].opens.size() > kOpenLimit) {
      fail("OPEN_COUNT", "VOQ " + std::to_string(voq) + " has " + std::to_string(voqs_[voq].opens.size()) +
                             " cells opened and not closed");
      return;
    }
  }

  // beat handshake
  const bool beat_taken = dut_->pack_valid && dut_->pack_ready;
  offered_ = dut_->pack_valid && !dut_->pack_ready;
  if (beat_taken) {
    const bool last_beat = beat_ + 1 == beats_;
    line_clock_ = std::max(line_clock_, double(cycle_)) +
                  (beat_raw_[beat_] + (last_beat ? kFraming : 0)) / kLineBytes;
    Packet& packet = packets_[sending_];
    const int bytes = dut_->beat_bytes;
    for (int i = 0; i < bytes; ++i) {
      packet.stored.push_back(get_byte(dut_->beat_data, i));
      packet.byte_cycle.push_back(cycle_);
    }
    if (beat_ == 0) {
      packet.start_cycle = cycle_;
      voqs_[packet.voq].packets.push_back(sending_);
      if (last_start_ + kStartSpacing == cycle_) ++tally_["BACK_TO_BACK"];
      if (cycle_ == std::max(last_start_ + kStartSpacing, last_end_event_ + 2)) ++tally_["START_AT_ONCE"];
      last_start_ = cycle_;
    }
    if (++beat_ == beats_) {
      packet.ended = true;
      packet.end_cycle = cycle_;
      voqs_[packet.voq].last_end = cycle_;
      while (!recent_ends_.empty() && recent_ends_.front() + 16 < cycle_) recent_ends_.pop_front();
      packet.tokens_plenty = bucket_low_ - int(recent_ends_.size()) >= 3 && seq_.held == Held::kZero;
      recent_ends_.push_back(cycle_);
      if ((held_history_.back() >> packet.voq) & 1u) ++tally_["HELD_END"];
      if (packet.edge && packet.stored.size() % kSegDataMax == 0 && dut_->beat_bytes == 0)
        ++tally_["EXACT_FIT_TRIM"];
      // a cell closed full on this packet's bytes before the end was known
      Voq& voq = voqs_[packet.voq];
      if (packet.assumed_more && !voq.packets.empty() && voq.packets.front() == sending_ &&
          voq.offset == int(packet.stored.size())) {
        fail("SEGMENT_LAST_MISSING", "a cell of VOQ " + std::to_string(packet.voq) +
                                         " closed full before the end beat, which brought no byte");
        return;
      }
      expected_ends_.push_back(sending_);
      sending_ = -1;
      next_start_ = cycle_ + (random_.chance(seq_.packet_gap_share) ? random_.range(1, seq_.packet_gap_max) : 0);
    }
  }

  if (dut_->end_valid) on_end_event();
  if (failed_) return;
  if (!expected_ends_.empty() && packets_[expected_ends_.front()].end_cycle + 1 < cycle_) {
    fail("END_MISSING", "no end_valid for the end beat taken at cycle " +
                            std::to_string(packets_[expected_ends_.front()].end_cycle));
    return;
  }

  if (handshake) on_close();
  if (failed_) return;

  closed_pulses_ += dut_->cell_closed;
  early_pulses_ += dut_->early_close;
  check_ready();
  check_sweep();
}

// -----------------------------------------------------------------------------
// Run control
// -----------------------------------------------------------------------------

void Bench::reset_model() {
  for (Voq& voq : voqs_) voq = Voq{};
  sending_ = -1;
  offered_ = false;
  waiting_ = 0;
  line_clock_ = 0;
  expected_ends_.clear();
  recent_ends_.clear();
  prev_close_wait_ = false;
  bucket_high_ = 1;
  bucket_low_ = 0;
  last_bucket_slot_ = -1;
  high_next_ = std::max(rate_ - 1, 1);
  low_next_ = rate_ + 1;
  settings_cycle_ = cycle_;
  closes_ = early_ = closed_pulses_ = early_pulses_ = 0;
  last_start_ = -1000;
  last_end_event_ = -1000;
  stall_left_ = 0;
}

void Bench::clock() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  ++cycle_;
  context_.time(cycle_);  // assertion messages give the cycle
}

void Bench::core_reset(int cycles) {
  dut_->rst_n = 0;
  dut_->pack_valid = 0;
  dut_->close_ready = 0;
  for (int n = 0; n < cycles; ++n) {
    dut_->eval();
    held_history_.push_back(0);
    ready_history_.push_back(0);
    clock();
  }
  dut_->rst_n = 1;
  reset_cycle_ = cycle_;
  reset_model();
  ++tally_["RESETS"];
}

bool Bench::drained() const {
  if (sending_ >= 0 || !expected_ends_.empty()) return false;
  for (const Voq& voq : voqs_)
    if (!voq.opens.empty() || !voq.packets.empty()) return false;
  return true;
}

bool Bench::run() {
  std::printf("sequence %s: %s\n", seq_.name.c_str(), seq_.situation.c_str());
  card_port_ = random_.range(0, 63);
  for (int n = 0; n < 4; ++n) few_voqs_.push_back(random_.range(0, kVoqs - 1));
  dut_->clk = 0;
  dut_->card_port = card_port_;
  timeout_ = seq_.flush_timeout;
  rate_ = seq_.bucket_rate;
  depth_ = seq_.bucket_depth;
  dut_->flush_timeout = timeout_;
  dut_->bucket_rate = rate_;
  dut_->bucket_depth = depth_;
  dut_->eval();
  core_reset(3);
  --tally_["RESETS"];

  int64_t next_reset = seq_.reset_every ? random_.range(seq_.reset_every / 2, seq_.reset_every * 3 / 2) : -1;
  int64_t drain_start = -1;
  // time for every open cell to reach its timeout, wait for a sweep visit and get a token
  int timeout_most = seq_.flush_timeout;
  int rate_most = seq_.bucket_rate;
  for (int value : seq_.timeouts) timeout_most = std::max(timeout_most, value);
  for (int value : seq_.rates) rate_most = std::max(rate_most, value);
  const int64_t drain_limit =
      int64_t(kSlotCycles) * (timeout_most + kSweepSlots + 8 + int64_t(rate_most) * (kVoqs + 2));

  while (!failed_) {
    if (cycle_ > kWatchdog) {
      fail("WATCHDOG", "run longer than " + std::to_string(kWatchdog) + " cycles");
      break;
    }
    if (next_reset >= 0 && cycle_ - reset_cycle_ >= next_reset && traffic_) {
      core_reset(random_.range(1, 3));
      next_reset = random_.range(seq_.reset_every / 2, seq_.reset_every * 3 / 2);
      continue;
    }
    if (traffic_ && sent_ >= seq_.packets && sending_ < 0) {
      traffic_ = false;
      drain_start = cycle_;
    }
    if (!traffic_ && drained() && cycle_ > drain_start + 20) break;
    if (!traffic_ && cycle_ - drain_start > drain_limit) {
      int open = 0;
      for (const Voq& voq : voqs_) open += int(voq.opens.size());
      fail("DRAIN", std::to_string(open) + " cells still open " + std::to_string(drain_limit) +
                        " cycles after the last packet");
      break;
    }

    if (seq_.settings_every && traffic_ && cycle_ - settings_cycle_ >= seq_.settings_every) change_settings();
    drive();
    dut_->eval();
    tick_bucket();
    sample();
    clock();
  }

  if (!failed_ && closed_pulses_ != closes_)
    fail("CELL_CLOSED_COUNT", "cell_closed pulses " + std::to_string(closed_pulses_) + ", closes " + std::to_string(closes_));
  if (!failed_ && early_pulses_ != early_)
    fail("EARLY_CLOSE_COUNT", "early_close pulses " + std::to_string(early_pulses_) + ", early closes " + std::to_string(early_));

  bool targets = true;
  for (const std::string& target : seq_.targets) {
    if (tally_[target] == 0) {
      std::printf("MISSED TARGET %s %s\n", seq_.name.c_str(), target.c_str());
      targets = false;
    }
  }
  std::string tallies;
  for (const auto& [name, count] : tally_) tallies += " " + name + "=" + std::to_string(count);
  for (const auto& [check, count] : violations_)
    std::printf("FAILED CHECK %s %s: %" PRId64 " times\n", seq_.name.c_str(), check.c_str(), count);
  const bool pass = !failed_ && violations_.empty() && targets;
  std::printf("%s pack %s: %d packets, %" PRId64 " cycles,%s\n", pass ? "PASS" : "FAIL", seq_.name.c_str(), sent_,
              cycle_, tallies.c_str());
  return pass;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::string name;
  for (int n = 1; n < argc; ++n)
    if (std::strncmp(argv[n], "+sequence=", 10) == 0) name = argv[n] + 10;

  const std::vector<Sequence> sequences = make_sequences();
  const auto found = std::find_if(sequences.begin(), sequences.end(), [&](const Sequence& s) { return s.name == name; });
  if (found == sequences.end()) {
    std::fprintf(stderr, "usage: %s +sequence=NAME [+verilator+...]\nsequences:", argv[0]);
    for (const Sequence& sequence : sequences) std::fprintf(stderr, " %s", sequence.name.c_str());
    std::fprintf(stderr, "\n");
    return 2;
  }

  VerilatedContext verilated;
  verilated.commandArgs(argc, argv);
  verilated.randSeed(static_cast<int>(name_hash(name) & 0x7fffffff));
  Bench bench(*found, verilated);
  for (int n = 1; n < argc; ++n)
    if (std::strcmp(argv[n], "+trace") == 0) bench.trace_ = true;
  const bool pass = bench.run();
  return pass ? 0 : 1;
}
