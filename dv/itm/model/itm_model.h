// =============================================================================
// itm_model.h : transaction-level reference model of the ingress card
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

namespace itm {

// -----------------------------------------------------------------------------
// Fixed sizes
// -----------------------------------------------------------------------------
constexpr int kCellBytes    = 256;
constexpr int kHeaderBytes  = 16;
constexpr int kPayloadBytes = 240;
constexpr int kSegHeader    = 4;
constexpr int kSegDataMax   = 236;
constexpr int kPageCells    = 16;
constexpr int kPageBytes    = kPageCells * kCellBytes;
constexpr int kPhases       = 8;
constexpr int kLenMin       = 64;
constexpr int kLenMax       = 9216;
constexpr int kSnapMax      = 511;
constexpr int kWithhold     = 256;

using Cell = std::array<uint8_t, kCellBytes>;

// -----------------------------------------------------------------------------
// Build parameters and register settings
// -----------------------------------------------------------------------------

// Registers are taken as written before CTRL.enable. BUCKET holds its reset
// value here and every write of it goes through observe_write().
struct Settings {
  int outputs = 8;
  int classes = 4;
  int grants = 1;                               // 1 for ITM-IQ, 2 for ITM-CIOQ2
  int pages = 64;                               // pages of the build
  int head_cells = 64;
  int record_depth = 32;
  int write_cells = 8;                          // wbuf_cells
  int card_port = 0;
  int grant_delay = 24;                         // GRANT_DELAY, D
  int flush_timeout = 32;                       // FLUSH_TIMEOUT, slots
  int bucket_rate = 4;                          // BUCKET.rate, slots per token
  int bucket_depth = 8;                         // BUCKET.depth
  uint64_t dram_base = 0;                       // DRAM_BASE_HI/LO, 4 KB aligned
  int dram_pages = 64;                          // DRAM_PAGES
  int adm_reserve = 0;                          // ADM_RESERVE
  std::array<uint32_t, 4> cap = {0x7FFFF, 0x7FFFF, 0x7FFFF, 0x7FFFF};
  std::array<int, 4> alpha = {4, 4, 4, 4};      // ADM_CLASSn.alpha code
  int lock_loss = 4;                            // LOCK_LOSS
};

// Settings of a build after reset (LPS_ITM_CFG_IQ8, _CIOQ8, _IQ, _CIOQ2)
Settings iq8_settings();
Settings cioq8_settings();
Settings iq_settings();
Settings cioq2_settings();

// -----------------------------------------------------------------------------
// Cell and segment formats
// -----------------------------------------------------------------------------
struct CellHeader {
  bool null_cell = false;
  int source = 0;
  int out_port = 0;
  int tclass = 0;
  int seq = 0;
  int used = 0;
  int crc = 0;

  void pack(uint8_t* bytes) const;              // header bytes 0 to 15, sealed
  static CellHeader unpack(const uint8_t* bytes);
};

struct SegHeader {
  int pkt_len = 0;
  bool aborted = false;
  bool last = false;
  bool first = false;
  int length = 0;

  uint32_t pack() const;
  static SegHeader unpack(uint32_t value);
};

uint16_t header_crc(const uint8_t* bytes);      // CRC-16 over header bits 127:16
bool header_crc_ok(const uint8_t* bytes);
Cell null_cell(int card_port, int out_port, int tclass);

// -----------------------------------------------------------------------------
// Observations
// -----------------------------------------------------------------------------

// Cycle 0 is the first clk cycle after rst_n is released, which is phase 0
// of slot 0. Every cycle below uses that count.
inline uint64_t slot_of(uint64_t cycle) { return cycle / kPhases; }
inline int phase_of(uint64_t cycle) { return static_cast<int>(cycle % kPhases); }

struct Packet {
  uint64_t start_cycle = 0;                     // start beat taken
  uint64_t end_cycle = 0;                       // end beat taken
  int out_port = 0;                             // start beat metadata
  int tclass = 0;
  int length = 0;
  std::vector<uint8_t> bytes;                   // bytes delivered, 64 (k - 1) + 64 - empty
  bool err = false;                             // err of the end beat
};

enum Verdict : int {
  VERDICT_PENDING,                              // not decided yet, see advance()
  VERDICT_ADMIT,
  VERDICT_DROP_META,
  VERDICT_DROP_NOT_READY,
  VERDICT_DROP_ADMISSION
};

const char* verdict_name(Verdict verdict);

// -----------------------------------------------------------------------------
// Predictions
// -----------------------------------------------------------------------------
enum CellKind : int { CELL_NONE, CELL_DATA, CELL_NULL };

enum NullKind : int { NULL_NONE, NULL_PHANTOM, NULL_LATE, NULL_READ_ERR };

struct SubSlot {
  CellKind kind = CELL_NONE;                    // NONE: cell_valid low in its 4 cycles
  NullKind null_kind = NULL_NONE;
  int voq = -1;                                 // {output, class} of the grant
  Cell bytes{};                                 // cell as it leaves, for DATA and NULL
};

// What the card drives in one slot
struct SlotOutput {
  uint64_t slot = 0;
  bool ing_valid = false;
  uint64_t ing_word = 0;                        // sealed, 0 when not valid
  SubSlot cell[2];                              // A in phases 0 to 3, B in 4 to 7
};

// Counters in the order of the register map, CNT_PKT_ACCEPTED at 0x100
enum Counter : int {
  CNT_PKT_ACCEPTED,
  CNT_DROP_META,
  CNT_DROP_NOT_READY,
  CNT_DROP_ADMISSION,
  CNT_ABORT,
  CNT_CELL_CLOSED,
  CNT_EARLY_CLOSE,
  CNT_CELL_ANNOUNCED,
  CNT_CELL_DEPARTED,
  CNT_NULL_LATE,
  CNT_NULL_PHANTOM,
  CNT_NULL_READ_ERR,
  CNT_GRANT_CRC,
  CNT_GRANT_SEQ,
  CNT_GRANT_MISSING,
  CNT_LOCK_LOST,
  CNT_DRAM_WRITE_ERR,
  CNT_DRAM_READ_ERR,
  CNT_CELL_WRITTEN,
  CNT_COUNT
};

const char* counter_name(Counter counter);
constexpr uint32_t counter_address(Counter counter) { return 0x100u + 4u * counter; }

// Class counters, CNT_Cc_PKT_ACCEPTED of class c at 0x180 + 16 c
enum ClassCounter : int {
  CLASS_PKT_ACCEPTED,
  CLASS_BYTE_ACCEPTED,
  CLASS_PKT_DROPPED,
  CLASS_BYTE_DROPPED,
  CLASS_COUNTERS
};

const char* class_counter_name(ClassCounter counter);
constexpr uint32_t class_counter_address(int tclass, ClassCounter counter) {
  return 0x180u + 16u * static_cast<uint32_t>(tclass) + 4u * counter;
}

enum IrqBit : uint32_t { IRQ_WRITE_ERR = 1u, IRQ_READ_ERR = 2u, IRQ_LOCK_LOST = 4u };

// Per-VOQ counts after the last processed cycle
// The packet path can run behind the slot path, so claim is taken at the
// start beat of the first packet not yet settled, with the departures
// decided before it.
struct VoqState {
  int claim = 0;                                // C_v, cells held and claimed
  int occupancy = 0;                            // A_v, announced and not departed
  int pending = 0;                              // P_v
  int fetched = 0;                              // R_v
  int pages = 0;                                // pages held
  int next_seq = 0;                             // cell seq of the next close
  int expect_seq = 0;                           // cell seq of the next departure
  bool open = false;                            // open cell in the model
  int fill = 0;                                 // its payload bytes used
};

// Values an APB read may return. A value is allowed when it matches one
// alternative: every field of the alternative within its range and every bit
// outside the fields zero. A range with low above high wraps at the field's
// width, as a counter does.
struct FieldRange {
  int shift = 0;
  uint32_t mask = 0xFFFFFFFFu;                  // field width, before the shift
  uint32_t low = 0;
  uint32_t high = 0;
};

struct ReadPrediction {
  bool mapped = false;                          // false: the read ends with pslverr
  bool settled = false;                         // every event the read can see is known
  std::vector<std::vector<FieldRange>> alternatives;

  bool allows(uint32_t value) const;
  std::string text(bool decimal = false) const;
};

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------

// The model is fed every observation at the card's ports with its cycle and
// is then told how far the observations are complete with advance(). It
// works through the cycles in the order of effects and checks every
// observed output against its own prediction. Mismatches go to errors().
//
// The slot path (grants, reads, departures, ingress words, cell port) is
// settled as soon as the cycles are advanced. The packet path can run behind
// because the close point of a partly filled cell is only known from its DRAM
// write, so verdicts and the cell checks of the packet path may stay pending
// until a later write or finish().
//
// A LOCK_LOSS write whose cycle decides a loss of lock splits the model into
// branches. Every input goes to every branch, a branch with more errors than
// another is dropped, and errors() holds only the errors that every branch
// has. Results come from the first branch left.
class CardModel {
 public:
  explicit CardModel(const Settings& settings);
  ~CardModel();
  CardModel(const CardModel&) = delete;
  CardModel& operator=(const CardModel&) = delete;

  const Settings& settings() const;

  // ---- inputs ----

  // First slot whose phase 0 sees CTRL.enable set. Its grant word is the
  // first one received and the first ingress word leaves in the next slot.
  // The free list walk starts in the cycle in which CTRL.enable is set,
  // taken to lie in the CTRL write given to observe_write() and within the
  // slot before this phase 0. The default ready_cycle() is one cycle per
  // DRAM page plus 8 after the latest such cycle. Packets that start within
  // 64 cycles of either end of the walk cannot be predicted exactly, so a
  // testbench either keeps them out or sets the ready cycle it observed.
  void enable(uint64_t slot);
  uint64_t ready_cycle() const;
  void set_ready_cycle(uint64_t cycle);         // replaces the default

  // grant_valid and grant_word in phase 0 of the slot, every slot
  void grant(uint64_t slot, bool valid, uint64_t word);

  // eg_freed, eg_empty and eg_xoff in phase 6 of the slot, every slot
  void egress(uint64_t slot, const std::array<int, 4>& freed, unsigned empty, bool xoff);

  // A whole packet once its end beat is taken. Start beats must be given in
  // order. Returns the packet id, 0 for the first packet.
  int packet(const Packet& packet);

  // One write burst: address of the AW, the 256 bytes of its W beats and the
  // cycle of its last W beat. Writes in AW order.
  void write(uint64_t cycle, uint64_t address, const uint8_t* bytes);

  // Write response handshake (bvalid and bready), in write order
  void write_response(uint64_t cycle, bool err);

  // Read address handshake, and the last R beat of that read in AR order
  // with the 256 bytes read and whether any beat had an error response
  void read_issue(uint64_t cycle, uint64_t address);
  void read_landed(uint64_t cycle, bool err, const uint8_t* bytes);

  // ---- outputs to check ----

  // ing_valid and ing_word in phase 0 of the slot
  void observe_ingress(uint64_t slot, bool valid, uint64_t word);

  // Cell port in one sub-slot (0 for A, 1 for B): valid when cell_valid was
  // high with cell_first in the first beat, and the four beats as one cell.
  // bytes can be null when not valid.
  void observe_cell(uint64_t slot, int sub, bool valid, const uint8_t* bytes);

  // APB read with the first and last core cycles in which the access could
  // have sampled the register. Every mapped address is checked against
  // predict_read() once every event up to the access is known, at the latest
  // at finish(). An unmapped address is not checked.
  void observe_register(uint64_t first_cycle, uint64_t last_cycle, uint32_t address,
                        uint32_t value);

  // APB write access that starts in this core cycle, given before advance()
  // passes it. Until the access ends every event from this cycle on may see
  // the old or the new value. Without it, events that advance() has already
  // passed keep the old value.
  void observe_write_start(uint64_t first_cycle, uint32_t address, uint32_t data, uint32_t strobe = 0xF);

  // APB write that completed without pslverr, with the first core cycle of
  // the access and the core cycle of pready. It takes effect in one cycle of
  // that window. A write that had to end with pslverr is reported.
  void observe_write(uint64_t first_cycle, uint64_t last_cycle, uint32_t address, uint32_t data,
                     uint32_t strobe = 0xF);

  // APB write that completed with pslverr. A write the card had to take is
  // reported.
  void observe_write_refused(uint64_t first_cycle, uint64_t last_cycle, uint32_t address, uint32_t data,
                             uint32_t strobe = 0xF);

  // ---- processing ----

  // Every input and observation of cycles up to and including this one has
  // been given. Works through them. Call once per slot or more often. The
  // enable, grant, egress and DRAM inputs of a cycle must be in before
  // advance() passes it, while a packet can follow at its end beat.
  void advance(uint64_t cycle);
  uint64_t processed_cycle() const;             // next cycle to process

  // End of test: every observation is in. Settles the pending packet path as
  // if no further close happened, and checks cells still expected. A second
  // call judges the register reads given since the first.
  void finish();

  // ---- results ----

  const std::vector<std::string>& errors() const;
  int checks() const;                           // comparisons made

  Verdict verdict(int packet_id) const;
  int packets() const;

  // What the card drives in the slot, once the previous slot is processed
  bool output(uint64_t slot, SlotOutput& result) const;

  // Register values after the last processed cycle (packet path counters
  // up to the last settled packet)
  uint32_t counter(Counter counter) const;
  uint32_t class_counter(int tclass, ClassCounter counter) const;

  // Values a read of the address sampled in the given core cycles may
  // return, from what the model knows now. settled tells whether every event
  // the read can see is known.
  ReadPrediction predict_read(uint64_t first_cycle, uint64_t last_cycle, uint32_t address) const;

  // Register as written, after the last write given
  uint32_t register_value(uint32_t address) const;

  // Copies of the model kept for a register write whose cycle is not yet
  // known from the outputs (1 when none)
  int branches() const;

  uint32_t status() const;                      // STATUS
  uint32_t irq_status() const;                  // IRQ_STATUS
  void clear_irq(uint32_t bits);                // W1C write to IRQ_STATUS
  VoqState voq(int voq) const;
  int free_pages() const;                       // STATUS.free_pages
  bool locked() const;
  bool withholding() const;
  int records_queued() const;

  // Cells of the packet path that the model closed but has not seen written
  int cells_unwritten() const;

 private:
  struct Impl;
  void settle_branches();

  template <typename Step>
  void each(Step step) {
    step(*impl_);
    for (auto& branch : others_) step(*branch);
  }

  std::shared_ptr<Impl> impl_;                  // branch whose results are given
  std::vector<std::shared_ptr<Impl>> others_;
  std::vector<std::string> errors_;
};

}  // namespace itm
