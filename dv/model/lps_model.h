// =============================================================================
// lps_model.h : slot-level reference model of the scheduler
// =============================================================================
#pragma once

#include <array>
#include <cstddef>
#include <memory>
#include <cstdint>
#include <vector>

namespace lps {

// ---------------------------------------------------------------------------
// Controls as written through the registers
// ---------------------------------------------------------------------------
struct ModelConfig {
  int ports = 64;
  int classes = 4;
  int engines = 1;
  bool enable = false;
  int rtt_max = 64;        // R as written
  int up_thresh = 8;
  int down_thresh = 4;
  int down_window = 32;
  int credit_cap = 128;
  std::vector<bool> port_enable;                // default all true
  std::vector<bool> force_down;                 // default all false
  std::vector<std::array<int, 4>> quantum;      // [output][class], 1..3 used
};

struct Xbar {
  bool valid = false;
  int in_port = 0;
};

// ---------------------------------------------------------------------------
// Control words
// ---------------------------------------------------------------------------

// CRC-16 CCITT, polynomial 0x1021, initial 0xFFFF, MSB first
uint16_t crc16_bytes(const uint8_t* data, std::size_t length);
uint16_t crc16(uint64_t word);                  // over bits 63:16
uint64_t seal(uint64_t word);                   // bits 15:0 replaced by the CRC
bool crc_ok(uint64_t word);

struct Arrival {
  int out_port = 0;
  int tclass = 0;
};

struct IngressWord {
  int seq = 0;
  int arr_count = 0;
  Arrival arr0;
  Arrival arr1;
  int snap_count = 0;
  int status = 0;
  int egress_fc = 0;                            // IQ64: bit 0 is XOFF
  bool egress_empty = false;
  bool marker_echo = false;

  uint64_t pack() const;                        // sealed
  static IngressWord unpack(uint64_t word);
};

struct GrantField {
  bool valid = false;
  int out_port = 0;
  int tclass = 0;
};

struct GrantWord {
  int seq = 0;
  bool marker = false;
  GrantField a;
  GrantField b;

  uint64_t pack() const;                        // sealed
  static GrantWord unpack(uint64_t word);
};

// Port events, in the order of the CNT_* registers
enum Event : int {
  EVENT_CRC,
  EVENT_RANGE,
  EVENT_SEQ,
  EVENT_LINK_DOWN,
  EVENT_MISSED,
  EVENT_AMBIGUOUS,
  EVENT_FORCED_DOWN,
  EVENT_RTT_ERR,
  EVENT_CREDIT,
  EVENT_COUNT
};

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------
class Model {
 public:
  // Starts from the core reset state (R = 64, pointers, deficits and credits
  // at their reset values) and then takes cfg as a register write, so an
  // rtt_max other than 64 is a pending change of R.
  explicit Model(const ModelConfig& cfg);

  // New controls, in effect from the next step().
  void set_config(const ModelConfig& cfg);

  // Points of one step at which a control write can take effect, because a
  // write lands in some cycle of the slot. A step covers the words of slot s
  // and the matchings sampled for it, whose later work falls in slot s + 1.
  enum ConfigPoint : int {
    POINT_WORDS         = 0,  // phase 0 of slot s, before the words
    POINT_SAMPLE_A      = 1,  // phase 4 of slot s, before m_A(s) samples
    POINT_COMMIT_B      = 2,  // phase 7 of slot s, before m_B(s-1) commits
    POINT_SAMPLE_B      = 3,  // phase 0 of slot s + 1, before m_B(s) samples
    POINT_COMMIT_A      = 4,  // phase 3 of slot s + 1, before m_A(s) commits
    POINT_COUNT         = 5
  };

  // New controls, in effect from the given point of the next step().
  void set_config(const ModelConfig& cfg, int point);

  // Advance one slot. rx_valid and rx_word are the ingress words sampled in
  // the slot being stepped (slot() before the call). Afterwards tx_valid(),
  // tx_word() and xbar() give what the block drives in the next slot.
  void step(const std::vector<bool>& rx_valid,
            const std::vector<uint64_t>& rx_word);

  uint64_t slot() const;                        // next slot to be stepped
  bool tx_valid(int port) const;
  uint64_t tx_word(int port) const;
  Xbar xbar(int engine, int out_port) const;

  // Introspection for invariant checks and tests
  int image(int in_port, int out_port, int tclass) const;      // I
  int inflight(int in_port, int out_port, int tclass) const;   // N
  int link_state(int port) const;               // lps_link_state_e value
  int rtt(int port) const;
  int delay(int port) const;
  bool suspect(int port) const;
  // grants of the matching committed during the last step (engine A, then B)
  // as (input, output, class), for invariant checks
  struct Grant { int engine, in_port, out_port, tclass; };
  const std::vector<Grant>& last_commits() const;
  long validation_drops(int engine) const;      // accepted pairs not committed, cumulative

  // Hash of every state that a later step can read, so that two runs with
  // the same value behave the same from here on
  uint64_t fingerprint() const;

  // Register view
  bool r_pending() const;                       // CTRL.r_pending
  int rtt_applied() const;                      // R in effect
  bool xoff(int port) const;
  int credit(int out_port, int tclass) const;
  int credit_returns(int out_port, int tclass) const;  // gathered, not yet added
  long grant_returns(int out_port, int tclass) const;  // missed and cancelled, cumulative
  long commit_total(int out_port, int tclass) const;   // commits, cumulative
  // Last slot in which (output, class) was closed to grants, because its link
  // was not in LINK_UP or the class was in an audit, with the cumulative
  // commits and grant returns at the end of that slot.
  struct Closed { int64_t slot; long commits; long returns; };
  Closed last_closed(int out_port, int tclass) const;
  int egress_seen(int out_port, int tclass) const;     // last egress_fc taken
  int audit(int out_port, int tclass) const;    // lps_audit_state_e value
  int counter(int port, Event event) const;     // CNT_* value
  void clear_counter(int port, Event event);
  uint32_t irq_status() const;                  // IRQ_STATUS bits
  void clear_irq(uint32_t bits);                // write one to clear

  // Scheduler state
  int deficit(int engine, int out_port, int tclass) const;
  int grant_pointer(int engine, int out_port) const;
  int accept_pointer(int engine, int in_port) const;
  int queue_words(int in_port) const;           // operation queue occupancy

 private:
  struct Impl;
  std::shared_ptr<Impl> impl_;
};

}  // namespace lps
