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

  // PORT_STATUS and CREDIT as a read in the last stepped slot returns them,
  // taken where engine A samples its requests (phase 4)
  uint32_t port_status_read(int port) const;
  uint32_t credit_read(int out_port) const;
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

// ---------------------------------------------------------------------------
// Register file as seen from the APB port
// ---------------------------------------------------------------------------
enum RegisterAddress : uint32_t {
  REG_BUILD_ID   = 0x0000,
  REG_CTRL       = 0x0004,
  REG_LINK_CFG   = 0x0008,
  REG_CREDIT_CFG = 0x000C,
  REG_IRQ_STATUS = 0x0010,
  REG_IRQ_ENABLE = 0x0014,
  REG_IMG_SEL    = 0x0018,
  REG_IMG_DATA   = 0x001C,
  REG_SLOT       = 0x0020,
  REG_PORT_BASE  = 0x1000,
  REG_PORT_SIZE  = 0x0040
};

enum PortRegister : uint32_t {
  PORT_REG_CTRL    = 0x00,
  PORT_REG_STATUS  = 0x04,
  PORT_REG_QUANTUM = 0x08,
  PORT_REG_CREDIT  = 0x0C,
  PORT_REG_COUNT   = 0x10,                      // CNT_CRC, one word per Event
  PORT_REG_LAST    = 0x30
};

enum RegisterType : int { REG_UNMAPPED, REG_RW, REG_W1C, REG_RC, REG_RO };

struct RegisterWrite {
  bool error = false;                           // answered with pslverr
  bool control = false;                         // cfg holds changed controls
  ModelConfig cfg;
  bool irq_enable = false;
  uint32_t irq_enable_bits = 0;
  uint32_t irq_clear = 0;                       // IRQ_STATUS bits cleared
  int counter_port = -1;                        // counter cleared, or -1
  Event counter_event = EVENT_CRC;
  bool image_select = false;                    // IMG_SEL written
  uint32_t image_select_bits = 0;
  bool image_read = false;                      // a read of the selection starts
};

struct RegisterValue {
  uint32_t value = 0;
  uint32_t mask = 0xFFFFFFFFu;                  // bits that are predicted
};

class Registers {
 public:
  Registers(int ports, int engines);

  RegisterType type(uint32_t address) const;
  bool port_register(uint32_t address) const;   // mapped, at 0x1000 or above
  uint32_t build_id() const;

  // A write decoded by its byte strobes against the controls in effect.
  // apply() then takes the IRQ_ENABLE and IMG_SEL parts.
  RegisterWrite decode(uint32_t address, uint32_t data, uint32_t strobe, const ModelConfig& cfg) const;
  void apply(const RegisterWrite& write);

  // Read value from the controls and the model state. PORT_STATUS and CREDIT
  // give the last stepped slot, IMG_DATA and SLOT are not predicted here.
  RegisterValue value(uint32_t address, const ModelConfig& cfg, const Model& model) const;

  uint32_t irq_enable() const { return irq_enable_; }
  uint32_t image_select() const { return image_select_; }
  bool image_in_range(uint32_t select) const;
  uint32_t image_value(uint32_t select, const Model& model) const;

  // IMG_DATA. While a read is outstanding, every value the selection held
  // from the IMG_SEL write on may be returned.
  enum ImageCheck : int { IMAGE_RIGHT, IMAGE_WAITING, IMAGE_BUSY, IMAGE_WRONG };
  void image_expect(uint32_t value);
  void image_observe(const Model& model);
  ImageCheck image_check(uint32_t seen);        // a valid read ends the wait
  bool image_pending() const { return image_state_ == IMAGE_PENDING; }
  const std::vector<uint32_t>& image_expected() const { return image_expected_; }

 private:
  enum ImageState : int { IMAGE_RESET, IMAGE_PENDING, IMAGE_DONE };
  int ports_;
  int engines_;
  uint32_t irq_enable_ = 0;
  uint32_t image_select_ = 0;
  ImageState image_state_ = IMAGE_RESET;
  std::vector<uint32_t> image_expected_;
  uint32_t image_latched_ = 0;
};

}  // namespace lps
