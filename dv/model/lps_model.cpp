// =============================================================================
// lps_model.cpp : slot-level reference model of the scheduler
// =============================================================================
#include "lps_model.h"

#include <algorithm>
#include <deque>
#include <stdexcept>

namespace lps {

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kLatency       = 2;                  // L
constexpr int kResetRtt      = 64;                 // CTRL.R after reset
constexpr int kHoldSlots     = 64;
constexpr int kMarkerRetry   = 128;
constexpr int kRingDepth     = 128;
constexpr int kAgeLimit      = 120;
constexpr int kRingPositions = 128;
constexpr int kSuspectWords  = 256;
constexpr int kQueueWords    = 8;
constexpr int kWindowOps     = 6;
constexpr int kWindowRes     = 4;
constexpr int kHalfWindowOps = 3;
constexpr int kRttSpan       = 63;
constexpr int kCountMax      = 511;
constexpr int kQuietSlots    = 64 + kLatency + 64;
constexpr int kAuditSlots    = 2 * 64 + kLatency;
constexpr int kHistory       = 128;                // matchings kept per engine
constexpr int kVoqs          = 256;                // {output, class} per input
constexpr int kSweepRows     = 128;                // bank rows, two classes each
constexpr int kSweepPeriod   = 16;                 // slots per sweep
constexpr int kCounterMax    = 0xFFFF;

enum LinkState : int {
  LINK_DOWN    = 0,
  LINK_TRAIN   = 1,
  LINK_MARKER  = 2,
  LINK_UP      = 3,
  LINK_RTT_ERR = 4
};

enum AuditState : int {
  AUDIT_IDLE  = 0,
  AUDIT_MASK  = 1,
  AUDIT_EMPTY = 2
};

enum IrqBit : uint32_t {
  IRQ_LINK_DOWN   = 1u << 0,
  IRQ_FORCED_DOWN = 1u << 1,
  IRQ_RTT_ERR     = 1u << 2
};

// =============================================================================
// Helpers
// =============================================================================

inline uint64_t bit(int index) { return uint64_t{1} << index; }

inline int field(uint64_t word, int low, int width) {
  return static_cast<int>((word >> low) & ((uint64_t{1} << width) - 1));
}

inline int seq8(int64_t value) { return static_cast<int>(value & 255); }

// first set bit at or after start, wrapping
inline int pick(uint64_t candidates, int start) {
  uint64_t upper = candidates & (~uint64_t{0} << start);
  return __builtin_ctzll(upper ? upper : candidates);
}

// 64 x 64 bit matrix transpose by block swaps, bit o of row i to bit i of row o
void transpose(std::array<uint64_t, 64>& rows) {
  uint64_t mask = 0x00000000FFFFFFFFull;
  for (int width = 32; width; width >>= 1, mask ^= mask << width) {
    for (int k = 0; k < 64; k = ((k | width) + 1) & ~width) {
      uint64_t swap = ((rows[k] >> width) ^ rows[k | width]) & mask;
      rows[k | width] ^= swap;
      rows[k] ^= swap << width;
    }
  }
}

struct CrcTable {
  std::array<uint16_t, 256> entry{};
  CrcTable() {
    for (int value = 0; value < 256; ++value) {
      uint16_t crc = static_cast<uint16_t>(value << 8);
      for (int step = 0; step < 8; ++step)
        crc = static_cast<uint16_t>((crc & 0x8000) ? (crc << 1) ^ 0x1021 : crc << 1);
      entry[value] = crc;
    }
  }
};

const CrcTable& crc_table() {
  static const CrcTable table;
  return table;
}

}  // namespace

// =============================================================================
// Control words
// =============================================================================

uint16_t crc16_bytes(const uint8_t* data, std::size_t length) {
  const CrcTable& table = crc_table();
  uint16_t crc = 0xFFFF;
  for (std::size_t index = 0; index < length; ++index)
    crc = static_cast<uint16_t>((crc << 8) ^ table.entry[((crc >> 8) ^ data[index]) & 0xFF]);
  return crc;
}

uint16_t crc16(uint64_t word) {
  uint8_t bytes[6];
  for (int index = 0; index < 6; ++index)
    bytes[index] = static_cast<uint8_t>(word >> (56 - 8 * index));
  return crc16_bytes(bytes, 6);
}

uint64_t seal(uint64_t word) { return (word & ~uint64_t{0xFFFF}) | crc16(word); }

bool crc_ok(uint64_t word) { return crc16(word) == (word & 0xFFFF); }

uint64_t IngressWord::pack() const {
  uint64_t word = 0;
  word |= uint64_t(seq & 0xFF) << 56;
  word |= uint64_t(arr_count & 0x3) << 54;
  word |= uint64_t(arr0.out_port & 0x3F) << 48;
  word |= uint64_t(arr0.tclass & 0x3) << 46;
  word |= uint64_t(arr1.out_port & 0x3F) << 40;
  word |= uint64_t(arr1.tclass & 0x3) << 38;
  word |= uint64_t(snap_count & 0x1FF) << 29;
  word |= uint64_t(status & 0x7) << 26;
  word |= uint64_t(egress_fc & 0xFF) << 18;
  word |= uint64_t(egress_empty) << 17;
  word |= uint64_t(marker_echo) << 16;
  return seal(word);
}

IngressWord IngressWord::unpack(uint64_t word) {
  IngressWord fields;
  fields.seq           = field(word, 56, 8);
  fields.arr_count     = field(word, 54, 2);
  fields.arr0.out_port = field(word, 48, 6);
  fields.arr0.tclass   = field(word, 46, 2);
  fields.arr1.out_port = field(word, 40, 6);
  fields.arr1.tclass   = field(word, 38, 2);
  fields.snap_count    = field(word, 29, 9);
  fields.status        = field(word, 26, 3);
  fields.egress_fc     = field(word, 18, 8);
  fields.egress_empty  = field(word, 17, 1);
  fields.marker_echo   = field(word, 16, 1);
  return fields;
}

uint64_t GrantWord::pack() const {
  uint64_t word = 0;
  word |= uint64_t(seq & 0xFF) << 56;
  word |= uint64_t(marker) << 55;
  if (a.valid)
    word |= (uint64_t{1} << 54) | (uint64_t(a.out_port & 0x3F) << 48) |
            (uint64_t(a.tclass & 0x3) << 46);
  if (b.valid)
    word |= (uint64_t{1} << 45) | (uint64_t(b.out_port & 0x3F) << 39) |
            (uint64_t(b.tclass & 0x3) << 37);
  return seal(word);
}

GrantWord GrantWord::unpack(uint64_t word) {
  GrantWord fields;
  fields.seq        = field(word, 56, 8);
  fields.marker     = field(word, 55, 1);
  fields.a.valid    = field(word, 54, 1);
  fields.a.out_port = field(word, 48, 6);
  fields.a.tclass   = field(word, 46, 2);
  fields.b.valid    = field(word, 45, 1);
  fields.b.out_port = field(word, 39, 6);
  fields.b.tclass   = field(word, 37, 2);
  return fields;
}

// =============================================================================
// Model state
// =============================================================================

struct Model::Impl {
  // per-port link state machine
  struct Link {
    int state = LINK_DOWN;
    int hold = 0;

    int train_count = 0;
    bool train_has_last = false;
    int train_last = 0;

    bool marker_request = false;
    int64_t marker_slot = 0;
    int marker_seq = 0;

    int rtt = 0;
    int delay = 0;
    int next_position = 0;                      // first position not covered
    int bad_count = 0;
    int64_t bad_start = 0;
    int bad_window = 0;                         // down window at the first bad word
    bool suspect = false;
    int good_run = 0;
    bool xoff = false;
    bool went_down = false;
  };

  // operations of one accepted ingress word
  struct QueuedWord {
    int seq = 0;
    int status = 0;
    int res_first = 0;
    int positions = 0;
    int snap_count = 0;
    int arr_count = 0;
    Arrival arrival[2];
    int next_op = 0;
    int total_ops = 0;
  };

  struct RingEntry {
    GrantField grant[2];
  };

  struct MatchingRecord {
    int64_t slot = -1;
    std::vector<GrantField> by_input;
    std::vector<int> by_output;                 // input, or -1
  };

  struct Requests {
    int64_t slot = 0;
    bool diagonal = false;
    int shift = 0;                              // k of a diagonal matching
    std::vector<uint64_t> full;                 // [input] over outputs
    std::vector<uint64_t> first;
    std::vector<uint64_t> tier0;
    std::vector<std::array<uint64_t, 4>> by_class;
    std::array<uint64_t, 4> weighted_eligible{};  // [class] over outputs
  };

  struct Pair {
    int in_port;
    int out_port;
    int tclass;
    bool first_iteration;
  };

  struct SweepAudit {
    int64_t start_slot;
    int out_port;
    int tclass;
  };

  // structure
  int ports;
  int classes;
  int engines;
  uint64_t all_ports;

  // controls
  ModelConfig cfg;
  uint64_t enable_mask = 0;
  uint64_t force_mask = 0;
  std::vector<std::array<int, 4>> quantum;

  // global state
  int64_t slot = 0;
  int rtt_applied = kResetRtt;
  int quiet = 0;
  uint32_t irq = 0;

  std::vector<Link> links;
  std::vector<std::array<int, EVENT_COUNT>> counters;

  // image
  std::vector<uint16_t> image;                  // [input][voq]
  std::vector<uint16_t> inflight;
  std::vector<std::array<uint64_t, 4>> nonempty;  // [input][class] over outputs

  // operation queues and window
  std::vector<std::deque<QueuedWord>> queues;
  std::vector<int> window_ops;
  std::vector<int> window_res;

  // history rings
  std::vector<std::array<RingEntry, kRingDepth>> ring;

  // matching
  std::array<std::vector<int>, 2> grant_ptr;
  std::array<std::vector<int>, 2> accept_ptr;
  std::array<std::vector<std::array<int, 4>>, 2> deficit;  // [engine][output][class]
  std::array<std::vector<MatchingRecord>, 2> history;
  Requests pending_b_requests;
  std::vector<Pair> pending_b_pairs;
  bool pending_b = false;
  std::vector<Grant> commits;
  std::array<long, 2> dropped{};

  // CIOQ2 credits and audits
  std::vector<std::array<int, 4>> credit;
  std::vector<std::array<int, 4>> audit;
  std::vector<std::array<int64_t, 4>> audit_start;
  std::vector<std::array<int, 4>> fc_last;
  std::vector<std::array<int, 4>> returns_gathered;  // slot being stepped
  std::vector<std::array<int, 4>> returns_due;       // previous slot
  std::vector<std::array<long, 4>> grant_returns;    // missed and cancelled
  std::vector<std::array<long, 4>> commit_total;
  std::vector<std::array<Closed, 4>> closed;
  std::vector<SweepAudit> sweep_audits;

  // port registers as read in phase 4 of the last slot
  std::vector<uint32_t> status_read;
  std::vector<uint32_t> credit_read;
  void capture_reads();

  // outputs
  bool tx_active = false;
  std::vector<uint64_t> tx;
  std::array<std::vector<Xbar>, 2> xbar_out;

  explicit Impl(const ModelConfig& config);
  void apply_config(const ModelConfig& config);
  void apply_staged(int point);

  // controls written for a later point of the next step
  std::vector<std::pair<int, ModelConfig>> staged;
  void step(const std::vector<bool>& rx_valid, const std::vector<uint64_t>& rx_word);

  // links
  bool range_ok(uint64_t word) const;
  void count(int port, int event);
  void go_down(int port, int state, bool forced);
  void accept_word(int port, uint64_t word, int res_first);
  void update_link(int port, bool valid, uint64_t word, bool pending);

  // image
  int voq(int out_port, int tclass) const { return out_port * 4 + tclass; }
  void set_image(int in_port, int out_port, int tclass, int value);
  void clear_bank(int in_port);
  void resolve(int in_port, const QueuedWord& word, int position, int grant);
  void serve(int in_port, int op_limit);
  void window_start();
  void window_half(int op_limit);

  // matching
  Requests sample(int engine) const;
  std::vector<Pair> iterate(int engine, const Requests& requests) const;
  void commit(int engine, const Requests& requests, const std::vector<Pair>& pairs);

  // credits
  bool flow_credit() const { return engines == 2; }
  void start_audit(int out_port, int tclass);
  void sweep_bank(int in_port);
  void start_sweep_audits();
  void return_credit(int out_port, int tclass, int amount);
  void add_returns();
  void egress_report(int port, uint64_t word);

  // outputs
  GrantField record(int engine, int64_t matching, int in_port) const;
  void drive_outputs();
};

// =============================================================================
// Construction and controls
// =============================================================================

Model::Impl::Impl(const ModelConfig& config)
    : ports(config.ports), classes(config.classes), engines(config.engines) {
  if (ports < 2 || ports > 64 || classes < 1 || classes > 4 || engines < 1 || engines > 2)
    throw std::invalid_argument("lps::Model: unsupported structure");
  all_ports = ports == 64 ? ~uint64_t{0} : bit(ports) - 1;

  links.resize(ports);
  counters.assign(ports, {});
  image.assign(size_t(ports) * kVoqs, 0);
  inflight.assign(size_t(ports) * kVoqs, 0);
  nonempty.assign(ports, {});
  queues.resize(ports);
  window_ops.assign(ports, 0);
  window_res.assign(ports, 0);
  ring.assign(ports, {});
  credit.assign(ports, {});
  audit.assign(ports, {});
  audit_start.assign(ports, {});
  fc_last.assign(ports, {});
  returns_gathered.assign(ports, {});
  returns_due.assign(ports, {});
  grant_returns.assign(ports, {});
  commit_total.assign(ports, {});
  closed.assign(ports, {});
  for (auto& row : closed) row.fill(Closed{-1, 0, 0});
  status_read.assign(ports, 0);
  credit_read.assign(ports, 0);
  tx.assign(ports, 0);

  for (int engine = 0; engine < 2; ++engine) {
    grant_ptr[engine].assign(ports, 0);
    deficit[engine].assign(ports, {});
    accept_ptr[engine].assign(ports, 0);
    history[engine].resize(kHistory);
    for (MatchingRecord& record : history[engine]) {
      record.by_input.assign(ports, GrantField{});
      record.by_output.assign(ports, -1);
    }
    xbar_out[engine].assign(ports, Xbar{});
  }

  for (int out = 0; out < ports; ++out)
    for (int tclass = 0; tclass < 4; ++tclass) credit[out][tclass] = 128;

  apply_config(config);
}

void Model::Impl::apply_config(const ModelConfig& config) {
  cfg = config;
  cfg.ports = ports;
  cfg.classes = classes;
  cfg.engines = engines;
  cfg.rtt_max &= 0x7F;

  enable_mask = 0;
  force_mask = 0;
  quantum.assign(ports, {1, 1, 1, 1});
  for (int port = 0; port < ports; ++port) {
    bool enabled = port < int(config.port_enable.size()) ? config.port_enable[port] : true;
    bool forced = port < int(config.force_down.size()) ? config.force_down[port] : false;
    if (enabled) enable_mask |= bit(port);
    if (forced) force_mask |= bit(port);
    if (port < int(config.quantum.size()))
      for (int tclass = 1; tclass < 4; ++tclass)
        quantum[port][tclass] = config.quantum[port][tclass] & 0xF;
  }
}

void Model::Impl::apply_staged(int point) {
  for (const auto& [at, config] : staged)
    if (at <= point) apply_config(config);
  staged.erase(std::remove_if(staged.begin(), staged.end(),
                              [point](const auto& entry) { return entry.first <= point; }),
               staged.end());
}

// =============================================================================
// Links
// =============================================================================

bool Model::Impl::range_ok(uint64_t word) const {
  int arr_count = field(word, 54, 2);
  if (arr_count == 3) return false;

  int record[2] = {field(word, 46, 8), field(word, 38, 8)};
  for (int index = 0; index < 2; ++index) {
    if (index >= arr_count) {
      if (record[index] != 0) return false;
    } else if ((record[index] >> 2) >= ports || (record[index] & 3) >= classes) {
      return false;
    }
  }

  if (!flow_credit() && (field(word, 19, 7) != 0 || field(word, 17, 1) != 0)) return false;
  return true;
}

void Model::Impl::count(int port, int event) {
  int& value = counters[port][event];
  if (value < kCounterMax) ++value;
  if (event == EVENT_LINK_DOWN) irq |= IRQ_LINK_DOWN;
  if (event == EVENT_FORCED_DOWN) irq |= IRQ_FORCED_DOWN;
  if (event == EVENT_RTT_ERR) irq |= IRQ_RTT_ERR;
}

void Model::Impl::go_down(int port, int state, bool forced) {
  Link& link = links[port];
  bool was_up = link.state == LINK_UP;

  if (was_up) {
    count(port, EVENT_LINK_DOWN);
    if (forced) count(port, EVENT_FORCED_DOWN);
    link.went_down = true;

    if (flow_credit()) sweep_bank(port);
  }

  queues[port].clear();
  link.state = state;
  link.hold = 0;
  link.xoff = false;
  link.bad_count = 0;
  link.train_count = 0;
  link.train_has_last = false;
  link.marker_request = false;
}

void Model::Impl::accept_word(int port, uint64_t word, int res_first) {
  Link& link = links[port];
  int seq = field(word, 56, 8);

  QueuedWord queued;
  queued.seq = seq;
  queued.status = field(word, 26, 3);
  queued.res_first = res_first;
  queued.positions = ((seq - res_first) & 255) + 1;
  queued.snap_count = field(word, 29, 9);
  queued.arr_count = field(word, 54, 2);
  queued.arrival[0] = {field(word, 48, 6), field(word, 46, 2)};
  queued.arrival[1] = {field(word, 40, 6), field(word, 38, 2)};
  queued.total_ops = queued.positions * engines + 1 + queued.arr_count;
  queues[port].push_back(queued);

  link.next_position = (seq + 1) & 255;
  if (++link.good_run >= kSuspectWords) {
    link.good_run = kSuspectWords;
    link.suspect = false;
  }

  if (flow_credit())
    egress_report(port, word);
  else
    link.xoff = field(word, 18, 1);
}

void Model::Impl::update_link(int port, bool valid, uint64_t word, bool pending) {
  Link& link = links[port];
  bool forced = (force_mask >> port) & 1;
  bool crc_good = crc_ok(word);
  bool echo = field(word, 16, 1);
  bool range_good = range_ok(word);
  int seq = field(word, 56, 8);

  switch (link.state) {
    case LINK_DOWN:
    case LINK_RTT_ERR: {
      if (link.hold < kHoldSlots) ++link.hold;
      if (link.hold >= kHoldSlots && !forced && !pending) {
        link.state = LINK_TRAIN;
        link.train_count = 0;
        link.train_has_last = false;
      }
      break;
    }

    case LINK_TRAIN: {
      if (forced || pending) {
        go_down(port, LINK_DOWN, false);
        break;
      }
      if (!(valid && crc_good && range_good && !echo)) {
        link.train_count = 0;
        link.train_has_last = false;
        break;
      }
      bool consecutive = link.train_has_last && seq == ((link.train_last + 1) & 255);
      link.train_count = consecutive ? link.train_count + 1 : 1;
      link.train_last = seq;
      link.train_has_last = true;
      if (link.train_count >= std::max(cfg.up_thresh & 0xFF, 1)) {
        link.state = LINK_MARKER;
        link.marker_request = true;
        link.marker_slot = slot + 1;
        link.marker_seq = seq8(slot + 1);
      }
      break;
    }

    case LINK_MARKER: {
      if (forced || pending) {
        go_down(port, LINK_DOWN, false);
        break;
      }
      if (valid && crc_good && echo && range_good && seq == link.marker_seq) {
        int rtt = static_cast<int>(slot - link.marker_slot);
        link.rtt = rtt;
        if (rtt < rtt_applied - kRttSpan || rtt > rtt_applied) {
          count(port, EVENT_RTT_ERR);
          go_down(port, LINK_RTT_ERR, false);
          break;
        }
        link.delay = rtt_applied - rtt;
        link.state = LINK_UP;
        link.bad_count = 0;
        if (flow_credit())
          for (int tclass = 0; tclass < classes; ++tclass) start_audit(port, tclass);
        accept_word(port, word, link.marker_seq);
        break;
      }
      if (slot - link.marker_slot >= kMarkerRetry - 1) {
        link.marker_request = true;
        link.marker_slot = slot + 1;
        link.marker_seq = seq8(slot + 1);
      }
      break;
    }

    case LINK_UP: {
      // A pending R takes the link down as well, otherwise the change could
      // wait forever on a link that stays up.
      if (forced || pending) {
        go_down(port, LINK_DOWN, forced);
        break;
      }
      if (link.bad_count > 0 && slot - link.bad_start >= link.bad_window)
        link.bad_count = 0;

      int event = -1;
      if (!valid)
        event = EVENT_SEQ;
      else if (!crc_good)
        event = EVENT_CRC;
      else if (!range_good || echo)
        event = EVENT_RANGE;
      else if (seq != seq8(slot - link.rtt))
        event = EVENT_SEQ;
      else if (int(queues[port].size()) >= kQueueWords)
        event = EVENT_RANGE;

      if (event < 0) {
        accept_word(port, word, link.next_position);
      } else {
        count(port, event);
        link.suspect = true;
        link.good_run = 0;
        if (link.bad_count == 0) {
          link.bad_start = slot;
          link.bad_window = cfg.down_window & 0xFF;
        }
        if (++link.bad_count >= std::max(cfg.down_thresh & 0xFF, 1)) {
          go_down(port, LINK_DOWN, false);
          break;
        }
      }

      const int age = (seq8(slot) - link.next_position) & 255;
      if (age >= kAgeLimit && age < kRingPositions) go_down(port, LINK_DOWN, true);
      break;
    }

    default:
      break;
  }
}

// =============================================================================
// Image and operation window
// =============================================================================

void Model::Impl::set_image(int in_port, int out_port, int tclass, int value) {
  image[size_t(in_port) * kVoqs + voq(out_port, tclass)] = static_cast<uint16_t>(value);
  if (value > 0)
    nonempty[in_port][tclass] |= bit(out_port);
  else
    nonempty[in_port][tclass] &= ~bit(out_port);
}

void Model::Impl::clear_bank(int in_port) {
  std::fill_n(image.begin() + size_t(in_port) * kVoqs, kVoqs, 0);
  std::fill_n(inflight.begin() + size_t(in_port) * kVoqs, kVoqs, 0);
  nonempty[in_port] = {};
}

void Model::Impl::resolve(int in_port, const QueuedWord& word, int position, int grant_index) {
  const GrantField& grant = ring[in_port][position % kRingDepth].grant[grant_index];
  if (!grant.valid) return;

  size_t entry = size_t(in_port) * kVoqs + voq(grant.out_port, grant.tclass);
  int count_i = image[entry];
  int count_n = inflight[entry];
  int age = (word.seq - position) & 255;

  inflight[entry] = static_cast<uint16_t>(std::max(count_n - 1, 0));
  if (age <= 2 && !((word.status >> age) & 1)) {
    set_image(in_port, grant.out_port, grant.tclass, std::min(count_i + 1, kCountMax));
    count(in_port, EVENT_MISSED);
    if (flow_credit()) {
      return_credit(grant.out_port, grant.tclass, 1);
      ++grant_returns[grant.out_port][grant.tclass];
    }
  } else if (age > 2) {
    count(in_port, EVENT_AMBIGUOUS);
    if (flow_credit()) start_audit(grant.out_port, grant.tclass);
  }
}

void Model::Impl::serve(int in_port, int op_limit) {
  std::deque<QueuedWord>& queue = queues[in_port];
  while (!queue.empty() && window_ops[in_port] < op_limit) {
    QueuedWord& word = queue.front();
    int res_ops = word.positions * engines;

    if (word.next_op < res_ops) {
      int grant_index = word.next_op % engines;
      if (grant_index == 0) {
        if (window_res[in_port] == kWindowRes) break;
        ++window_res[in_port];
      }
      resolve(in_port, word, (word.res_first + word.next_op / engines) & 255, grant_index);
    } else if (word.next_op == res_ops) {
      int out = word.seq >> 2;
      int tclass = word.seq & 3;
      if (out < ports && tclass < classes) {
        size_t entry = size_t(in_port) * kVoqs + voq(out, tclass);
        int count_n = inflight[entry];
        int value = word.snap_count < kCountMax
                        ? std::max(word.snap_count - count_n, 0)
                        : std::max<int>(image[entry], kCountMax - count_n);
        set_image(in_port, out, tclass, value);
      }
    } else {
      const Arrival& arrival = word.arrival[word.next_op - res_ops - 1];
      size_t entry = size_t(in_port) * kVoqs + voq(arrival.out_port, arrival.tclass);
      set_image(in_port, arrival.out_port, arrival.tclass,
                std::min<int>(image[entry] + 1, kCountMax));
    }

    ++window_ops[in_port];
    if (++word.next_op == word.total_ops) queue.pop_front();
  }
}

void Model::Impl::window_start() {
  std::fill(window_ops.begin(), window_ops.end(), 0);
  std::fill(window_res.begin(), window_res.end(), 0);
  for (int port = 0; port < ports; ++port)
    if (links[port].went_down) clear_bank(port);
}

void Model::Impl::window_half(int op_limit) {
  for (int port = 0; port < ports; ++port)
    if (!queues[port].empty()) serve(port, op_limit);
}

// =============================================================================
// Matching
// =============================================================================

Model::Impl::Requests Model::Impl::sample(int engine) const {
  Requests requests;
  requests.slot = slot;
  int half = ports / 2;
  requests.diagonal = slot % half == 0;
  requests.shift = static_cast<int>((slot / half) % ports);
  requests.full.assign(ports, 0);
  requests.first.assign(ports, 0);
  requests.tier0.assign(ports, 0);
  requests.by_class.assign(ports, {});

  // outputs open per class
  uint64_t up_mask = 0;
  for (int port = 0; port < ports; ++port)
    if (links[port].state == LINK_UP) up_mask |= bit(port);
  uint64_t open = up_mask & enable_mask;
  std::array<uint64_t, 4> class_open{};
  std::array<uint64_t, 4> positive{};
  for (int out = 0; out < ports; ++out) {
    for (int tclass = 0; tclass < classes; ++tclass) {
      bool allowed = flow_credit()
                         ? credit[out][tclass] > 0 && audit[out][tclass] == AUDIT_IDLE
                         : !links[out].xoff;
      if (allowed) class_open[tclass] |= bit(out);
      if (deficit[engine][out][tclass] > 0) positive[tclass] |= bit(out);
    }
  }
  if (!cfg.enable) open = 0;

  // class selection per pair
  std::vector<uint64_t> with_deficit(ports, 0);
  for (int in = 0; in < ports; ++in) {
    if (!((open >> in) & 1)) continue;
    std::array<uint64_t, 4> eligible{};
    for (int tclass = 0; tclass < classes; ++tclass)
      eligible[tclass] = nonempty[in][tclass] & open & class_open[tclass];

    uint64_t taken = eligible[0];
    uint64_t chosen_positive = 0;
    std::array<uint64_t, 4>& by_class = requests.by_class[in];
    by_class[0] = eligible[0];
    for (int tclass = 1; tclass < classes; ++tclass) {
      by_class[tclass] = eligible[tclass] & positive[tclass] & ~taken;
      taken |= by_class[tclass];
      chosen_positive |= by_class[tclass];
    }
    for (int tclass = 1; tclass < classes; ++tclass) {
      uint64_t lowest = eligible[tclass] & ~taken;
      by_class[tclass] |= lowest;
      taken |= lowest;
      requests.weighted_eligible[tclass] |= eligible[tclass];
    }

    requests.full[in] = taken;
    requests.tier0[in] = eligible[0];
    with_deficit[in] = chosen_positive;
  }

  // reduced matrix of the first iteration
  uint64_t column_positive = 0;
  for (int in = 0; in < ports; ++in)
    if (!requests.tier0[in]) column_positive |= with_deficit[in];
  for (int in = 0; in < ports; ++in) {
    if (requests.tier0[in])
      requests.first[in] = requests.tier0[in];
    else
      requests.first[in] = requests.full[in] & (with_deficit[in] | ~column_positive);
  }
  return requests;
}

std::vector<Model::Impl::Pair> Model::Impl::iterate(int engine, const Requests& requests) const {
  std::array<uint64_t, 64> column_full{};
  std::array<uint64_t, 64> column_first{};
  std::array<uint64_t, 64> column_tier0{};
  std::copy(requests.full.begin(), requests.full.end(), column_full.begin());
  std::copy(requests.first.begin(), requests.first.end(), column_first.begin());
  std::copy(requests.tier0.begin(), requests.tier0.end(), column_tier0.begin());
  transpose(column_full);
  transpose(column_first);
  transpose(column_tier0);

  const std::vector<int>& gptr = grant_ptr[engine];
  const std::vector<int>& aptr = accept_ptr[engine];
  int shift = requests.shift;
  uint64_t free_in = all_ports;
  uint64_t free_out = all_ports;
  std::array<uint64_t, 64> offers{};
  std::vector<Pair> pairs;

  for (int iteration = 0; iteration < 3; ++iteration) {
    const std::array<uint64_t, 64>& column = iteration == 0 ? column_first : column_full;
    bool diagonal = iteration == 0 && requests.diagonal;

    // grant
    uint64_t offered_to = 0;
    for (uint64_t outs = free_out; outs; outs &= outs - 1) {
      int out = __builtin_ctzll(outs);
      uint64_t candidates = column[out] & free_in;
      if (!candidates) continue;
      uint64_t tier0 = candidates & column_tier0[out];
      if (tier0) candidates = tier0;
      int start = diagonal ? (out - shift + ports) % ports : gptr[out];
      int in = pick(candidates, start);
      offers[in] |= bit(out);
      offered_to |= bit(in);
    }

    // accept
    for (uint64_t ins = offered_to; ins; ins &= ins - 1) {
      int in = __builtin_ctzll(ins);
      uint64_t candidates = offers[in];
      offers[in] = 0;
      uint64_t tier0 = candidates & requests.tier0[in];
      if (tier0) candidates = tier0;
      int start = diagonal ? (in + shift) % ports : aptr[in];
      int out = pick(candidates, start);

      int tclass = 0;
      while (!((requests.by_class[in][tclass] >> out) & 1)) ++tclass;
      pairs.push_back({in, out, tclass, iteration == 0});
      free_in &= ~bit(in);
      free_out &= ~bit(out);
    }
  }
  return pairs;
}

void Model::Impl::commit(int engine, const Requests& requests, const std::vector<Pair>& pairs) {
  MatchingRecord& record = history[engine][requests.slot % kHistory];
  record.slot = requests.slot;
  std::fill(record.by_input.begin(), record.by_input.end(), GrantField{});
  std::fill(record.by_output.begin(), record.by_output.end(), -1);

  // validate and commit
  for (const Pair& pair : pairs) {
    bool covered = (nonempty[pair.in_port][pair.tclass] >> pair.out_port) & 1;
    if (!covered || (flow_credit() && credit[pair.out_port][pair.tclass] == 0)) {
      ++dropped[engine];
      continue;
    }

    size_t entry = size_t(pair.in_port) * kVoqs + voq(pair.out_port, pair.tclass);
    set_image(pair.in_port, pair.out_port, pair.tclass, image[entry] - 1);
    inflight[entry] = static_cast<uint16_t>(std::min(inflight[entry] + 1, kCountMax));
    if (flow_credit()) --credit[pair.out_port][pair.tclass];
    ++commit_total[pair.out_port][pair.tclass];

    record.by_input[pair.in_port] = {true, pair.out_port, pair.tclass};
    record.by_output[pair.out_port] = pair.in_port;
    commits.push_back({engine, pair.in_port, pair.out_port, pair.tclass});

    if (pair.first_iteration && !requests.diagonal) {
      grant_ptr[engine][pair.out_port] = (pair.in_port + 1) % ports;
      accept_ptr[engine][pair.in_port] = (pair.out_port + 1) % ports;
    }
    int& charged = deficit[engine][pair.out_port][pair.tclass];
    if (pair.tclass > 0 && charged > 0) --charged;
  }

  // deficit refill
  std::vector<std::array<int, 4>>& own = deficit[engine];
  for (int out = 0; out < ports; ++out) {
    bool spent = true;
    for (int tclass = 1; tclass < classes; ++tclass)
      if (((requests.weighted_eligible[tclass] >> out) & 1) && own[out][tclass] != 0)
        spent = false;
    if (spent)
      for (int tclass = 1; tclass < classes; ++tclass) own[out][tclass] = quantum[out][tclass];
  }
}

// =============================================================================
// Credits
// =============================================================================

void Model::Impl::start_audit(int out_port, int tclass) {
  audit[out_port][tclass] = AUDIT_MASK;
  audit_start[out_port][tclass] = slot;
  credit[out_port][tclass] = 0;
}

// The bank is read as the window of the previous slot left it. The commit of
// m_A of that slot is taken out again, because the link down cancels it.
void Model::Impl::sweep_bank(int in_port) {
  GrantField cancelled = record(0, slot - 1, in_port);
  int phase_offset = 8 * static_cast<int>(slot % kSweepPeriod) + 4;

  for (int out = 0; out < ports; ++out) {
    for (int tclass = 0; tclass < classes; ++tclass) {
      int count_n = inflight[size_t(in_port) * kVoqs + voq(out, tclass)];
      bool recent = cancelled.valid && cancelled.out_port == out && cancelled.tclass == tclass;
      if (count_n <= (recent ? 1 : 0)) continue;

      int row = 2 * out + (tclass >> 1);
      int cycle = ((row - phase_offset) % kSweepRows + kSweepRows) % kSweepRows;
      int64_t read_slot = slot + (cycle + 4) / 8;
      sweep_audits.push_back({read_slot + 1, out, tclass});
    }
  }
}

void Model::Impl::start_sweep_audits() {
  auto due = [this](const SweepAudit& found) { return found.start_slot == slot; };
  for (const SweepAudit& found : sweep_audits)
    if (due(found)) start_audit(found.out_port, found.tclass);
  sweep_audits.erase(std::remove_if(sweep_audits.begin(), sweep_audits.end(), due),
                     sweep_audits.end());
}

void Model::Impl::return_credit(int out_port, int tclass, int amount) {
  returns_gathered[out_port][tclass] += amount;
}

void Model::Impl::add_returns() {
  int capacity = cfg.credit_cap & 0xFF;
  for (int out = 0; out < ports; ++out) {
    for (int tclass = 0; tclass < classes; ++tclass) {
      int sum = returns_due[out][tclass];
      if (sum == 0 || audit[out][tclass] != AUDIT_IDLE) continue;
      int value = credit[out][tclass] + sum;
      if (value > capacity) {
        value = capacity;
        count(out, EVENT_CREDIT);
      }
      credit[out][tclass] = value;
    }
  }
}

void Model::Impl::egress_report(int port, uint64_t word) {
  int tclass = field(word, 56, 2);
  if (tclass >= classes) return;
  int freed = field(word, 18, 8);
  bool empty = field(word, 17, 1);

  if (audit[port][tclass] == AUDIT_IDLE) {
    return_credit(port, tclass, (freed - fc_last[port][tclass]) & 255);
  } else if (audit[port][tclass] == AUDIT_EMPTY && empty) {
    audit[port][tclass] = AUDIT_IDLE;
    credit[port][tclass] = cfg.credit_cap & 0xFF;
  }
  fc_last[port][tclass] = freed;
}

// =============================================================================
// Port registers
// =============================================================================

// Taken after the words of the slot and before the sweep audits and credit
// returns that follow the sampling of engine A.
void Model::Impl::capture_reads() {
  for (int port = 0; port < ports; ++port) {
    const Link& link = links[port];
    uint32_t status = static_cast<uint32_t>(link.state) | uint32_t(link.suspect) << 3 |
                      uint32_t(link.xoff) << 4 | static_cast<uint32_t>(link.rtt & 0x7F) << 16 |
                      static_cast<uint32_t>(link.delay & 0x3F) << 24;
    uint32_t credits = 0;
    if (flow_credit())
      for (int tclass = 0; tclass < classes; ++tclass) {
        if (audit[port][tclass] != AUDIT_IDLE) status |= 1u << (8 + tclass);
        credits |= static_cast<uint32_t>(credit[port][tclass] & 0xFF) << (8 * tclass);
      }
    status_read[port] = status;
    credit_read[port] = credits;
  }
}

// =============================================================================
// Slot step
// =============================================================================

GrantField Model::Impl::record(int engine, int64_t matching, int in_port) const {
  if (matching < 0) return {};
  const MatchingRecord& entry = history[engine][matching % kHistory];
  return entry.slot == matching ? entry.by_input[in_port] : GrantField{};
}

void Model::Impl::drive_outputs() {
  // grant words of the next slot, written to the ring as they depart
  for (int port = 0; port < ports; ++port) {
    const Link& link = links[port];
    GrantWord word;
    word.seq = seq8(slot + 1);
    word.marker = link.marker_request;
    if (link.state == LINK_UP) {
      word.a = record(0, slot - 1 - link.delay, port);
      if (engines == 2) word.b = record(1, slot - 1 - link.delay, port);
    } else if (flow_credit()) {
      // a record left in the delay line by a link down is cancelled in the
      // slot in which its word would have been built
      for (int engine = 0; engine < engines; ++engine) {
        GrantField grant = record(engine, slot - 1 - link.delay, port);
        if (!grant.valid) continue;
        return_credit(grant.out_port, grant.tclass, 1);
        ++grant_returns[grant.out_port][grant.tclass];
      }
    }
    RingEntry& entry = ring[port][(slot + 1) % kRingDepth];
    entry.grant[0] = word.a;
    entry.grant[1] = word.b;
    tx[port] = word.pack();
  }
  tx_active = true;

  // crossbar configuration of the next slot
  int64_t matching = slot + 1 - kLatency - rtt_applied;
  for (int engine = 0; engine < engines; ++engine) {
    const MatchingRecord& entry = history[engine][(matching + kHistory) % kHistory];
    bool present = matching >= 0 && entry.slot == matching;
    for (int out = 0; out < ports; ++out) {
      int in = present ? entry.by_output[out] : -1;
      xbar_out[engine][out] = in < 0 ? Xbar{} : Xbar{true, in};
    }
  }
}

void Model::Impl::step(const std::vector<bool>& rx_valid, const std::vector<uint64_t>& rx_word) {
  if (int(rx_valid.size()) < ports || int(rx_word.size()) < ports)
    throw std::invalid_argument("lps::Model::step: one word per port expected");
  commits.clear();
  apply_staged(Model::POINT_WORDS);
  bool pending = cfg.rtt_max != rtt_applied;

  // credit returns of the previous slot fall due
  returns_due.swap(returns_gathered);
  for (auto& sums : returns_gathered) sums = {};

  // audit drain time
  if (flow_credit())
    for (int out = 0; out < ports; ++out)
      for (int tclass = 0; tclass < classes; ++tclass)
        if (audit[out][tclass] == AUDIT_MASK && slot - audit_start[out][tclass] >= kAuditSlots)
          audit[out][tclass] = AUDIT_EMPTY;

  // ingress words and link state machines
  for (Link& link : links) {
    link.went_down = false;
    link.marker_request = false;
  }
  for (int port = 0; port < ports; ++port)
    update_link(port, rx_valid[port], rx_word[port], pending);

  // change of R
  // The quiet count starts at zero after core reset, so an R written right
  // after reset still waits the full 130 slots.
  bool any_up = false;
  for (const Link& link : links) any_up |= link.state == LINK_UP;
  quiet = any_up ? 0 : std::min(quiet + 1, kQuietSlots);
  if (pending && quiet >= kQuietSlots) rtt_applied = cfg.rtt_max;

  // matchings and operation window
  if (engines == 1) {
    apply_staged(Model::POINT_SAMPLE_A);
    capture_reads();
    Requests requests = sample(0);
    std::vector<Pair> pairs = iterate(0, requests);
    window_start();
    window_half(kWindowOps);
    apply_staged(Model::POINT_COMMIT_A);
    commit(0, requests, pairs);
  } else {
    apply_staged(Model::POINT_SAMPLE_A);
    capture_reads();
    Requests requests = sample(0);
    std::vector<Pair> pairs = iterate(0, requests);
    start_sweep_audits();                       // after engine A has sampled
    add_returns();
    window_start();
    window_half(kHalfWindowOps);
    apply_staged(Model::POINT_COMMIT_B);
    if (pending_b) commit(1, pending_b_requests, pending_b_pairs);
    apply_staged(Model::POINT_SAMPLE_B);
    pending_b_requests = sample(1);
    pending_b_pairs = iterate(1, pending_b_requests);
    pending_b = true;
    window_half(kWindowOps);
    apply_staged(Model::POINT_COMMIT_A);
    commit(0, requests, pairs);
    std::stable_partition(commits.begin(), commits.end(),
                          [](const Grant& grant) { return grant.engine == 0; });
  }

  apply_staged(Model::POINT_COUNT);
  drive_outputs();

  // classes closed to grants at the end of this slot
  for (int out = 0; out < ports; ++out)
    for (int tclass = 0; tclass < classes; ++tclass)
      if (links[out].state != LINK_UP || audit[out][tclass] != AUDIT_IDLE)
        closed[out][tclass] = {slot, commit_total[out][tclass], grant_returns[out][tclass]};
  ++slot;
}

// =============================================================================
// Public interface
// =============================================================================

Model::Model(const ModelConfig& cfg) : impl_(std::make_shared<Impl>(cfg)) {}

void Model::set_config(const ModelConfig& cfg) { impl_->apply_config(cfg); }

void Model::set_config(const ModelConfig& cfg, int point) {
  if (point <= POINT_WORDS)
    impl_->apply_config(cfg);
  else
    impl_->staged.emplace_back(point, cfg);
}

void Model::step(const std::vector<bool>& rx_valid, const std::vector<uint64_t>& rx_word) {
  impl_->step(rx_valid, rx_word);
}

uint64_t Model::slot() const { return static_cast<uint64_t>(impl_->slot); }

bool Model::tx_valid(int port) const { return impl_->tx_active && port >= 0 && port < impl_->ports; }

uint64_t Model::tx_word(int port) const { return impl_->tx.at(port); }

Xbar Model::xbar(int engine, int out_port) const {
  if (engine < 0 || engine >= impl_->engines) return {};
  return impl_->xbar_out[engine].at(out_port);
}

int Model::image(int in_port, int out_port, int tclass) const {
  return impl_->image.at(size_t(in_port) * kVoqs + out_port * 4 + tclass);
}

int Model::inflight(int in_port, int out_port, int tclass) const {
  return impl_->inflight.at(size_t(in_port) * kVoqs + out_port * 4 + tclass);
}

namespace {

struct Hasher {
  uint64_t value = 0xCBF29CE484222325ull;
  void add(uint64_t item) {
    value ^= item + 0x9E3779B97F4A7C15ull + (value << 6) + (value >> 2);
  }
  void add_config(const ModelConfig& cfg) {
    add(cfg.enable);
    add(static_cast<uint64_t>(cfg.rtt_max));
    add(static_cast<uint64_t>(cfg.up_thresh));
    add(static_cast<uint64_t>(cfg.down_thresh));
    add(static_cast<uint64_t>(cfg.down_window));
    add(static_cast<uint64_t>(cfg.credit_cap));
  }
  void add_grant(const GrantField& grant) {
    add(static_cast<uint64_t>(grant.valid) << 16 | static_cast<uint64_t>(grant.out_port) << 4 |
        static_cast<uint64_t>(grant.tclass));
  }
};

}  // namespace

uint64_t Model::fingerprint() const {
  const Impl& m = *impl_;
  Hasher hash;

  // controls
  hash.add_config(m.cfg);
  hash.add(m.enable_mask);
  hash.add(m.force_mask);
  for (const auto& row : m.quantum)
    for (const int value : row) hash.add(static_cast<uint64_t>(value));
  for (const auto& [point, config] : m.staged) {
    hash.add(static_cast<uint64_t>(point));
    hash.add_config(config);
    for (const bool bit : config.port_enable) hash.add(bit);
    for (const bool bit : config.force_down) hash.add(bit);
    for (const auto& row : config.quantum)
      for (const int value : row) hash.add(static_cast<uint64_t>(value));
  }

  // global state and links
  hash.add(static_cast<uint64_t>(m.slot));
  hash.add(static_cast<uint64_t>(m.rtt_applied));
  hash.add(static_cast<uint64_t>(m.quiet));
  hash.add(m.irq);
  for (const Impl::Link& link : m.links) {
    for (const int64_t value : {int64_t(link.state), int64_t(link.hold), int64_t(link.train_count),
                                int64_t(link.train_has_last), int64_t(link.train_last),
                                int64_t(link.marker_request), link.marker_slot, int64_t(link.marker_seq),
                                int64_t(link.rtt), int64_t(link.delay), int64_t(link.next_position),
                                int64_t(link.bad_count), link.bad_start, int64_t(link.bad_window),
                                int64_t(link.suspect),
                                int64_t(link.good_run), int64_t(link.xoff), int64_t(link.went_down)})
      hash.add(static_cast<uint64_t>(value));
  }
  for (const auto& row : m.counters)
    for (const int value : row) hash.add(static_cast<uint64_t>(value));

  // image, queues and rings
  for (const uint16_t value : m.image) hash.add(value);
  for (const uint16_t value : m.inflight) hash.add(value);
  for (const auto& queue : m.queues) {
    hash.add(queue.size());
    for (const Impl::QueuedWord& word : queue)
      for (const int value : {word.seq, word.status, word.res_first, word.positions, word.snap_count,
                              word.arr_count, word.arrival[0].out_port, word.arrival[0].tclass,
                              word.arrival[1].out_port, word.arrival[1].tclass, word.next_op, word.total_ops})
        hash.add(static_cast<uint64_t>(value));
  }
  for (const auto& ring : m.ring)
    for (const Impl::RingEntry& entry : ring) {
      hash.add_grant(entry.grant[0]);
      hash.add_grant(entry.grant[1]);
    }

  // matching
  for (int engine = 0; engine < 2; ++engine) {
    for (const int value : m.grant_ptr[engine]) hash.add(static_cast<uint64_t>(value));
    for (const int value : m.accept_ptr[engine]) hash.add(static_cast<uint64_t>(value));
    for (const auto& row : m.deficit[engine])
      for (const int value : row) hash.add(static_cast<uint64_t>(value));
    for (const Impl::MatchingRecord& record : m.history[engine]) {
      hash.add(static_cast<uint64_t>(record.slot));
      for (const GrantField& grant : record.by_input) hash.add_grant(grant);
    }
  }
  hash.add(m.pending_b);
  for (const Impl::Pair& pair : m.pending_b_pairs)
    hash.add(static_cast<uint64_t>(pair.in_port) << 24 | static_cast<uint64_t>(pair.out_port) << 16 |
             static_cast<uint64_t>(pair.tclass) << 8 | static_cast<uint64_t>(pair.first_iteration));
  for (const uint64_t row : m.pending_b_requests.full) hash.add(row);
  for (const auto& row : m.pending_b_requests.by_class)
    for (const uint64_t value : row) hash.add(value);
  for (const uint64_t value : m.pending_b_requests.weighted_eligible) hash.add(value);
  hash.add(m.pending_b_requests.diagonal);

  // credits and audits
  for (const auto* table : {&m.credit, &m.audit, &m.fc_last, &m.returns_gathered, &m.returns_due})
    for (const auto& row : *table)
      for (const int value : row) hash.add(static_cast<uint64_t>(value));
  for (const auto& row : m.audit_start)
    for (const int64_t value : row) hash.add(static_cast<uint64_t>(value));
  for (const auto* table : {&m.grant_returns, &m.commit_total})
    for (const auto& row : *table)
      for (const long value : row) hash.add(static_cast<uint64_t>(value));
  for (const Impl::SweepAudit& found : m.sweep_audits) {
    hash.add(static_cast<uint64_t>(found.start_slot));
    hash.add(static_cast<uint64_t>(found.out_port) << 8 | static_cast<uint64_t>(found.tclass));
  }
  return hash.value;
}

int Model::link_state(int port) const { return impl_->links.at(port).state; }
int Model::rtt(int port) const { return impl_->links.at(port).rtt; }
int Model::delay(int port) const { return impl_->links.at(port).delay; }
bool Model::suspect(int port) const { return impl_->links.at(port).suspect; }

const std::vector<Model::Grant>& Model::last_commits() const { return impl_->commits; }

long Model::validation_drops(int engine) const { return impl_->dropped.at(engine); }

bool Model::r_pending() const { return impl_->cfg.rtt_max != impl_->rtt_applied; }
int Model::rtt_applied() const { return impl_->rtt_applied; }
bool Model::xoff(int port) const { return impl_->links.at(port).xoff; }
int Model::credit(int out_port, int tclass) const { return impl_->credit.at(out_port).at(tclass); }
int Model::credit_returns(int out_port, int tclass) const {
  return impl_->returns_gathered.at(out_port).at(tclass);
}
long Model::grant_returns(int out_port, int tclass) const {
  return impl_->grant_returns.at(out_port).at(tclass);
}
long Model::commit_total(int out_port, int tclass) const {
  return impl_->commit_total.at(out_port).at(tclass);
}
Model::Closed Model::last_closed(int out_port, int tclass) const {
  return impl_->closed.at(out_port).at(tclass);
}
int Model::egress_seen(int out_port, int tclass) const { return impl_->fc_last.at(out_port).at(tclass); }
int Model::audit(int out_port, int tclass) const { return impl_->audit.at(out_port).at(tclass); }
uint32_t Model::port_status_read(int port) const { return impl_->status_read.at(port); }
uint32_t Model::credit_read(int out_port) const { return impl_->credit_read.at(out_port); }
int Model::counter(int port, Event event) const { return impl_->counters.at(port).at(event); }
void Model::clear_counter(int port, Event event) { impl_->counters.at(port).at(event) = 0; }
uint32_t Model::irq_status() const { return impl_->irq; }
void Model::clear_irq(uint32_t bits) { impl_->irq &= ~bits; }

int Model::deficit(int engine, int out_port, int tclass) const {
  return impl_->deficit.at(engine).at(out_port).at(tclass);
}

int Model::grant_pointer(int engine, int out_port) const {
  return impl_->grant_ptr.at(engine).at(out_port);
}

int Model::accept_pointer(int engine, int in_port) const {
  return impl_->accept_ptr.at(engine).at(in_port);
}

int Model::queue_words(int in_port) const { return static_cast<int>(impl_->queues.at(in_port).size()); }

// =============================================================================
// Register file
// =============================================================================

namespace {

constexpr uint32_t kBuildIdent      = 0x4C;
constexpr uint32_t kVersionMajor    = 1;
constexpr uint32_t kVersionMinor    = 0;
constexpr uint32_t kIrqBits         = 0x7;
constexpr uint32_t kImageValid      = 0x80000000u;
constexpr uint32_t kImageSelectBits = 0x0000FF3Fu;

uint32_t lane_mask(uint32_t strobe) {
  uint32_t lanes = 0;
  for (int lane = 0; lane < 4; ++lane)
    if ((strobe >> lane) & 1) lanes |= 0xFFu << (8 * lane);
  return lanes;
}

uint32_t ctrl_bits(const ModelConfig& cfg) {
  return uint32_t(cfg.enable) | static_cast<uint32_t>(cfg.rtt_max & 0x7F) << 8;
}

uint32_t link_cfg_bits(const ModelConfig& cfg) {
  return static_cast<uint32_t>(cfg.up_thresh & 0xFF) | static_cast<uint32_t>(cfg.down_thresh & 0xFF) << 8 |
         static_cast<uint32_t>(cfg.down_window & 0xFF) << 16;
}

bool port_enabled(const ModelConfig& cfg, int port) {
  return port < int(cfg.port_enable.size()) ? cfg.port_enable[port] : true;
}

bool port_forced(const ModelConfig& cfg, int port) {
  return port < int(cfg.force_down.size()) ? cfg.force_down[port] : false;
}

int port_quantum(const ModelConfig& cfg, int port, int tclass) {
  return port < int(cfg.quantum.size()) ? cfg.quantum[port][tclass] & 0xF : 1;
}

uint32_t port_ctrl_bits(const ModelConfig& cfg, int port) {
  return uint32_t(port_enabled(cfg, port)) | uint32_t(port_forced(cfg, port)) << 1;
}

uint32_t quantum_bits(const ModelConfig& cfg, int port) {
  uint32_t bits = 0;
  for (int tclass = 1; tclass < 4; ++tclass)
    bits |= static_cast<uint32_t>(port_quantum(cfg, port, tclass)) << (4 * (tclass - 1));
  return bits;
}

bool same_controls(const ModelConfig& a, const ModelConfig& b, int ports) {
  if (ctrl_bits(a) != ctrl_bits(b) || link_cfg_bits(a) != link_cfg_bits(b) ||
      (a.credit_cap & 0xFF) != (b.credit_cap & 0xFF))
    return false;
  for (int port = 0; port < ports; ++port)
    if (port_ctrl_bits(a, port) != port_ctrl_bits(b, port) || quantum_bits(a, port) != quantum_bits(b, port))
      return false;
  return true;
}

}  // namespace

Registers::Registers(int ports, int engines) : ports_(ports), engines_(engines) {}

RegisterType Registers::type(uint32_t address) const {
  if (address & 3) return REG_UNMAPPED;
  if (address < REG_PORT_BASE) {
    switch (address) {
      case REG_BUILD_ID:
      case REG_IMG_DATA:
      case REG_SLOT:
        return REG_RO;
      case REG_CTRL:
      case REG_LINK_CFG:
      case REG_CREDIT_CFG:
      case REG_IRQ_ENABLE:
      case REG_IMG_SEL:
        return REG_RW;
      case REG_IRQ_STATUS:
        return REG_W1C;
      default:
        return REG_UNMAPPED;
    }
  }
  const uint32_t port = (address - REG_PORT_BASE) / REG_PORT_SIZE;
  const uint32_t offset = (address - REG_PORT_BASE) % REG_PORT_SIZE;
  if (port >= uint32_t(ports_) || offset > PORT_REG_LAST) return REG_UNMAPPED;
  if (offset == PORT_REG_CTRL || offset == PORT_REG_QUANTUM) return REG_RW;
  if (offset == PORT_REG_STATUS || offset == PORT_REG_CREDIT) return REG_RO;
  return REG_RC;
}

bool Registers::port_register(uint32_t address) const {
  return address >= REG_PORT_BASE && type(address) != REG_UNMAPPED;
}

// ports as two decimal digits
uint32_t Registers::build_id() const {
  return kBuildIdent << 24 | kVersionMajor << 20 | kVersionMinor << 16 | static_cast<uint32_t>(engines_) << 8 |
         static_cast<uint32_t>(ports_ / 10) << 4 | static_cast<uint32_t>(ports_ % 10);
}

RegisterWrite Registers::decode(uint32_t address, uint32_t data, uint32_t strobe, const ModelConfig& cfg) const {
  RegisterWrite write;
  write.cfg = cfg;
  const RegisterType kind = type(address);
  if (kind == REG_UNMAPPED) {
    write.error = true;
    return write;
  }
  const uint32_t lanes = lane_mask(strobe);
  if (lanes == 0 || kind == REG_RO) return write;
  const auto merge = [lanes, data](uint32_t current) { return (current & ~lanes) | (data & lanes); };

  ModelConfig& next = write.cfg;
  next.port_enable.resize(ports_, true);
  next.force_down.resize(ports_, false);
  next.quantum.resize(ports_, {1, 1, 1, 1});

  // global registers
  if (address == REG_CTRL) {
    const int rtt = static_cast<int>((data >> 8) & 0x7F);
    if ((strobe & 2) && (rtt < 1 || rtt > 64)) {
      write.error = true;
      write.cfg = cfg;
      return write;
    }
    const uint32_t bits = merge(ctrl_bits(cfg));
    next.enable = bits & 1;
    next.rtt_max = static_cast<int>((bits >> 8) & 0x7F);
  } else if (address == REG_LINK_CFG) {
    const uint32_t bits = merge(link_cfg_bits(cfg));
    next.up_thresh = static_cast<int>(bits & 0xFF);
    next.down_thresh = static_cast<int>((bits >> 8) & 0xFF);
    next.down_window = static_cast<int>((bits >> 16) & 0xFF);
  } else if (address == REG_CREDIT_CFG) {
    next.credit_cap = static_cast<int>(merge(static_cast<uint32_t>(cfg.credit_cap & 0xFF)) & 0xFF);
  } else if (address == REG_IRQ_ENABLE) {
    write.irq_enable = true;
    write.irq_enable_bits = merge(irq_enable_) & kIrqBits;
  } else if (address == REG_IRQ_STATUS) {
    if (strobe & 1) write.irq_clear = data & kIrqBits;
  } else if (address == REG_IMG_SEL) {
    write.image_select = true;
    write.image_select_bits = merge(image_select_) & kImageSelectBits;
    write.image_read = (strobe & 3) != 0;
  }

  // port registers
  if (address >= REG_PORT_BASE) {
    const int port = static_cast<int>((address - REG_PORT_BASE) / REG_PORT_SIZE);
    const uint32_t offset = (address - REG_PORT_BASE) % REG_PORT_SIZE;
    if (offset == PORT_REG_CTRL) {
      const uint32_t bits = merge(port_ctrl_bits(cfg, port));
      next.port_enable[port] = bits & 1;
      next.force_down[port] = (bits >> 1) & 1;
    } else if (offset == PORT_REG_QUANTUM) {
      const uint32_t bits = merge(quantum_bits(cfg, port));
      for (int tclass = 1; tclass < 4; ++tclass)
        next.quantum[port][tclass] = static_cast<int>((bits >> (4 * (tclass - 1))) & 0xF);
    } else if (kind == REG_RC && (strobe & 3)) {
      write.counter_port = port;
      write.counter_event = static_cast<Event>((offset - PORT_REG_COUNT) / 4);
    }
  }

  write.control = !same_controls(cfg, next, ports_);
  return write;
}

void Registers::apply(const RegisterWrite& write) {
  if (write.error) return;
  if (write.irq_enable) irq_enable_ = write.irq_enable_bits;
  if (write.image_select) image_select_ = write.image_select_bits;
  if (write.image_read) {
    image_state_ = IMAGE_PENDING;
    image_expected_.clear();
  }
}

RegisterValue Registers::value(uint32_t address, const ModelConfig& cfg, const Model& model) const {
  RegisterValue read;
  if (type(address) == REG_UNMAPPED) {
    read.mask = 0;
    return read;
  }
  switch (address) {
    case REG_BUILD_ID:   read.value = build_id(); return read;
    case REG_CTRL:       read.value = ctrl_bits(cfg) | uint32_t(cfg.rtt_max != model.rtt_applied()) << 16; return read;
    case REG_LINK_CFG:   read.value = link_cfg_bits(cfg); return read;
    case REG_CREDIT_CFG: read.value = static_cast<uint32_t>(cfg.credit_cap & 0xFF); return read;
    case REG_IRQ_STATUS: read.value = model.irq_status(); return read;
    case REG_IRQ_ENABLE: read.value = irq_enable_; return read;
    case REG_IMG_SEL:    read.value = image_select_; return read;
    case REG_IMG_DATA:
    case REG_SLOT:       read.mask = 0; return read;
    default:             break;
  }

  const int port = static_cast<int>((address - REG_PORT_BASE) / REG_PORT_SIZE);
  const uint32_t offset = (address - REG_PORT_BASE) % REG_PORT_SIZE;
  if (offset == PORT_REG_CTRL) {
    read.value = port_ctrl_bits(cfg, port);
  } else if (offset == PORT_REG_QUANTUM) {
    read.value = quantum_bits(cfg, port);
  } else if (offset == PORT_REG_STATUS) {
    // r and delay are given in every state, 0 until the first echo
    read.value = model.port_status_read(port);
  } else if (offset == PORT_REG_CREDIT) {
    read.value = model.credit_read(port);
  } else {
    read.value = static_cast<uint32_t>(model.counter(port, static_cast<Event>((offset - PORT_REG_COUNT) / 4)));
  }
  return read;
}

bool Registers::image_in_range(uint32_t select) const {
  const int input = static_cast<int>(select & 0x3F);
  const int output = static_cast<int>((select >> 10) & 0x3F);
  const int tclass = static_cast<int>((select >> 8) & 3);
  return input < ports_ && output < ports_ && tclass < 4;
}

uint32_t Registers::image_value(uint32_t select, const Model& model) const {
  if (!image_in_range(select)) return kImageValid;
  const int input = static_cast<int>(select & 0x3F);
  const int output = static_cast<int>((select >> 10) & 0x3F);
  const int tclass = static_cast<int>((select >> 8) & 3);
  return kImageValid | static_cast<uint32_t>(model.inflight(input, output, tclass) & 0x1FF) << 16 |
         static_cast<uint32_t>(model.image(input, output, tclass) & 0x1FF);
}

void Registers::image_expect(uint32_t value) {
  if (image_state_ != IMAGE_PENDING) return;
  if (std::find(image_expected_.begin(), image_expected_.end(), value) == image_expected_.end())
    image_expected_.push_back(value);
}

void Registers::image_observe(const Model& model) {
  if (image_state_ == IMAGE_PENDING) image_expect(image_value(image_select_, model));
}

// A count that changed while the read was outstanding may also show a state
// between two slots, so such a read is busy rather than wrong.
Registers::ImageCheck Registers::image_check(uint32_t seen) {
  switch (image_state_) {
    case IMAGE_RESET:
      return seen == 0 ? IMAGE_RIGHT : IMAGE_WRONG;
    case IMAGE_DONE:
      return seen == image_latched_ ? IMAGE_RIGHT : IMAGE_WRONG;
    case IMAGE_PENDING:
      break;
  }
  if (!(seen & kImageValid)) return IMAGE_WAITING;
  image_state_ = IMAGE_DONE;
  image_latched_ = seen;
  if (std::find(image_expected_.begin(), image_expected_.end(), seen) != image_expected_.end()) return IMAGE_RIGHT;
  return image_expected_.size() > 1 ? IMAGE_BUSY : IMAGE_WRONG;
}

}  // namespace lps
