// =============================================================================
// itm_model.cpp : transaction-level reference model of the ingress card
// =============================================================================
#include "itm_model.h"

#include "lps_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <sstream>

namespace itm {

namespace {

constexpr uint64_t kNever      = ~uint64_t{0};
constexpr uint64_t kCountSlack = 16;   // cycles from an event to its counter
constexpr int      kVoqSpace   = 256;  // 64 outputs x 4 classes
constexpr int      kSeqMask    = 0xFFFF;
constexpr uint64_t kKeepSlots  = 64;   // predictions kept for late observations
constexpr uint64_t kHeldSlots  = 1024; // longest wait behind a full write buffer
constexpr uint64_t kFlushSlack = 64;   // slots for packets in progress and writes
constexpr size_t   kErrorsKept  = 10000;
constexpr uint64_t kRowsKept    = 64;   // delay line rows
constexpr uint64_t kDecideCycles = 4;   // start beat to admission decision
constexpr uint64_t kSettleCycles = 64;  // slot path margin before a register read is judged
constexpr int      kTokenMargin  = 2;   // tokens that make an end-beat close required
constexpr uint64_t kRoomSlots    = 16;  // slots a closed cell may wait with room to write it

int ceil_div(int value, int divisor) { return (value + divisor - 1) / divisor; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string header_text(const CellHeader& header) {
  std::ostringstream text;
  text << "{null " << header.null_cell << " src " << header.source << " out "
       << header.out_port << " cls " << header.tclass << " seq " << header.seq << " used "
       << header.used << " crc " << hex(header.crc) << "}";
  return text.str();
}

}  // namespace

// =============================================================================
// Formats
// =============================================================================

Settings iq8_settings() {
  Settings settings;
  settings.outputs = 8;
  settings.grants = 1;
  settings.pages = 64;
  settings.head_cells = 64;
  settings.record_depth = 32;
  settings.dram_pages = 64;
  return settings;
}

Settings cioq8_settings() {
  Settings settings = iq8_settings();
  settings.grants = 2;
  return settings;
}

Settings iq_settings() {
  Settings settings;
  settings.outputs = 64;
  settings.grants = 1;
  settings.pages = 16384;
  settings.head_cells = 128;
  settings.record_depth = 128;
  settings.write_cells = 64;
  settings.dram_pages = 16384;
  return settings;
}

Settings cioq2_settings() {
  Settings settings = iq_settings();
  settings.grants = 2;
  return settings;
}

uint16_t header_crc(const uint8_t* bytes) {
  uint8_t ordered[kHeaderBytes - 2];
  for (int index = 0; index < kHeaderBytes - 2; ++index) ordered[index] = bytes[kHeaderBytes - 1 - index];
  return lps::crc16_bytes(ordered, sizeof ordered);
}

bool header_crc_ok(const uint8_t* bytes) {
  return header_crc(bytes) == (bytes[0] | (bytes[1] << 8));
}

void CellHeader::pack(uint8_t* bytes) const {
  uint64_t low = 0;
  low |= uint64_t(null_cell) << 54;
  low |= uint64_t(source & 0x3F) << 48;
  low |= uint64_t(out_port & 0x3F) << 42;
  low |= uint64_t(tclass & 0x3) << 40;
  low |= uint64_t(seq & kSeqMask) << 24;
  low |= uint64_t(used & 0xFF) << 16;
  for (int index = 0; index < 8; ++index) bytes[index] = static_cast<uint8_t>(low >> (8 * index));
  for (int index = 8; index < kHeaderBytes; ++index) bytes[index] = 0;
  uint16_t crc = header_crc(bytes);
  bytes[0] = static_cast<uint8_t>(crc);
  bytes[1] = static_cast<uint8_t>(crc >> 8);
}

CellHeader CellHeader::unpack(const uint8_t* bytes) {
  uint64_t low = 0;
  for (int index = 0; index < 8; ++index) low |= uint64_t(bytes[index]) << (8 * index);
  CellHeader header;
  header.null_cell = (low >> 54) & 1;
  header.source    = static_cast<int>((low >> 48) & 0x3F);
  header.out_port  = static_cast<int>((low >> 42) & 0x3F);
  header.tclass    = static_cast<int>((low >> 40) & 0x3);
  header.seq       = static_cast<int>((low >> 24) & kSeqMask);
  header.used      = static_cast<int>((low >> 16) & 0xFF);
  header.crc       = static_cast<int>(low & 0xFFFF);
  return header;
}

uint32_t SegHeader::pack() const {
  uint32_t value = 0;
  value |= uint32_t(pkt_len & 0x3FFF) << 16;
  value |= uint32_t(aborted) << 10;
  value |= uint32_t(last) << 9;
  value |= uint32_t(first) << 8;
  value |= uint32_t(length & 0xFF);
  return value;
}

SegHeader SegHeader::unpack(uint32_t value) {
  SegHeader header;
  header.pkt_len = (value >> 16) & 0x3FFF;
  header.aborted = (value >> 10) & 1;
  header.last    = (value >> 9) & 1;
  header.first   = (value >> 8) & 1;
  header.length  = value & 0xFF;
  return header;
}

Cell null_cell(int card_port, int out_port, int tclass) {
  Cell cell{};
  CellHeader header;
  header.null_cell = true;
  header.source = card_port;
  header.out_port = out_port;
  header.tclass = tclass;
  header.pack(cell.data());
  return cell;
}

const char* verdict_name(Verdict verdict) {
  switch (verdict) {
    case VERDICT_PENDING:        return "pending";
    case VERDICT_ADMIT:          return "admit";
    case VERDICT_DROP_META:      return "drop metadata";
    case VERDICT_DROP_NOT_READY: return "drop not ready";
    case VERDICT_DROP_ADMISSION: return "drop admission";
  }
  return "?";
}

const char* counter_name(Counter counter) {
  static const char* const names[CNT_COUNT] = {
      "CNT_PKT_ACCEPTED",  "CNT_DROP_META",      "CNT_DROP_NOT_READY", "CNT_DROP_ADMISSION",
      "CNT_ABORT",         "CNT_CELL_CLOSED",    "CNT_EARLY_CLOSE",    "CNT_CELL_ANNOUNCED",
      "CNT_CELL_DEPARTED", "CNT_NULL_LATE",      "CNT_NULL_PHANTOM",   "CNT_NULL_READ_ERR",
      "CNT_GRANT_CRC",     "CNT_GRANT_SEQ",      "CNT_GRANT_MISSING",  "CNT_LOCK_LOST",
      "CNT_DRAM_WRITE_ERR", "CNT_DRAM_READ_ERR",  "CNT_CELL_WRITTEN"};
  return counter >= 0 && counter < CNT_COUNT ? names[counter] : "?";
}

const char* class_counter_name(ClassCounter counter) {
  static const char* const names[CLASS_COUNTERS] = {"PKT_ACCEPTED", "BYTE_ACCEPTED", "PKT_DROPPED",
                                                    "BYTE_DROPPED"};
  return counter >= 0 && counter < CLASS_COUNTERS ? names[counter] : "?";
}

// =============================================================================
// Read predictions
// =============================================================================

bool ReadPrediction::allows(uint32_t value) const {
  for (const std::vector<FieldRange>& fields : alternatives) {
    uint32_t covered = 0;
    bool inside = true;
    for (const FieldRange& field : fields) {
      uint32_t part = (value >> field.shift) & field.mask;
      covered |= field.mask << field.shift;
      uint32_t span = (field.high - field.low) & field.mask;
      inside &= ((part - field.low) & field.mask) <= span;
    }
    if (inside && (value & ~covered) == 0) return true;
  }
  return false;
}

std::string ReadPrediction::text(bool decimal) const {
  if (!mapped) return "pslverr";
  std::ostringstream out;
  for (size_t index = 0; index < alternatives.size(); ++index) {
    if (index > 0) out << " or ";
    const std::vector<FieldRange>& fields = alternatives[index];
    if (fields.size() == 1 && fields[0].shift == 0) {
      if (decimal) out << fields[0].low;
      else out << hex(fields[0].low);
      if (fields[0].high != fields[0].low) out << " to " << (decimal ? std::to_string(fields[0].high) : hex(fields[0].high));
      continue;
    }
    out << "{";
    for (size_t part = 0; part < fields.size(); ++part) {
      const FieldRange& field = fields[part];
      int width = 0;
      while (width < 32 && ((field.mask >> width) & 1)) ++width;
      out << (part ? ", " : "") << field.shift + width - 1 << ":" << field.shift << " " << hex(field.low);
      if (field.high != field.low) out << " to " << hex(field.high);
    }
    out << "}";
  }
  if (alternatives.empty()) out << "nothing";
  return out.str();
}

// =============================================================================
// Model state
// =============================================================================

struct CardModel::Impl {
  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  struct GrantIn { bool valid; uint64_t word; };
  struct EgressIn { std::array<int, 4> freed; unsigned empty; bool xoff; };

  // Cell bytes are dropped once checked, to keep long runs small.
  struct WriteRec {
    uint64_t cycle = 0;
    uint64_t address = 0;
    std::shared_ptr<Cell> bytes;
    CellHeader header;
    int voq = -1;                               // from the header, -1 when out of range
    uint64_t close_earliest = 0;                // earliest close of the cell it held
  };

  struct ReadRec {
    uint64_t landed = kNever;
    int voq = -1;
    int write = -1;                             // cell at the address when read
    bool err = false;
    std::shared_ptr<Cell> bytes;
  };

  // one row of the grant delay line, keyed by its receipt slot
  struct Row {
    bool accepted = false;
    bool marker = false;
    int receive_count = 0;
    int status = 0;
    lps::GrantWord word;
  };

  // held: the event can wait behind a cell held for room in the write buffer
  struct Event { uint64_t earliest; uint64_t latest; bool held = false; };

  struct RegisterRead { uint64_t first; uint64_t last; uint32_t address; uint32_t value; };

  // signed change of a per-VOQ count within a window of cycles
  struct Delta { uint64_t earliest; uint64_t latest; int amount; bool held = false; };

  // BUCKET as written, taking effect in slots first to last
  struct BucketSetting { uint64_t first; uint64_t last; int rate; int depth; };

  struct RegisterWrite { uint64_t first; uint64_t last; uint32_t data; };

  // A register write takes effect in one cycle of first to last. An event
  // at cycle e uses the new value when the switch is at or before e.
  struct Change {
    uint64_t first;
    uint64_t last;
    uint32_t after;
    size_t new_from_packet;                     // packets from this id on see it
  };

  // a class counter step of a known amount
  struct Amount { uint64_t earliest; uint64_t latest; uint32_t amount; };

  // admission registers as one packet's decision sees them
  struct Admission {
    int reserve = 0;
    std::array<uint32_t, 4> cap{};
    std::array<int, 4> alpha{};
  };

  struct EarlyClose { uint64_t earliest; uint64_t written; };

  // end beat that left its cell open in the model, and what followed
  struct EndBeat {
    int voq;
    long index;
    uint64_t end_cycle;
    bool continued;                             // next packet packed into the cell
    int write = -1;                             // write of the cell when closed early
  };

  enum CloseKind : int { CLOSE_FULL, CLOSE_EARLY };

  struct Closed {
    Cell bytes{};
    CloseKind kind = CLOSE_FULL;
    long index = 0;                             // cell number of the VOQ from 0
    uint64_t earliest = 0;                      // earliest close cycle
    uint64_t open_cycle = 0;                    // earliest packing of its first byte
    uint64_t end_cycle = 0;                     // end beat of its last packet
  };

  struct PackVoq {
    bool open = false;
    bool stale = false;                         // open past the flush bound, reported
    int fill = 0;
    Cell cell{};
    uint64_t open_cycle = 0;                    // first byte packed, earliest
    uint64_t open_latest = 0;                   // and latest cycle
    uint64_t end_cycle = 0;
    long opened = 0;                            // cells opened since reset
    int next_seq = 0;
    std::deque<Closed> closed;                  // closed, write not yet seen
    std::deque<int> writes;                     // writes not yet matched
    std::map<long, uint64_t> chunk_page;        // page address of every 16 cells
  };

  struct SlotVoq {
    int occupancy = 0;                          // A_v
    int pending = 0;                            // P_v
    int fetched = 0;                            // R_v
    int expect_seq = 0;
    std::deque<int> unfetched;                  // announced writes, not read
    std::deque<int> head;                       // reads in fetch order
    std::vector<uint64_t> departures;           // decision slot of every departure
    uint64_t last_late = kNever;
    int pages = 0;
  };

  struct PacketRec {
    Packet packet;
    Verdict verdict = VERDICT_PENDING;
  };

  // check against the outcome of an early close, deferred until the slot
  // path has passed the end beat
  struct EarlyCheck {
    int voq;
    long index;
    uint64_t open_cycle;
    uint64_t end_cycle;
    uint64_t write_cycle;
  };

  Settings s;
  int voqs = 0;
  std::vector<std::string> errors;
  int checks = 0;

  // inputs
  uint64_t enable_slot = kNever;
  uint64_t ctrl_first = kNever;                 // CTRL write that set enable
  uint64_t ctrl_last = kNever;
  uint64_t ready = kNever;
  bool ready_given = false;
  std::map<uint64_t, GrantIn> grant_in;
  std::map<uint64_t, EgressIn> egress_in;
  std::vector<WriteRec> writes;
  size_t write_next = 0;                        // next write to process
  std::deque<std::pair<uint64_t, bool>> responses;
  std::vector<uint64_t> response_cycles;
  size_t responded = 0;                         // writes responded
  std::deque<std::pair<uint64_t, uint64_t>> issues;
  std::deque<std::pair<uint64_t, ReadRec>> landings;   // bytes in a shared cell
  std::vector<ReadRec> reads;
  size_t read_landed_next = 0;
  std::map<uint64_t, std::pair<bool, uint64_t>> ingress_seen;
  std::map<std::pair<uint64_t, int>, std::pair<bool, Cell>> cells_seen;
  std::deque<RegisterRead> register_reads;
  std::vector<RegisterRead> final_reads;
  std::map<uint64_t, int> image;                // DRAM address to last write

  uint64_t next_cycle = 0;
  bool finishing = false;

  // slot path
  int receive_count = 0;
  bool locked = false;
  bool ever_locked = false;
  uint64_t lock_slot = 0;
  int error_run = 0;
  uint64_t withhold_first = kNever;
  uint64_t withhold_last = 0;
  std::map<uint64_t, Row> rows;
  std::deque<int> records;                      // write ids, response accepted
  std::vector<SlotVoq> slot_voq;
  std::map<uint64_t, SlotOutput> outputs;
  std::vector<int> page_owner;
  std::vector<uint64_t> page_free_cycle;
  std::vector<uint64_t> page_returns;           // decision slot of every page return
  uint32_t irq = 0;
  std::vector<uint64_t> irq_cycles[3];
  std::vector<uint8_t> link_flags;              // per slot, bit 0 locked, bit 1 withholding
  std::deque<lps::IngressWord> building;        // word of the next slot, phase 5 to 6

  // packet path
  std::vector<PacketRec> packets;
  size_t packet_next = 0;
  std::vector<PackVoq> pack_voq;
  long pages_taken = 0;
  std::vector<Event> take_events;
  int unmatched_writes = 0;
  std::vector<EarlyCheck> early_checks;
  std::deque<std::pair<uint64_t, uint64_t>> early_slots;   // earliest close and write slots
  long early_total = 0;
  std::vector<BucketSetting> bucket;
  std::vector<EarlyClose> early_closes;
  std::vector<EndBeat> end_beats;

  // register file, writes and per-VOQ count changes for the reads
  std::map<uint32_t, uint32_t> start_value;
  std::map<uint32_t, uint32_t> written;
  std::map<uint32_t, std::vector<Change>> changes;
  std::vector<std::pair<uint32_t, size_t>> admission_changes;   // address, change index
  std::vector<RegisterWrite> irq_clears;

  // write whose access has started and not yet ended
  struct OpenWrite {
    bool active = false;
    uint64_t first = 0;
    uint32_t address = 0;
    int change = -1;                            // in changes[address], -1 when none recorded
    int clear = -1;                             // in irq_clears
    uint32_t before = 0;                        // register as written before it
  };
  OpenWrite open_write;

  // branches made for a write whose cycle decides an outcome, and whether
  // this one turned out impossible
  std::vector<std::shared_ptr<Impl>> spawned;
  bool dead = false;
  std::vector<std::vector<Delta>> claim_delta;
  std::vector<std::vector<Delta>> occupancy_delta;
  std::vector<std::vector<Delta>> page_delta;

  // counters and their event windows
  uint32_t count[CNT_COUNT] = {};
  std::vector<Event> count_events[CNT_COUNT];
  uint32_t class_count[4][CLASS_COUNTERS] = {};
  std::vector<Amount> class_events[4][CLASS_COUNTERS];

  explicit Impl(const Settings& settings) : s(settings) {
    start_value[0x00C] = static_cast<uint32_t>(s.grant_delay);
    start_value[0x010] = static_cast<uint32_t>(s.flush_timeout);
    start_value[0x014] = static_cast<uint32_t>(s.bucket_rate | (s.bucket_depth << 8));
    start_value[0x018] = static_cast<uint32_t>(s.dram_base) & 0xFFFFF000u;
    start_value[0x01C] = static_cast<uint32_t>(s.dram_base >> 32) & 0xFFu;
    start_value[0x020] = static_cast<uint32_t>(s.dram_pages);
    start_value[0x024] = static_cast<uint32_t>(s.adm_reserve);
    start_value[0x028] = static_cast<uint32_t>(s.lock_loss);
    start_value[0x030] = 0;
    start_value[0x034] = 0;
    for (int tclass = 0; tclass < 4; ++tclass)
      start_value[0x050 + 4 * tclass] = (s.cap[tclass] & 0x7FFFFu) | (uint32_t(s.alpha[tclass] & 0xF) << 24);
    written = start_value;
    voqs = s.outputs * 4;
    slot_voq.resize(kVoqSpace);
    pack_voq.resize(kVoqSpace);
    page_owner.assign(std::max(s.dram_pages, s.pages) + 1, -1);
    page_free_cycle.assign(page_owner.size(), 0);
    bucket.push_back({0, 0, s.bucket_rate, s.bucket_depth});
    claim_delta.resize(kVoqSpace);
    occupancy_delta.resize(kVoqSpace);
    page_delta.resize(kVoqSpace);
  }

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  void fail(uint64_t cycle, const std::string& text) {
    if (errors.size() > kErrorsKept) return;
    if (errors.size() == kErrorsKept) {
      errors.push_back("further errors not kept");
      return;
    }
    std::ostringstream line;
    line << "cycle " << cycle << " (slot " << slot_of(cycle) << " phase " << phase_of(cycle)
         << "): " << text;
    errors.push_back(line.str());
  }

  void expect(bool good, uint64_t cycle, const std::string& text) {
    ++checks;
    if (!good) fail(cycle, text);
  }

  void bump(Counter counter, uint64_t earliest, uint64_t latest, int amount = 1) {
    for (int step = 0; step < amount; ++step) {
      ++count[counter];
      count_events[counter].push_back({earliest, latest + kCountSlack});
    }
  }

  // an event whose cycle the specification fixes, with no slack added
  void bump_at(Counter counter, uint64_t earliest, uint64_t latest) {
    ++count[counter];
    count_events[counter].push_back({earliest, latest});
  }

  void class_step(int tclass, ClassCounter counter, uint64_t earliest, uint64_t latest, uint32_t amount) {
    class_count[tclass][counter] += amount;
    class_events[tclass][counter].push_back({earliest, latest, amount});
  }

  void raise(int bit, uint64_t cycle) {
    irq |= 1u << bit;
    irq_cycles[bit].push_back(cycle);
  }

  bool enabled(uint64_t slot) const { return enable_slot != kNever && slot >= enable_slot; }

  bool withheld(uint64_t slot) const {
    return withhold_first != kNever && slot >= withhold_first && slot <= withhold_last;
  }

  // Cycles in which the free list walk can start. CTRL.enable is set in a
  // cycle of its write, at most one slot before phase 0 of the enable slot.
  std::pair<uint64_t, uint64_t> walk_start() const {
    if (enable_slot == kNever) return {kNever, kNever};
    uint64_t latest = enable_slot * kPhases;
    uint64_t earliest = latest > kPhases ? latest - kPhases : 0;
    if (ctrl_first != kNever && ctrl_first <= latest && ctrl_last >= earliest) {
      earliest = std::max(earliest, ctrl_first);
      latest = std::min(latest, ctrl_last);
    }
    return {earliest, latest};
  }

  uint64_t ready_at() const {
    if (ready_given) return ready;
    if (enable_slot == kNever) return kNever;
    return walk_start().second + s.dram_pages + 8;
  }

  // Earliest end of the walk, one page per cycle
  uint64_t ready_earliest() const {
    if (ready_given) return ready > kCountSlack ? ready - kCountSlack : 0;
    if (enable_slot == kNever) return kNever;
    return walk_start().first + s.dram_pages - 1;
  }

  // ---------------------------------------------------------------------------
  // Register timeline
  // ---------------------------------------------------------------------------

  // Value for an event at the cycle. A write whose window holds the cycle is
  // taken as not yet in effect and its index given in ambiguous.
  uint32_t value_for(uint32_t address, uint64_t cycle, int* ambiguous = nullptr) const {
    if (ambiguous != nullptr) *ambiguous = -1;
    uint32_t value = start_value.at(address);
    auto list = changes.find(address);
    if (list == changes.end()) return value;
    for (size_t index = 0; index < list->second.size(); ++index) {
      const Change& change = list->second[index];
      if (change.last <= cycle) {
        value = change.after;
        continue;
      }
      if (change.first <= cycle && ambiguous != nullptr) *ambiguous = static_cast<int>(index);
      break;
    }
    return value;
  }

  // Every value the register can hold in some cycle of first to last
  std::vector<uint32_t> values_in(uint32_t address, uint64_t first, uint64_t last) const {
    std::vector<uint32_t> values;
    uint32_t value = start_value.at(address);
    auto list = changes.find(address);
    if (list != changes.end()) {
      for (const Change& change : list->second) {
        if (change.last <= first) {
          value = change.after;
          continue;
        }
        if (change.first > last) break;
        values.push_back(value);
        value = change.after;
      }
    }
    values.push_back(value);
    std::sort(values.begin(), values.end());
    values.erase(std::unique(values.begin(), values.end()), values.end());
    return values;
  }

  // Splits the model at a write whose window holds the cycle. This copy
  // takes the old value at the cycle and the branch the new one, and the
  // outputs that follow decide between them.
  void branch(uint32_t address, size_t index, uint64_t cycle) {
    std::shared_ptr<Impl> copy = std::make_shared<Impl>(*this);
    copy->spawned.clear();
    copy->changes[address][index].last = cycle;
    changes[address][index].first = cycle + 1;
    spawned.push_back(copy);
  }

  static void apply_admission(Admission& admission, uint32_t address, uint32_t value) {
    if (address == 0x024) {
      admission.reserve = static_cast<int>(value & 0x7FFF);
      return;
    }
    int tclass = static_cast<int>((address - 0x050) / 4);
    admission.cap[tclass] = value & 0x7FFFF;
    admission.alpha[tclass] = static_cast<int>((value >> 24) & 0xF);
  }

  // Admission registers that the decision of packet id can see: the first
  // option takes every write of the window as not yet in effect, each next
  // one takes one more, in write order.
  std::vector<Admission> admission_options(const Packet& packet, size_t id,
                                           std::vector<std::pair<uint32_t, size_t>>& open) const {
    Admission base;
    base.reserve = s.adm_reserve;
    base.cap = s.cap;
    base.alpha = s.alpha;
    uint64_t earliest = packet.start_cycle;
    uint64_t latest = packet.start_cycle + kDecideCycles;
    for (const auto& ref : admission_changes) {
      const Change& change = changes.at(ref.first)[ref.second];
      if (change.last <= earliest || change.new_from_packet <= id) {
        for (const auto& held : open) apply_admission(base, held.first, changes.at(held.first)[held.second].after);
        open.clear();
        apply_admission(base, ref.first, change.after);
        continue;
      }
      if (change.first > latest) break;
      open.push_back(ref);
    }
    std::vector<Admission> options = {base};
    for (const auto& ref : open) {
      Admission next = options.back();
      apply_admission(next, ref.first, changes.at(ref.first)[ref.second].after);
      options.push_back(next);
    }
    return options;
  }

  // Fewest FLUSH_TIMEOUT slots in effect in some cycle of the slot
  uint64_t timeout_low(uint64_t slot) const {
    std::vector<uint32_t> values = values_in(0x010, slot * kPhases, slot * kPhases + kPhases - 1);
    return values.front();
  }

  // A cell closed by the sweep was seen open for the timeout in effect at
  // some visit between the earliest packing of its first byte and its write.
  bool sweep_possible(uint64_t open_cycle, uint64_t write_cycle) const {
    uint64_t opened = slot_of(open_cycle);
    for (uint64_t slot = slot_of(write_cycle); slot >= opened; --slot) {
      if (slot - opened >= timeout_low(slot)) return true;
      if (slot == 0) break;
    }
    return false;
  }

  // ===========================================================================
  // Slot path
  // ===========================================================================

  void phase_action(uint64_t cycle) {
    uint64_t slot = slot_of(cycle);
    if (phase_of(cycle) == 7) {
      grant_in.erase(grant_in.begin(), grant_in.upper_bound(slot));
      egress_in.erase(egress_in.begin(), egress_in.upper_bound(slot));
    }
    switch (phase_of(cycle)) {
      case 0: branch_lock_loss(slot); receive(slot); check_outputs(slot); break;
      case 2: count_pending(slot); break;
      case 3: depart(slot, 0, cycle); break;
      case 4: depart(slot, 1, cycle); break;
      case 5: announce(slot, cycle); break;
      case 6: sample_egress(slot); break;
      default: break;
    }
  }

  // ---- receipt, lock and delay line ----

  enum Receipt : int {
    RECEIPT_MISSING,
    RECEIPT_CRC,
    RECEIPT_WITHHELD,
    RECEIPT_MARKER,
    RECEIPT_UNLOCKED,
    RECEIPT_ACCEPTED,
    RECEIPT_SEQUENCE
  };

  Receipt classify(uint64_t slot, int count, const GrantIn& grant) const {
    if (!grant.valid) return RECEIPT_MISSING;
    if (!lps::crc_ok(grant.word)) return RECEIPT_CRC;
    if (withheld(slot)) return RECEIPT_WITHHELD;
    lps::GrantWord word = lps::GrantWord::unpack(grant.word);
    if (word.marker) return RECEIPT_MARKER;
    if (!locked) return RECEIPT_UNLOCKED;
    return word.seq == count ? RECEIPT_ACCEPTED : RECEIPT_SEQUENCE;
  }

  // A sequence error in the window of a LOCK_LOSS write whose old and new
  // values disagree on the loss of lock splits the model.
  void branch_lock_loss(uint64_t slot) {
    if (!enabled(slot)) return;
    auto input = grant_in.find(slot);
    if (input == grant_in.end()) return;
    int count = slot > 0 ? (receive_count + 1) & 0xFF : receive_count;
    if (classify(slot, count, input->second) != RECEIPT_SEQUENCE) return;
    uint64_t cycle = slot * kPhases;
    int index = -1;
    int before = static_cast<int>(value_for(0x028, cycle, &index));
    if (index < 0) return;
    int after = static_cast<int>(changes[0x028][index].after);
    if ((error_run + 1 >= before) != (error_run + 1 >= after)) branch(0x028, index, cycle);
  }

  void receive(uint64_t slot) {
    uint64_t cycle = slot * kPhases;
    if (slot > 0) receive_count = (receive_count + 1) & 0xFF;

    Row row;
    bool sequence_error = false;
    if (enabled(slot)) {
      auto input = grant_in.find(slot);
      GrantIn grant = {false, 0};
      if (input == grant_in.end()) {
        fail(cycle, "no grant input given for the slot");
      } else {
        grant = input->second;
      }
      lps::GrantWord word = lps::GrantWord::unpack(grant.word);
      switch (classify(slot, receive_count, grant)) {
        case RECEIPT_MISSING:
          bump(CNT_GRANT_MISSING, cycle, cycle);
          break;
        case RECEIPT_CRC:
          bump(CNT_GRANT_CRC, cycle, cycle);
          break;
        case RECEIPT_MARKER:
          row.accepted = true;
          locked = true;
          ever_locked = true;
          lock_slot = slot;
          receive_count = word.seq;
          break;
        case RECEIPT_ACCEPTED:
          row.accepted = true;
          break;
        case RECEIPT_SEQUENCE:
          sequence_error = true;
          bump(CNT_GRANT_SEQ, cycle, cycle);
          break;
        default:
          break;
      }
      row.word = word;
      row.marker = row.accepted && word.marker;
    }

    // lock loss
    if (row.accepted) error_run = 0;
    if (sequence_error && ++error_run >= static_cast<int>(value_for(0x028, cycle))) {
      error_run = 0;
      locked = false;
      withhold_first = slot + 1;
      withhold_last = slot + kWithhold;
      bump(CNT_LOCK_LOST, cycle, cycle);
      raise(2, cycle);
    }

    // status of the positions from the last lock on
    row.receive_count = receive_count;
    for (int bit = 0; bit < 3 && ever_locked; ++bit) {
      if (slot < lock_slot + bit) break;
      bool accepted = bit == 0 ? row.accepted : rows[slot - bit].accepted;
      if (accepted) row.status |= 1 << bit;
    }
    rows[slot] = row;
    while (!rows.empty() && rows.begin()->first + kRowsKept < slot) rows.erase(rows.begin());

    link_flags.push_back(static_cast<uint8_t>((locked ? 1 : 0) | (withheld(slot) ? 2 : 0)));
  }

  const Row* processed_row(uint64_t slot) const {
    uint64_t delay = static_cast<uint64_t>(s.grant_delay);
    if (slot + 1 < delay) return nullptr;
    auto row = rows.find(slot + 1 - delay);
    return row == rows.end() ? nullptr : &row->second;
  }

  static int voq_of(const lps::GrantField& grant) { return grant.out_port * 4 + grant.tclass; }

  void count_pending(uint64_t slot) {
    auto row = rows.find(slot);
    if (row == rows.end() || !row->second.accepted) return;
    const lps::GrantWord& word = row->second.word;
    if (word.a.valid) ++slot_voq[voq_of(word.a)].pending;
    if (s.grants > 1 && word.b.valid) ++slot_voq[voq_of(word.b)].pending;
  }

  // ---- departures ----

  void depart(uint64_t slot, int sub, uint64_t cycle) {
    SlotOutput& out = outputs[slot + 1];
    out.slot = slot + 1;
    if (sub >= s.grants) return;
    const Row* row = processed_row(slot);
    if (row == nullptr || !row->accepted) return;
    const lps::GrantField& grant = sub == 0 ? row->word.a : row->word.b;
    if (!grant.valid) return;

    int voq = voq_of(grant);
    SlotVoq& state = slot_voq[voq];
    SubSlot& result = out.cell[sub];
    result.voq = voq;
    --state.pending;

    if (state.occupancy == 0 || grant.out_port >= s.outputs) {
      result.kind = CELL_NULL;
      result.null_kind = NULL_PHANTOM;
      result.bytes = null_cell(s.card_port, grant.out_port, grant.tclass);
      bump(CNT_NULL_PHANTOM, cycle, cycle);
      return;
    }

    if (state.head.empty() || reads[state.head.front()].landed >= cycle) {
      result.kind = CELL_NULL;
      result.null_kind = NULL_LATE;
      result.bytes = null_cell(s.card_port, grant.out_port, grant.tclass);
      state.last_late = slot;
      bump(CNT_NULL_LATE, cycle, cycle);
      return;
    }

    const ReadRec& read = reads[state.head.front()];
    const Cell& data = *read.bytes;
    CellHeader header = CellHeader::unpack(data.data());
    bool good = !read.err && header_crc_ok(data.data()) &&
                header.out_port == grant.out_port && header.tclass == grant.tclass &&
                header.seq == state.expect_seq;
    if (good) {
      result.kind = CELL_DATA;
      result.bytes = data;
      bump(CNT_CELL_DEPARTED, cycle, cycle);
    } else {
      result.kind = CELL_NULL;
      result.null_kind = NULL_READ_ERR;
      result.bytes = null_cell(s.card_port, grant.out_port, grant.tclass);
      bump(CNT_NULL_READ_ERR, cycle, cycle);
      raise(1, cycle);
    }

    // release, also for a discarded cell
    uint64_t leave = (slot + 2) * kPhases + kCountSlack;
    claim_delta[voq].push_back({cycle, leave, -1});
    occupancy_delta[voq].push_back({cycle, leave, -1});
    --state.occupancy;
    --state.fetched;
    state.expect_seq = (state.expect_seq + 1) & kSeqMask;
    state.departures.push_back(slot);
    uint64_t address = writes[read.write].address;
    uint64_t offset = address - s.dram_base;
    if ((offset / kCellBytes) % kPageCells == kPageCells - 1) {
      uint64_t page = offset / kPageBytes;
      page_delta[voq].push_back({cycle, leave, -1});
      if (page < page_owner.size()) {
        if (page_owner[page] >= 0) --slot_voq[page_owner[page]].pages;
        page_owner[page] = -1;
        page_free_cycle[page] = (slot + 1) * kPhases;
      }
      page_returns.push_back(slot);
    }
    reads[state.head.front()].bytes.reset();
    state.head.pop_front();
  }

  // ---- snapshot, records and ingress word ----

  void announce(uint64_t slot, uint64_t cycle) {
    building.clear();
    bool sent = enabled(slot) && !withheld(slot + 1);
    if (!sent) return;

    lps::IngressWord word;
    const Row* row = processed_row(slot);
    if (row != nullptr) {
      word.seq = row->receive_count;
      word.status = row->status;
      word.marker_echo = row->marker;
    } else {
      // rows before slot 0 hold no word, and their count runs back from 0
      word.seq = static_cast<int>((slot + 1 - s.grant_delay) & 0xFF);
    }

    int snap_out = (word.seq >> 2) & 0x3F;
    int snap_class = word.seq & 3;
    word.snap_count = snap_out < s.outputs
                          ? std::min(slot_voq[snap_out * 4 + snap_class].occupancy, kSnapMax)
                          : 0;

    int taken = 0;
    while (taken < 2 && !records.empty()) {
      int id = records.front();
      records.pop_front();
      const WriteRec& write = writes[id];
      lps::Arrival& arrival = taken == 0 ? word.arr0 : word.arr1;
      arrival.out_port = write.header.out_port;
      arrival.tclass = write.header.tclass;
      SlotVoq& state = slot_voq[write.voq];
      occupancy_delta[write.voq].push_back({cycle, cycle + kCountSlack, 1});
      ++state.occupancy;
      state.unfetched.push_back(id);
      ++taken;
    }
    word.arr_count = taken;
    bump(CNT_CELL_ANNOUNCED, cycle, cycle, taken);
    building.push_back(word);
  }

  void sample_egress(uint64_t slot) {
    if (building.empty()) return;
    lps::IngressWord word = building.front();
    building.clear();
    auto input = egress_in.find(slot);
    EgressIn egress = {{0, 0, 0, 0}, 0, false};
    if (input == egress_in.end()) {
      fail(slot * kPhases + 6, "no egress input given for the slot");
    } else {
      egress = input->second;
    }
    int tclass = word.seq & 3;
    if (s.grants > 1) {
      word.egress_fc = egress.freed[tclass] & 0xFF;
      word.egress_empty = (egress.empty >> tclass) & 1;
    } else {
      word.egress_fc = egress.xoff ? 1 : 0;
      word.egress_empty = false;
    }
    SlotOutput& out = outputs[slot + 1];
    out.slot = slot + 1;
    out.ing_valid = true;
    out.ing_word = word.pack();
  }

  // ---- output checks ----

  void check_outputs(uint64_t slot) {
    auto ingress = ingress_seen.find(slot);
    if (ingress != ingress_seen.end()) {
      check_ingress(slot, ingress->second.first, ingress->second.second);
      ingress_seen.erase(ingress);
    }
    for (int sub = 0; sub < 2; ++sub) {
      auto cell = cells_seen.find({slot, sub});
      if (cell == cells_seen.end()) continue;
      check_cell(slot, sub, cell->second.first, cell->second.second.data());
      cells_seen.erase(cell);
    }
    if (slot > kKeepSlots) outputs.erase(outputs.begin(), outputs.lower_bound(slot - kKeepSlots));
  }

  SlotOutput output_of(uint64_t slot) const {
    auto out = outputs.find(slot);
    if (out != outputs.end()) return out->second;
    SlotOutput none;
    none.slot = slot;
    return none;
  }

  void check_ingress(uint64_t slot, bool valid, uint64_t word) {
    SlotOutput out = output_of(slot);
    uint64_t cycle = slot * kPhases;
    if (valid != out.ing_valid) {
      expect(false, cycle, std::string("ing_valid ") + (valid ? "1" : "0") + ", expected " +
                               (out.ing_valid ? "1 " + hex(out.ing_word) : "0"));
      return;
    }
    if (valid) expect(word == out.ing_word, cycle, "ing_word " + hex(word) + ", expected " + hex(out.ing_word));
    else ++checks;
  }

  void check_cell(uint64_t slot, int sub, bool valid, const uint8_t* bytes) {
    SlotOutput out = output_of(slot);
    const SubSlot& cell = out.cell[sub];
    uint64_t cycle = slot * kPhases + 4 * sub;
    std::string name = sub == 0 ? "cell A" : "cell B";
    bool want = cell.kind != CELL_NONE;
    if (valid != want) {
      expect(false, cycle, name + (valid ? " present, none expected" : " missing, expected " +
                                  std::string(cell.kind == CELL_DATA ? "a cell" : "a null cell")));
      return;
    }
    if (!valid) {
      ++checks;
      return;
    }
    if (std::memcmp(bytes, cell.bytes.data(), kCellBytes) == 0) {
      ++checks;
      return;
    }
    int offset = 0;
    while (bytes[offset] == cell.bytes[offset]) ++offset;
    expect(false, cycle, name + " differs from byte " + std::to_string(offset) + ", header " +
                             header_text(CellHeader::unpack(bytes)) + ", expected " +
                             header_text(CellHeader::unpack(cell.bytes.data())));
  }

  // ---- DRAM port ----

  void do_write(int id) {
    WriteRec& write = writes[id];
    write.header = CellHeader::unpack(write.bytes->data());
    uint64_t cycle = write.cycle;
    if (write.header.out_port < s.outputs) write.voq = write.header.out_port * 4 + write.header.tclass;
    else fail(cycle, "write of a cell for output " + std::to_string(write.header.out_port));
    image[write.address] = id;

    // page rules of the write address
    uint64_t limit = s.dram_base + uint64_t(s.dram_pages) * kPageBytes;
    bool inside = write.address >= s.dram_base && write.address < limit &&
                  (write.address - s.dram_base) % kCellBytes == 0;
    expect(inside, cycle, "write address " + hex(write.address) + " outside the DRAM pages");
    if (inside && write.voq >= 0) {
      uint64_t offset = write.address - s.dram_base;
      uint64_t page = offset / kPageBytes;
      if ((offset / kCellBytes) % kPageCells == 0) {
        expect(page_owner[page] < 0 && page_free_cycle[page] <= cycle, cycle,
               "write to page " + std::to_string(page) + " still held by VOQ " +
                   std::to_string(page_owner[page]));
        if (page_owner[page] >= 0) --slot_voq[page_owner[page]].pages;
        page_owner[page] = write.voq;
        ++slot_voq[write.voq].pages;
      } else {
        expect(page_owner[page] == write.voq, cycle,
               "write into page " + std::to_string(page) + " of VOQ " + std::to_string(page_owner[page]) +
                   " for VOQ " + std::to_string(write.voq));
      }
    }

    if (write.voq >= 0) {
      pack_voq[write.voq].writes.push_back(id);
      ++unmatched_writes;
      try_match(write.voq);
    }
  }

  void do_response(uint64_t cycle, bool err) {
    if (responded >= write_next) {
      fail(cycle, "write response without a write");
      return;
    }
    int id = static_cast<int>(responded++);
    response_cycles.push_back(cycle);
    if (err) {
      bump(CNT_DRAM_WRITE_ERR, cycle, cycle);
      raise(0, cycle);
    } else {
      bump(CNT_CELL_WRITTEN, cycle, cycle);
    }
    if (writes[id].voq >= 0) records.push_back(id);
    expect(records.size() <= static_cast<size_t>(s.record_depth), cycle,
           "write response taken with the record queue full");
  }

  void do_issue(uint64_t cycle, uint64_t address) {
    ReadRec read;
    auto cell = image.find(address);
    if (cell == image.end()) {
      fail(cycle, "read of " + hex(address) + ", never written");
      reads.push_back(read);
      return;
    }
    read.write = cell->second;
    read.voq = writes[cell->second].voq;
    int id = static_cast<int>(reads.size());
    reads.push_back(read);
    if (read.voq < 0) return;

    SlotVoq& state = slot_voq[read.voq];
    int outstanding = 0;
    for (int voq = 0; voq < kVoqSpace; ++voq) outstanding += slot_voq[voq].fetched;
    expect(outstanding < s.head_cells, cycle, "read with the head cache full");
    bool recent_late = state.last_late != kNever && state.last_late + 2 >= slot_of(cycle);
    expect(state.fetched < state.pending || recent_late, cycle,
           "read of VOQ " + std::to_string(read.voq) + " without a pending grant");
    if (state.unfetched.empty()) {
      fail(cycle, "read of VOQ " + std::to_string(read.voq) + " with no announced cell left");
    } else {
      int next = state.unfetched.front();
      expect(writes[next].address == address, cycle,
             "read of " + hex(address) + ", fetch pointer of VOQ " + std::to_string(read.voq) + " at " +
                 hex(writes[next].address));
      state.unfetched.pop_front();
    }
    ++state.fetched;
    state.head.push_back(id);
  }

  void do_landing(uint64_t cycle, bool err, const Cell& bytes) {
    if (read_landed_next >= reads.size()) {
      fail(cycle, "read data without a read");
      return;
    }
    ReadRec& read = reads[read_landed_next++];
    read.landed = cycle;
    read.err = err;
    read.bytes = std::make_shared<Cell>(bytes);
    if (err) bump(CNT_DRAM_READ_ERR, cycle, cycle);
  }

  // ===========================================================================
  // Packet path
  // ===========================================================================

  long departed_by(int voq, uint64_t slot) const {
    const std::vector<uint64_t>& list = slot_voq[voq].departures;
    return std::upper_bound(list.begin(), list.end(), slot) - list.begin();
  }

  long returned_by(uint64_t slot) const {
    return std::upper_bound(page_returns.begin(), page_returns.end(), slot) - page_returns.begin();
  }

  // Departures that left before the start beat's slot u (decided in u - 2
  // or earlier) are seen. Those decided in u - 1 to u + 1 may be, because
  // a departure in slot u can mean its decision or its cell leaving.
  Verdict admit(const Packet& packet, bool late_view, const Admission& admission) {
    if (packet.out_port >= s.outputs || packet.length < kLenMin || packet.length > kLenMax)
      return VERDICT_DROP_META;
    if (!enabled(slot_of(packet.start_cycle)) || packet.start_cycle < ready_at())
      return VERDICT_DROP_NOT_READY;

    int voq = packet.out_port * 4 + packet.tclass;
    long cells = ceil_div(packet.length, kSegDataMax);
    long pages = ceil_div(static_cast<int>(cells), kPageCells);
    uint64_t slot = slot_of(packet.start_cycle);
    long free = s.dram_pages - pages_taken;
    long claim = pack_voq[voq].opened;
    if (late_view || slot >= 2) {
      uint64_t seen = late_view ? slot + 1 : slot - 2;
      free += returned_by(seen);
      claim -= departed_by(voq, seen);
    }
    int tclass = packet.tclass & 3;
    bool good = free - pages >= admission.reserve && claim + cells <= long(admission.cap[tclass]) &&
                claim + cells <= (free << admission.alpha[tclass]);
    return good ? VERDICT_ADMIT : VERDICT_DROP_ADMISSION;
  }

  // Runs the packet path as far as the observations allow.
  void pack_progress() {
    while (packet_next < packets.size()) {
      PacketRec& record = packets[packet_next];
      const Packet& packet = record.packet;
      int voq = packet.out_port * 4 + packet.tclass;
      if (record.verdict == VERDICT_PENDING) {
        if (!finishing && next_cycle < (slot_of(packet.start_cycle) + 1) * kPhases) return;

        // verdicts under every admission setting and departure view allowed
        std::vector<std::pair<uint32_t, size_t>> open;
        std::vector<Admission> options = admission_options(packet, packet_next, open);
        std::vector<std::pair<size_t, Verdict>> outcomes;
        bool same = true;
        for (size_t option = 0; option < options.size(); ++option) {
          for (bool late_view : {false, true}) {
            outcomes.push_back({option, admit(packet, late_view, options[option])});
            same &= outcomes.back().second == outcomes.front().second;
          }
        }
        if (same) {
          record.verdict = outcomes.front().second;
        } else {
          int found = admitted_by_writes(voq, packet);
          if (found < 0) return;
          record.verdict = found ? VERDICT_ADMIT : VERDICT_DROP_ADMISSION;

          // a verdict only the new values give places the switch before it
          size_t least = options.size();
          for (const auto& outcome : outcomes)
            if (outcome.second == record.verdict) least = std::min(least, outcome.first);
          for (size_t k = 0; k < least && k < open.size(); ++k) {
            Change& change = changes[open[k].first][open[k].second];
            change.new_from_packet = std::min(change.new_from_packet, packet_next);
          }
        }
        uint64_t start = packet.start_cycle;
        uint64_t decided = start + kDecideCycles;
        int tclass = packet.tclass & 3;
        uint32_t bytes = static_cast<uint32_t>(packet.length);
        if (record.verdict == VERDICT_ADMIT) {
          class_step(tclass, CLASS_PKT_ACCEPTED, start, decided, 1);
          class_step(tclass, CLASS_BYTE_ACCEPTED, start, decided, bytes);
        } else {
          class_step(tclass, CLASS_PKT_DROPPED, start, decided, 1);
          class_step(tclass, CLASS_BYTE_DROPPED, start, decided, bytes);
        }
        switch (record.verdict) {
          case VERDICT_ADMIT:
            bump_at(CNT_PKT_ACCEPTED, start, decided);
            claim_delta[voq].push_back({start, decided + kCountSlack, ceil_div(packet.length, kSegDataMax)});
            break;
          case VERDICT_DROP_META: bump_at(CNT_DROP_META, start, decided); break;
          case VERDICT_DROP_NOT_READY: bump_at(CNT_DROP_NOT_READY, start, decided); break;
          default: bump_at(CNT_DROP_ADMISSION, start, decided); break;
        }
      }
      if (record.verdict == VERDICT_ADMIT) {
        if (!open_cell_settled(voq)) return;
        pack(voq, packet);
      }
      record.packet.bytes = std::vector<uint8_t>();
      ++packet_next;
    }
  }

  // A packet whose admission hangs on a departure of the order-free window
  // is looked up in the writes of its VOQ, at the open cell's fill or at the
  // start of a new cell. Returns 1 when found, 0 when another packet or the
  // end of the cell is there, and -1 while that write has not been seen. At
  // finish() a missing write counts as a drop.
  int admitted_by_writes(int voq, const Packet& packet) {
    PackVoq& state = pack_voq[voq];
    if (!state.closed.empty()) return finishing ? 0 : -1;
    size_t next = 0;
    int offset = 0;
    if (state.open) {
      if (state.writes.empty()) return finishing ? 0 : -1;
      if (writes[state.writes.front()].header.used > state.fill) {
        offset = state.fill;
      } else {
        next = 1;
      }
    }
    if (state.writes.size() <= next) return finishing ? 0 : -1;
    const WriteRec& write = writes[state.writes[next]];
    if (write.header.used < offset + kSegHeader + 1) return 0;
    const uint8_t* at = write.bytes->data() + kHeaderBytes + offset;
    SegHeader segment = SegHeader::unpack(at[0] | (at[1] << 8) | (at[2] << 16) | (uint32_t(at[3]) << 24));
    int stored = std::min<int>(static_cast<int>(packet.bytes.size()), packet.length);
    int length = std::min(stored, kPayloadBytes - offset - kSegHeader);
    return segment.first && segment.pkt_len == packet.length && segment.length == length &&
           std::memcmp(at + kSegHeader, packet.bytes.data(), length) == 0;
  }

  // Decides whether the open cell of the VOQ was closed before the next
  // packet, from its own write or from a write of a later close.
  bool open_cell_settled(int voq) {
    PackVoq& state = pack_voq[voq];
    if (!state.open) return true;
    if (!state.writes.empty()) {
      int id = state.writes.front();
      const WriteRec& write = writes[id];
      if (write.header.used <= state.fill) {
        end_beats.push_back({voq, state.opened - 1, state.end_cycle, false, id});
        close_cell(voq, CLOSE_EARLY, write.cycle);
        try_match(voq);
      } else {
        end_beats.push_back({voq, state.opened - 1, state.end_cycle, true, -1});
      }
      return true;
    }
    if (unmatched_writes > 0 || finishing) {
      end_beats.push_back({voq, state.opened - 1, state.end_cycle, true, -1});
      return true;
    }
    return false;
  }

  // The age of a cell runs from the slot of its first byte. Beats are not
  // observed one by one, so a cell that opens part way into a packet lies
  // between the fastest delivery from the start beat and the slowest one
  // that still meets the end beat. Its segment header can be packed with the
  // last byte of the cell before it.
  static std::pair<uint64_t, uint64_t> first_byte_window(const Packet& packet, int position) {
    if (position == 0) return {packet.start_cycle, packet.start_cycle};
    uint64_t beats = std::max<uint64_t>(1, (packet.bytes.size() + 63) / 64);
    uint64_t beat = static_cast<uint64_t>(position) / 64;
    uint64_t before = static_cast<uint64_t>(position - 1) / 64;
    uint64_t earliest = packet.start_cycle + before;
    uint64_t after = beats - 1 - std::min(beat, beats - 1);
    uint64_t latest = packet.end_cycle >= after ? packet.end_cycle - after : packet.end_cycle;
    return {earliest, std::max(earliest, latest)};
  }

  void open_cell(int voq, const Packet& packet, int position) {
    PackVoq& state = pack_voq[voq];
    std::pair<uint64_t, uint64_t> first_byte = first_byte_window(packet, position);
    uint64_t earliest = packet.start_cycle;
    uint64_t latest = packet.end_cycle;
    state.open = true;
    state.stale = false;
    state.fill = 0;
    state.cell.fill(0);
    state.open_cycle = first_byte.first;
    state.open_latest = first_byte.second;
    if (state.opened % kPageCells == 0) {
      ++pages_taken;
      take_events.push_back({earliest, latest, true});
      page_delta[voq].push_back({earliest, latest + kCountSlack, 1, true});
    }
    ++state.opened;
  }

  void close_cell(int voq, CloseKind kind, uint64_t earliest) {
    PackVoq& state = pack_voq[voq];
    CellHeader header;
    header.source = s.card_port;
    header.out_port = voq / 4;
    header.tclass = voq % 4;
    header.seq = state.next_seq;
    header.used = state.fill;
    header.pack(state.cell.data());
    Closed closed;
    closed.bytes = state.cell;
    closed.kind = kind;
    closed.index = state.opened - 1;
    closed.earliest = earliest;
    closed.open_cycle = state.open_cycle;
    closed.end_cycle = state.end_cycle;
    state.closed.push_back(closed);
    state.next_seq = (state.next_seq + 1) & kSeqMask;
    state.open = false;
  }

  void pack(int voq, const Packet& packet) {
    PackVoq& state = pack_voq[voq];
    int stored = std::min<int>(static_cast<int>(packet.bytes.size()), packet.length);
    bool aborted = packet.err || static_cast<int>(packet.bytes.size()) != packet.length;
    if (aborted) bump(CNT_ABORT, packet.end_cycle, packet.end_cycle);

    long opened_before = state.opened;
    int position = 0;
    bool first = true;
    for (;;) {
      if (!state.open) open_cell(voq, packet, position);
      int room = kPayloadBytes - state.fill - kSegHeader;
      int length = std::min(stored - position, room);
      bool last = position + length == stored;

      SegHeader segment;
      segment.pkt_len = first ? packet.length : 0;
      segment.aborted = last && aborted;
      segment.last = last;
      segment.first = first;
      segment.length = length;
      uint32_t value = segment.pack();
      uint8_t* at = state.cell.data() + kHeaderBytes + state.fill;
      for (int index = 0; index < kSegHeader; ++index) at[index] = static_cast<uint8_t>(value >> (8 * index));
      std::memcpy(at + kSegHeader, packet.bytes.data() + position, length);
      state.fill += kSegHeader + length;
      position += length;
      first = false;

      if (!last) {
        close_cell(voq, CLOSE_FULL, packet.start_cycle);
        continue;
      }
      state.end_cycle = packet.end_cycle;
      if (kPayloadBytes - state.fill < kSegHeader + 1) close_cell(voq, CLOSE_FULL, packet.end_cycle);
      break;
    }
    int unused = ceil_div(packet.length, kSegDataMax) - static_cast<int>(state.opened - opened_before);
    if (unused) claim_delta[voq].push_back({packet.end_cycle, packet.end_cycle + kCountSlack, -unused, true});
    try_match(voq);
  }

  void try_match(int voq) {
    PackVoq& state = pack_voq[voq];
    for (;;) {
      if (state.closed.empty() && !state.writes.empty() && state.open &&
          writes[state.writes.front()].header.used <= state.fill) {
        end_beats.push_back({voq, state.opened - 1, state.end_cycle, false, state.writes.front()});
        close_cell(voq, CLOSE_EARLY, state.end_cycle);
      }
      if (state.closed.empty() || state.writes.empty()) return;
      match(voq, state.closed.front(), state.writes.front());
      state.closed.pop_front();
      state.writes.pop_front();
      --unmatched_writes;
    }
  }

  void match(int voq, const Closed& closed, int id) {
    PackVoq& state = pack_voq[voq];
    const WriteRec& write = writes[id];
    uint64_t cycle = write.cycle;

    // content
    const Cell& seen = *write.bytes;
    if (std::memcmp(seen.data(), closed.bytes.data(), kCellBytes) == 0) {
      ++checks;
    } else {
      int offset = 0;
      while (seen[offset] == closed.bytes[offset]) ++offset;
      expect(false, cycle, "written cell of VOQ " + std::to_string(voq) + " differs from byte " +
                               std::to_string(offset) + ", header " + header_text(write.header) +
                               ", expected " + header_text(CellHeader::unpack(closed.bytes.data())));
    }

    writes[id].bytes.reset();
    writes[id].close_earliest = closed.earliest;

    // location in the page list
    long chunk = closed.index / kPageCells;
    long index = closed.index % kPageCells;
    if (index == 0) {
      bool aligned = write.address >= s.dram_base && (write.address - s.dram_base) % kPageBytes == 0;
      expect(aligned, cycle, "cell " + std::to_string(closed.index) + " of VOQ " + std::to_string(voq) +
                                 " at " + hex(write.address) + ", not the start of a page");
      state.chunk_page[chunk] = write.address - (aligned ? 0 : (write.address - s.dram_base) % kPageBytes);
    } else {
      auto page = state.chunk_page.find(chunk);
      uint64_t want = page == state.chunk_page.end() ? kNever : page->second + index * kCellBytes;
      expect(write.address == want, cycle, "cell " + std::to_string(closed.index) + " of VOQ " +
                                               std::to_string(voq) + " at " + hex(write.address) +
                                               ", expected " + hex(want));
    }
    state.chunk_page.erase(state.chunk_page.begin(), state.chunk_page.lower_bound(chunk));

    bump(CNT_CELL_CLOSED, closed.earliest, cycle);
    if (closed.kind == CLOSE_EARLY) {
      bump(CNT_EARLY_CLOSE, closed.earliest, cycle);
      early_checks.push_back({voq, closed.index, closed.open_cycle, closed.end_cycle, cycle});
      check_bucket(closed.end_cycle, cycle);
    }
  }

  // ---- close-rate bucket ----

  // Most tokens that can come in over slots first to last, one more per
  // rate run than whole runs give, because the token timer phase is not
  // observed.
  uint64_t tokens_in(uint64_t first, uint64_t last) const {
    uint64_t total = 0;
    for (size_t k = 0; k < bucket.size(); ++k) {
      uint64_t from = std::max(first, bucket[k].first);
      uint64_t to = k + 1 < bucket.size() ? std::min(last, bucket[k + 1].last) : last;
      if (from > to) continue;
      total += (to - from) / static_cast<uint64_t>(bucket[k].rate) + 1;
    }
    return total;
  }

  // Most tokens held at the start of a slot, from the depths in effect
  uint64_t depth_at(uint64_t slot) const {
    int depth = 0;
    for (size_t k = 0; k < bucket.size(); ++k) {
      bool effective = bucket[k].first <= slot && (k + 1 == bucket.size() || bucket[k + 1].last >= slot);
      if (effective) depth = std::max(depth, bucket[k].depth);
    }
    return static_cast<uint64_t>(depth);
  }

  // A close lies between the end beat of its cell's last packet and its
  // write. Every run of early closes is held to the tokens held at the
  // earliest close of the run plus those that came in up to its last write,
  // and all of them to the tokens that came in since reset.
  void check_bucket(uint64_t earliest, uint64_t write_cycle) {
    ++early_total;
    uint64_t slot = slot_of(write_cycle);
    early_closes.push_back({earliest, write_cycle});
    expect(uint64_t(early_total) <= tokens_in(0, slot), write_cycle,
           "early close " + std::to_string(early_total) + " by slot " + std::to_string(slot) +
               " takes more tokens than the bucket had");
    early_slots.push_back({slot_of(earliest), slot});
    while (early_slots.size() > 320) early_slots.pop_front();
    // Closes are matched to their writes out of write order, so a run ends
    // at the latest write of its closes, not at the one just matched.
    uint64_t run = 0;
    uint64_t from = slot;
    uint64_t to = slot;
    for (auto close = early_slots.rbegin(); close != early_slots.rend(); ++close) {
      ++run;
      from = std::min(from, close->first);
      to = std::max(to, close->second);
      uint64_t limit = depth_at(from) + tokens_in(from, to);
      if (run > limit) {
        expect(false, write_cycle, "run of " + std::to_string(run) + " early closes in slots " +
                                       std::to_string(from) + " to " + std::to_string(to) +
                                       " exceeds the bucket (" + std::to_string(limit) + " tokens)");
        early_slots.clear();
        return;
      }
    }
    ++checks;
  }

  // Fewest tokens held at the end of every slot. Closes take their token at
  // their write, so a close in flight can leave the real bucket one lower
  // than this count. A BUCKET write does not restart the token interval, and
  // the next token comes at most the new rate of slots after the switch. The
  // count therefore takes no token from the first slot of the write to the
  // new rate after its last, and the lower depth over the write.
  std::vector<int> tokens_low() const {
    uint64_t last = slot_of(next_cycle) + 1;
    std::vector<int> taken(last + 1, 0);
    for (const EarlyClose& close : early_closes)
      if (slot_of(close.written) <= last) ++taken[slot_of(close.written)];
    std::vector<int> held(last + 1, 0);
    int tokens = 0;
    int timer = 0;
    int rate = bucket[0].rate;
    int depth = bucket[0].depth;
    uint64_t hold = kNever;                     // slot of the next token after a write
    size_t started = 1;
    size_t ended = 1;
    for (uint64_t slot = 0; slot <= last; ++slot) {
      while (started < bucket.size() && bucket[started].first <= slot) {
        depth = std::min(depth, bucket[started].depth);
        tokens = std::min(tokens, depth);
        rate = bucket[started].rate;
        hold = bucket[started].last + static_cast<uint64_t>(rate);
        ++started;
      }
      while (ended < started && bucket[ended].last <= slot) depth = bucket[ended++].depth;
      if (hold != kNever) {
        if (slot == hold) {
          hold = kNever;
          timer = 0;
          tokens = std::min(tokens + 1, depth);
        }
      } else if (++timer >= rate) {
        timer = 0;
        tokens = std::min(tokens + 1, depth);
      }
      tokens -= taken[slot];
      held[slot] = tokens;
    }
    return held;
  }

  // An end beat that leaves its cell open while the VOQ holds no older cell
  // and the bucket surely has a token must close the cell at once. Slots
  // near a BUCKET write and departures of the end beat's slot and the next
  // are order free.
  void check_end_beats() {
    if (end_beats.empty()) return;
    std::vector<int> held = tokens_low();
    uint64_t buffered = static_cast<uint64_t>(s.write_cells);
    for (const EndBeat& end : end_beats) {
      uint64_t slot = slot_of(end.end_cycle);
      if (slot < 3 || slot >= held.size()) continue;
      if (departed_by(end.voq, slot - 2) < end.index) continue;
      bool near_write = false;
      for (size_t k = 1; k < bucket.size(); ++k)
        near_write |= slot + 2 >= bucket[k].first && slot <= bucket[k].last + 2 + 2 * bucket[k].depth +
                                                              std::max(bucket[k].rate, bucket[k - 1].rate);
      if (near_write) continue;
      long flight = 0;
      for (const EarlyClose& close : early_closes)
        if (close.earliest <= end.end_cycle + kPhases && slot_of(close.written) >= slot) ++flight;
      if (held[slot - 1] - flight < kTokenMargin) continue;

      std::string cell = "cell " + std::to_string(end.index) + " of VOQ " + std::to_string(end.voq);
      if (end.continued) {
        expect(false, end.end_cycle, cell + " left open at its end beat with a token and no older cell held");
        continue;
      }
      // Closed at the end beat, the cell is written ahead of every cell
      // closed later and soon after the write port has room.
      const WriteRec& write = writes[end.write];
      int overtaken = -1;
      for (int id = end.write - 1; id >= 0 && writes[id].cycle + kPhases * kFlushSlack >= end.end_cycle; --id)
        if (writes[id].close_earliest > end.end_cycle + 2 * kPhases) overtaken = id;
      uint64_t room = room_after(end.end_cycle + kPhases * kRoomSlots);
      bool prompt = overtaken < 0 && write.cycle <= room + kPhases * kRoomSlots + buffered * kPhases;
      expect(prompt, write.cycle,
             cell + " written " + std::to_string(slot_of(write.cycle) - slot) + " slots after its end beat" +
                 (overtaken >= 0 ? ", behind a cell closed later" : ", with room to write it from slot " +
                                                                        std::to_string(slot_of(room))) +
                 ", where it had to close at once");
    }
    end_beats.clear();
  }

  // First cycle from the given one with fewer than wbuf_cells writes open
  uint64_t room_after(uint64_t cycle) const {
    for (;; cycle += kPhases) {
      long issued = std::upper_bound(writes.begin(), writes.end(), cycle,
                                     [](uint64_t at, const WriteRec& rec) { return at < rec.cycle; }) -
                    writes.begin();
      long answered = std::upper_bound(response_cycles.begin(), response_cycles.end(), cycle) -
                      response_cycles.begin();
      if (issued - answered < s.write_cells || cycle > next_cycle) return cycle;
    }
  }

  void run_early_checks() {
    auto check = early_checks.begin();
    while (check != early_checks.end()) {
      uint64_t after = slot_of(check->end_cycle) + 2;
      if (!finishing && next_cycle <= after * kPhases) {
        ++check;
        continue;
      }
      // the end beat's own slot and the next are order free, and the close
      // can be packed a cycle or two after the end beat
      bool at_end = departed_by(check->voq, slot_of(check->end_cycle) + 1) >= check->index;
      bool swept = sweep_possible(check->open_cycle, check->write_cycle);
      expect(at_end || swept, check->write_cycle,
             "cell " + std::to_string(check->index) + " of VOQ " + std::to_string(check->voq) +
                 " closed early with older cells held and before its flush timeout");
      check = early_checks.erase(check);
    }
  }

  // Slots from first to last that end with wbuf_cells - 1 or more writes
  // open on AXI, in which a close can wait for room in the write buffer
  uint64_t blocked_slots(uint64_t first, uint64_t last) const {
    uint64_t blocked = 0;
    for (uint64_t slot = first; slot <= last; ++slot) {
      uint64_t cycle = slot * kPhases + kPhases - 1;
      long issued = std::upper_bound(writes.begin(), writes.end(), cycle,
                                     [](uint64_t at, const WriteRec& rec) { return at < rec.cycle; }) -
                    writes.begin();
      long answered = std::upper_bound(response_cycles.begin(), response_cycles.end(), cycle) -
                      response_cycles.begin();
      if (issued - answered >= s.write_cells - 1) ++blocked;
    }
    return blocked;
  }

  // Latest cycle of an effect of a beat taken by the given cycle. While the
  // write buffer can be full the beat waits behind the cell ahead of it,
  // which enters the buffer in the first slot that ends with room. The walk
  // stops at until, beyond which the caller needs no answer.
  uint64_t held_latest(uint64_t latest, uint64_t until) const {
    uint64_t slot = slot_of(latest);
    if (until < latest || slot + kHeldSlots < slot_of(until)) return latest;
    uint64_t end = slot;
    while (end * kPhases <= until && blocked_slots(end, end)) ++end;
    if (end == slot) return latest;
    return std::max(latest, (end + 1) * kPhases + kCountSlack);
  }

  // A cell open past its flush timeout, counted from the latest slot its
  // first byte can have been packed in, is queued within 32 slots and then
  // waits for a token. Every token that comes in while it waits goes to an
  // early close of another VOQ, which shows as a write, so the wait is held
  // to two token intervals more than the writes issued since it was queued,
  // plus the slots in which the write buffer can have been full.
  void check_flush() {
    int rate = 0;
    for (const BucketSetting& setting : bucket) rate = std::max(rate, setting.rate);
    uint64_t now = slot_of(next_cycle);
    for (int voq = 0; voq < voqs; ++voq) {
      PackVoq& state = pack_voq[voq];
      if (!state.open || state.stale || !state.writes.empty()) continue;
      uint64_t timeout = values_in(0x010, state.open_cycle, next_cycle).back();
      uint64_t queued = slot_of(held_latest(state.open_latest, next_cycle)) + timeout + 32;
      if (now <= queued + kFlushSlack) continue;
      long others = writes.end() - std::lower_bound(writes.begin(), writes.end(), queued * kPhases,
                                                    [](const WriteRec& rec, uint64_t at) { return rec.cycle < at; });
      uint64_t bound = queued + uint64_t(rate) * uint64_t(others + 2) + kFlushSlack;
      if (now <= bound || now <= bound + blocked_slots(queued, now)) continue;
      state.stale = true;
      fail(next_cycle, "cell " + std::to_string(state.opened - 1) + " of VOQ " + std::to_string(voq) +
                           " still open " + std::to_string(now - slot_of(state.open_latest)) +
                           " slots after it opened, FLUSH_TIMEOUT " + std::to_string(timeout) + ", " +
                           std::to_string(others) + " writes since it was queued");
    }
  }

  // ===========================================================================
  // Processing
  // ===========================================================================

  void late_input(uint64_t given, uint64_t cycle, const char* what) {
    if (given < cycle) fail(cycle, std::string(what) + " of cycle " + std::to_string(given) + " given after it was processed");
  }

  void advance(uint64_t target) {
    while (next_cycle <= target) {
      uint64_t cycle = next_cycle;
      phase_action(cycle);
      while (write_next < writes.size() && writes[write_next].cycle <= cycle) {
        late_input(writes[write_next].cycle, cycle, "write");
        do_write(static_cast<int>(write_next++));
      }
      while (!responses.empty() && responses.front().first <= cycle) {
        late_input(responses.front().first, cycle, "write response");
        do_response(cycle, responses.front().second);
        responses.pop_front();
      }
      while (!issues.empty() && issues.front().first <= cycle) {
        late_input(issues.front().first, cycle, "read address");
        do_issue(cycle, issues.front().second);
        issues.pop_front();
      }
      while (!landings.empty() && landings.front().first <= cycle) {
        late_input(landings.front().first, cycle, "read data");
        do_landing(cycle, landings.front().second.err, *landings.front().second.bytes);
        landings.pop_front();
      }
      ++next_cycle;
    }
    pack_progress();
    run_early_checks();
    check_flush();
    check_registers();
  }

  // A second call only judges the register reads given since the first.
  void finish() {
    if (finishing) {
      check_registers();
      return;
    }
    finishing = true;
    pack_progress();
    run_early_checks();
    for (int voq = 0; voq < kVoqSpace; ++voq)
      if (pack_voq[voq].open && pack_voq[voq].closed.empty() && pack_voq[voq].writes.empty())
        end_beats.push_back({voq, pack_voq[voq].opened - 1, pack_voq[voq].end_cycle, true, -1});
    check_end_beats();
    for (int voq = 0; voq < kVoqSpace; ++voq) {
      const PackVoq& state = pack_voq[voq];
      if (!state.closed.empty())
        fail(next_cycle, std::to_string(state.closed.size()) + " closed cells of VOQ " +
                             std::to_string(voq) + " never written");
      if (!state.writes.empty())
        fail(next_cycle, std::to_string(state.writes.size()) + " writes of VOQ " + std::to_string(voq) +
                             " hold no expected cell, first seq " +
                             std::to_string(writes[state.writes.front()].header.seq));
    }
    check_registers();
  }

  // ---- registers ----

  // A read is judged once the slot path is past it and every packet that
  // started up to its decision cycle is settled, so that no event it can
  // have seen is still unknown. Closes are known only from their writes,
  // so reads of the close counters wait for finish().
  bool settled(uint64_t last) const {
    if (finishing) return true;
    if (next_cycle <= last + kSettleCycles) return false;
    uint64_t horizon = last + kDecideCycles + kCountSlack;
    if (packets.empty() || packets.back().packet.start_cycle <= horizon) return false;
    if (packet_next < packets.size() && packets[packet_next].packet.start_cycle <= horizon) return false;
    return true;
  }

  static bool close_counter(uint32_t address) {
    return address == counter_address(CNT_CELL_CLOSED) || address == counter_address(CNT_EARLY_CLOSE);
  }

  // Reads settle in the order they were given, apart from the close
  // counters, which are held until finish().
  void check_registers() {
    while (!register_reads.empty()) {
      const RegisterRead& read = register_reads.front();
      if (close_counter(read.address) && !finishing) {
        final_reads.push_back(read);
      } else {
        if (!settled(read.last)) return;
        check_register(read);
      }
      register_reads.pop_front();
    }
    if (!finishing) return;
    for (const RegisterRead& read : final_reads) check_register(read);
    final_reads.clear();
  }

  // ---- predictions ----

  static std::vector<FieldRange> exact(uint32_t value) { return {{0, 0xFFFFFFFFu, value, value}}; }

  static std::string register_name(uint32_t address) {
    static const std::map<uint32_t, const char*> names = {
        {0x000, "BUILD_ID"},      {0x004, "CTRL"},          {0x008, "STATUS"},       {0x00C, "GRANT_DELAY"},
        {0x010, "FLUSH_TIMEOUT"}, {0x014, "BUCKET"},        {0x018, "DRAM_BASE_LO"}, {0x01C, "DRAM_BASE_HI"},
        {0x020, "DRAM_PAGES"},    {0x024, "ADM_RESERVE"},   {0x028, "LOCK_LOSS"},    {0x02C, "IRQ_STATUS"},
        {0x030, "IRQ_ENABLE"},    {0x034, "VOQ_SEL"},       {0x038, "VOQ_OCC"},      {0x03C, "VOQ_CELLS"},
        {0x040, "VOQ_PAGES"},     {0x050, "ADM_CLASS0"},    {0x054, "ADM_CLASS1"},   {0x058, "ADM_CLASS2"},
        {0x05C, "ADM_CLASS3"}};
    auto name = names.find(address);
    if (name != names.end()) return name->second;
    if (address >= 0x100 && address < counter_address(CNT_COUNT) && address % 4 == 0)
      return counter_name(static_cast<Counter>((address - 0x100) / 4));
    if (address >= 0x180 && address < 0x1C0 && address % 4 == 0)
      return "CNT_C" + std::to_string((address - 0x180) / 16) + "_" +
             class_counter_name(static_cast<ClassCounter>((address % 16) / 4));
    return hex(address);
  }

  // version 0.1, outputs as two decimal digits
  uint32_t build_id() const {
    constexpr uint32_t major = 0;
    constexpr uint32_t minor = 1;
    uint32_t digits = static_cast<uint32_t>((s.outputs / 10) << 4 | (s.outputs % 10));
    return 0x4C000000u | (major << 20) | (minor << 16) | (uint32_t(0x40 + s.grants) << 8) | digits;
  }

  static bool mapped(uint32_t address) {
    if (address % 4 != 0) return false;
    if (address <= 0x040 || (address >= 0x050 && address <= 0x05C)) return true;
    if (address >= 0x100 && address < counter_address(CNT_COUNT)) return true;
    return address >= 0x180 && address < 0x1C0;
  }

  // Events counted surely (latest before first) and maybe (earliest up to last)
  std::vector<FieldRange> counter_range(Counter counter, uint64_t first, uint64_t last) const {
    uint64_t low = 0;
    uint64_t high = 0;
    for (const Event& event : count_events[counter]) {
      if (event.latest < first) ++low;
      if (event.earliest <= last) ++high;
    }
    return {{0, 0xFFFFFFFFu, static_cast<uint32_t>(low), static_cast<uint32_t>(high)}};
  }

  // Class events are decided in packet order, so a read sees a prefix of
  // those in its window.
  void class_prediction(int tclass, ClassCounter counter, uint64_t first, uint64_t last,
                        ReadPrediction& out) const {
    uint32_t value = 0;
    std::vector<uint32_t> open;
    for (const Amount& event : class_events[tclass][counter]) {
      if (event.latest < first) value += event.amount;
      else if (event.earliest <= last) open.push_back(event.amount);
    }
    out.alternatives.push_back(exact(value));
    for (uint32_t amount : open) {
      value += amount;
      out.alternatives.push_back(exact(value));
    }
  }

  // Range of a count made of signed changes, each seen or not within the
  // access
  std::pair<long, long> delta_range(const std::vector<Delta>& deltas, uint64_t first, uint64_t last) const {
    long low = 0;
    long high = 0;
    for (const Delta& delta : deltas) {
      uint64_t latest = delta.held ? held_latest(delta.latest, last) : delta.latest;
      if (latest < first) {
        low += delta.amount;
        high += delta.amount;
      } else if (delta.earliest <= last) {
        (delta.amount < 0 ? low : high) += delta.amount;
      }
    }
    return {low, high};
  }

  void voq_prediction(uint32_t address, uint64_t first, uint64_t last, ReadPrediction& out) const {
    uint32_t mask = address == 0x040 ? 0x7FFFu : 0x7FFFFu;
    for (uint32_t selected : values_in(0x034, first, last)) {
      int voq = static_cast<int>(selected & 0xFF);
      if (voq / 4 >= s.outputs) {
        out.alternatives.push_back({{0, mask, 0, 0}});
        continue;
      }
      const std::vector<Delta>& deltas = address == 0x038   ? occupancy_delta[voq]
                                         : address == 0x03C ? claim_delta[voq]
                                                            : page_delta[voq];
      std::pair<long, long> range = delta_range(deltas, first, last);
      uint32_t low = static_cast<uint32_t>(std::max(range.first, 0L));
      uint32_t high = static_cast<uint32_t>(std::max(range.second, 0L));
      out.alternatives.push_back({{0, mask, low, high}});
    }
  }

  // IRQ_STATUS bit per sample cycle of the access. The bit of an event is
  // set within kCountSlack cycles after the model's event cycle, and a clear
  // takes effect in one cycle of its window. A clear in the cycle that sets
  // the bit leaves it set.
  void irq_prediction(uint64_t read_first, uint64_t read_last, ReadPrediction& out) const {
    std::vector<FieldRange> fields;
    for (int bit = 0; bit < 3; ++bit) {
      std::vector<const RegisterWrite*> clears;
      for (const RegisterWrite& clear : irq_clears)
        if ((clear.data >> bit) & 1) clears.push_back(&clear);

      bool may_set = false;
      bool must_set = false;
      bool may_clear = true;
      for (uint64_t event : irq_cycles[bit]) {
        uint64_t early = event;
        uint64_t late = event + kCountSlack;
        if (early > read_last) break;

        // set unless a clear must fall between the event and the sample
        uint64_t sample = std::max(early, read_first);
        bool unavoidable = false;
        for (const RegisterWrite* clear : clears) unavoidable |= clear->first > late && clear->last <= sample;
        may_set |= !unavoidable;

        // set surely when seen before the access and no clear can follow it
        bool clear_after = false;
        for (const RegisterWrite* clear : clears) clear_after |= clear->last > early && clear->first <= read_last;
        must_set |= late < read_first && !clear_after;

        // clear when not yet seen or cleared after it
        bool cleared = false;
        for (const RegisterWrite* clear : clears)
          cleared |= std::max(clear->first, early + 1) <= std::min(clear->last, read_last);
        may_clear &= late >= read_first || cleared;
      }
      uint32_t low = must_set || !may_clear ? 1u : 0u;
      uint32_t high = may_set ? 1u : 0u;
      if (low > high) low = high = 1;
      fields.push_back({bit, 1u, low, high});
    }
    out.alternatives.push_back(fields);
  }

  // STATUS follows its events within kCountSlack cycles, so a read sees the
  // state of some cycle from kCountSlack before its first sample cycle to its
  // last.
  void status_prediction(uint64_t read_first, uint64_t read_last, ReadPrediction& out) const {
    uint64_t first = read_first > kCountSlack ? read_first - kCountSlack : 0;
    uint64_t last = read_last;
    std::pair<uint64_t, uint64_t> walk = walk_start();
    uint64_t ready_low = ready_earliest();
    uint64_t ready_high = ready_at();

    // locked and withholding in the slots of the access, the withhold taken
    // as shown from the receipt of the error that starts it
    uint32_t flag_low[2] = {1, 1};
    uint32_t flag_high[2] = {0, 0};
    for (uint64_t slot = slot_of(first); slot <= slot_of(last) + 1; ++slot) {
      uint8_t flags = slot < link_flags.size() ? link_flags[slot] : (link_flags.empty() ? 0 : link_flags.back());
      for (int bit = 0; bit < 2; ++bit) {
        if (bit == 0 && slot > slot_of(last)) continue;
        flag_low[bit] = std::min<uint32_t>(flag_low[bit], (flags >> bit) & 1);
        flag_high[bit] = std::max<uint32_t>(flag_high[bit], (flags >> bit) & 1);
      }
    }
    FieldRange locked_field = {2, 1u, flag_low[0], flag_high[0]};
    FieldRange withhold_field = {3, 1u, flag_low[1], flag_high[1]};

    // free pages read 0 until the walk is done
    long free_low = s.dram_pages;
    long free_high = s.dram_pages;
    for (const Event& event : take_events) {
      if (event.earliest <= last) --free_low;
      if ((event.held ? held_latest(event.latest, last) : event.latest) < first) --free_high;
    }
    for (uint64_t slot : page_returns) {
      if ((slot + 1) * kPhases < first) ++free_low;
      if (slot * kPhases <= last) ++free_high;
    }
    free_low = std::max(free_low, 0L);
    free_high = std::max(free_high, free_low);

    if (walk.second == kNever || first < walk.second)
      out.alternatives.push_back({locked_field, withhold_field});
    if (walk.first != kNever && last >= walk.first && first < ready_high)
      out.alternatives.push_back({{1, 1u, 1, 1}, locked_field, withhold_field});
    if (ready_low != kNever && last >= ready_low)
      out.alternatives.push_back({{0, 1u, 1, 1}, locked_field, withhold_field,
                                  {16, 0x7FFFu, static_cast<uint32_t>(free_low), static_cast<uint32_t>(free_high)}});
  }

  ReadPrediction predict(uint64_t first, uint64_t last, uint32_t address) const {
    ReadPrediction out;
    out.mapped = true;
    out.settled = close_counter(address) ? finishing : settled(last);
    if (address == 0x000) {
      out.alternatives.push_back(exact(build_id()));
    } else if (address == 0x004) {
      // CTRL.enable is set in a cycle of the slot before the enable slot
      uint64_t low = first > kCountSlack ? first - kCountSlack : 0;
      uint64_t high = last + kCountSlack;
      bool clear = enable_slot == kNever || low < enable_slot * kPhases;
      bool set = enable_slot != kNever && high + kPhases > enable_slot * kPhases;
      out.alternatives.push_back({{0, 1u, clear ? 0u : 1u, set ? 1u : 0u}});
    } else if (address == 0x008) {
      status_prediction(first, last, out);
    } else if (address == 0x02C) {
      irq_prediction(first, last, out);
    } else if (address == 0x038 || address == 0x03C || address == 0x040) {
      voq_prediction(address, first, last, out);
    } else if (start_value.count(address)) {
      for (uint32_t value : values_in(address, first, last)) out.alternatives.push_back(exact(value));
    } else if (address >= 0x100 && address < counter_address(CNT_COUNT) && address % 4 == 0) {
      out.alternatives.push_back(counter_range(static_cast<Counter>((address - 0x100) / 4), first, last));
    } else if (address >= 0x180 && address < 0x1C0 && address % 4 == 0) {
      class_prediction(static_cast<int>((address - 0x180) / 16), static_cast<ClassCounter>((address % 16) / 4),
                       first, last, out);
    } else {
      out.mapped = false;
    }
    return out;
  }

  void check_register(const RegisterRead& read) {
    ReadPrediction prediction = predict(read.first, read.last, read.address);
    if (!prediction.mapped) return;
    std::string name = register_name(read.address);
    if (read.address >= 0x038 && read.address <= 0x040) {
      std::vector<uint32_t> selected = values_in(0x034, read.first, read.last);
      if (selected.size() == 1) name += " of VOQ " + std::to_string(selected.front() & 0xFF);
    }
    bool counter = read.address >= 0x100 || (read.address >= 0x038 && read.address <= 0x040);
    expect(prediction.allows(read.value), read.last,
           name + " read " + (counter ? std::to_string(read.value) : hex(read.value)) + ", expected " +
               prediction.text(counter));
  }

  // ---- register writes ----

  static uint32_t field_mask(uint32_t address) {
    switch (address) {
      case 0x00C: return 0x3Fu;
      case 0x010: return 0xFFFFu;
      case 0x014: return 0xFFFFu;
      case 0x018: return 0xFFFFF000u;
      case 0x01C: return 0xFFu;
      case 0x020: return 0x7FFFu;
      case 0x024: return 0x7FFFu;
      case 0x028: return 0xFFu;
      case 0x030: return 0x7u;
      case 0x034: return 0xFFu;
      default: return 0x0F07FFFFu;
    }
  }

  static uint32_t lanes_of(uint32_t strobe) {
    uint32_t lanes = 0;
    for (int lane = 0; lane < 4; ++lane)
      if ((strobe >> lane) & 1) lanes |= 0xFFu << (8 * lane);
    return lanes;
  }

  enum WriteOutcome : int { WRITE_TAKEN, WRITE_REFUSED };

  // Outcome of a write merged onto the value base, with the reason of a
  // refusal. A read-only register or counter takes a write and ignores it.
  WriteOutcome write_outcome(uint64_t first, uint32_t address, uint32_t data, uint32_t strobe, uint32_t base,
                             uint32_t& merged, std::string& why) const {
    uint32_t lanes = lanes_of(strobe);
    bool enabled_now = enable_slot != kNever && first >= enable_slot * kPhases;
    why.clear();
    if (address == 0x004) {
      if ((lanes & 1) && !(data & 1) && enabled_now) why = "CTRL.enable cleared while set";
      return why.empty() ? WRITE_TAKEN : WRITE_REFUSED;
    }
    if (address == 0x02C) return WRITE_TAKEN;
    if (!mapped(address)) {
      why = "unmapped address";
      return WRITE_REFUSED;
    }
    if (!start_value.count(address)) return WRITE_TAKEN;
    merged = ((base & ~lanes) | (data & lanes)) & field_mask(address);
    bool fixed = address == 0x00C || address == 0x018 || address == 0x01C || address == 0x020;
    if (fixed && enabled_now) {
      why = "written while CTRL.enable is set";
    } else {
      uint32_t value = merged;
      switch (address) {
        case 0x00C: if (value < 4 || value > 48) why = "GRANT_DELAY out of 4 to 48"; break;
        case 0x010: if (value == 0) why = "FLUSH_TIMEOUT 0"; break;
        case 0x014: if ((value & 0xFF) == 0 || (value >> 8) == 0) why = "BUCKET rate or depth 0"; break;
        case 0x020:
          if (value == 0 || value > static_cast<uint32_t>(s.pages)) why = "DRAM_PAGES out of 1 to the build's pages";
          break;
        case 0x028: if (value == 0) why = "LOCK_LOSS 0"; break;
        case 0x050:
        case 0x054:
        case 0x058:
        case 0x05C: if (((value >> 24) & 0xF) > 8) why = "alpha code above 8"; break;
        default: break;
      }
    }
    return why.empty() ? WRITE_TAKEN : WRITE_REFUSED;
  }

  // Records a write that may take effect from first on, up to last (kNever
  // while its access goes on)
  int record_write(uint64_t first, uint64_t last, uint32_t address, uint32_t merged) {
    written[address] = merged;
    changes[address].push_back({first, last, merged, ~size_t{0}});
    int index = static_cast<int>(changes[address].size()) - 1;
    if (address == 0x024 || (address >= 0x050 && address <= 0x05C)) admission_changes.push_back({address, size_t(index)});
    return index;
  }

  void add_bucket(uint64_t first, uint64_t last, uint32_t value) {
    bucket.push_back({slot_of(first), slot_of(last), static_cast<int>(value & 0xFF), static_cast<int>(value >> 8)});
  }

  bool open_matches(uint64_t first, uint32_t address) const {
    return open_write.active && open_write.first == first && open_write.address == address;
  }

  void write_start(uint64_t first, uint32_t address, uint32_t data, uint32_t strobe) {
    open_write = OpenWrite();
    open_write.active = true;
    open_write.first = first;
    open_write.address = address;
    if (address == 0x02C) {
      irq_clears.push_back({first, kNever, data & lanes_of(strobe) & 7u});
      open_write.clear = static_cast<int>(irq_clears.size()) - 1;
      return;
    }
    uint32_t merged = 0;
    std::string why;
    uint32_t base = written.count(address) ? written[address] : 0;
    if (write_outcome(first, address, data, strobe, base, merged, why) != WRITE_TAKEN) return;
    if (!start_value.count(address)) return;
    open_write.before = base;
    open_write.change = record_write(first, kNever, address, merged);
  }

  // A write that completed without pslverr
  void register_write(uint64_t first, uint64_t last, uint32_t address, uint32_t data, uint32_t strobe) {
    if (open_matches(first, address)) {
      open_write.active = false;
      if (open_write.clear >= 0) {
        irq_clears[open_write.clear].last = last;
        return;
      }
      if (open_write.change >= 0) {
        Change& change = changes[address][open_write.change];
        change.last = std::min(change.last, last);
        if (change.first > change.last) dead = true;
        if (address == 0x014) add_bucket(first, last, change.after);
        return;
      }
    }

    uint32_t merged = 0;
    std::string why;
    uint32_t base = written.count(address) ? written[address] : 0;
    WriteOutcome outcome = write_outcome(first, address, data, strobe, base, merged, why);
    if (outcome == WRITE_REFUSED) {
      fail(last, "write of " + hex(data) + " to " + register_name(address) + " taken, pslverr expected (" + why + ")");
      return;
    }
    if (address == 0x02C) {
      irq_clears.push_back({first, last, data & lanes_of(strobe) & 7u});
      return;
    }
    if (address == 0x004 && (strobe & 1) && (data & 1) && ctrl_first == kNever) {
      ctrl_first = first;
      ctrl_last = last;
    }
    if (outcome != WRITE_TAKEN || !start_value.count(address)) return;
    record_write(first, last, address, merged);
    if (address == 0x014) add_bucket(first, last, merged);
  }

  // A write that completed with pslverr leaves the register as it was. A
  // branch that took it in effect is dropped.
  void register_refused(uint64_t first, uint64_t last, uint32_t address, uint32_t data, uint32_t strobe) {
    bool matched = open_matches(first, address);
    uint32_t base = matched && open_write.change >= 0 ? open_write.before
                                                       : (written.count(address) ? written[address] : 0);
    uint32_t merged = 0;
    std::string why;
    if (write_outcome(first, address, data, strobe, base, merged, why) == WRITE_TAKEN)
      fail(last, "write of " + hex(data) + " to " + register_name(address) + " refused with pslverr, expected to be taken");
    if (!matched) return;
    open_write.active = false;
    if (open_write.clear >= 0) {
      irq_clears[open_write.clear].data = 0;
      return;
    }
    if (open_write.change < 0) return;
    Change& change = changes[address][open_write.change];
    if (change.last != kNever) dead = true;
    change.after = open_write.before;
    change.first = first;
    change.last = first;
    written[address] = open_write.before;
  }
};

// =============================================================================
// Public interface
// =============================================================================

// Inputs go to every branch, results come from the first one.
CardModel::CardModel(const Settings& settings) : impl_(std::make_shared<Impl>(settings)) {}
CardModel::~CardModel() = default;

namespace {

constexpr size_t kBranchesKept = 16;

}  // namespace

// Branches made in the last steps are run up to the cycle of the others.
// A branch with more errors than another is dropped, and errors are passed
// on once every branch has them.
void CardModel::settle_branches() {
  std::vector<std::shared_ptr<Impl>> all = {impl_};
  all.insert(all.end(), others_.begin(), others_.end());
  for (size_t index = 0; index < all.size(); ++index) {
    Impl& branch = *all[index];
    while (!branch.spawned.empty()) {
      std::shared_ptr<Impl> child = branch.spawned.back();
      branch.spawned.pop_back();
      if (all.size() >= kBranchesKept) continue;
      if (impl_->next_cycle > 0) child->advance(impl_->next_cycle - 1);
      if (impl_->finishing && !child->finishing) child->finish();
      all.push_back(child);
    }
  }

  std::vector<std::shared_ptr<Impl>> alive;
  for (const auto& branch : all)
    if (!branch->dead) alive.push_back(branch);
  if (!alive.empty()) all = alive;

  size_t fewest = all.front()->errors.size();
  for (const auto& branch : all) fewest = std::min(fewest, branch->errors.size());
  std::vector<std::shared_ptr<Impl>> kept;
  for (const auto& branch : all)
    if (branch->errors.size() == fewest) kept.push_back(branch);
  impl_ = kept.front();
  others_.assign(kept.begin() + 1, kept.end());
  for (size_t index = errors_.size(); index < fewest; ++index) errors_.push_back(impl_->errors[index]);
}

const Settings& CardModel::settings() const { return impl_->s; }

void CardModel::enable(uint64_t slot) {
  each([&](Impl& branch) { branch.enable_slot = slot; });
}

uint64_t CardModel::ready_cycle() const { return impl_->ready_at(); }

void CardModel::set_ready_cycle(uint64_t cycle) {
  each([&](Impl& branch) {
    branch.ready = cycle;
    branch.ready_given = true;
  });
}

void CardModel::grant(uint64_t slot, bool valid, uint64_t word) {
  each([&](Impl& branch) { branch.grant_in[slot] = {valid, word}; });
}

void CardModel::egress(uint64_t slot, const std::array<int, 4>& freed, unsigned empty, bool xoff) {
  each([&](Impl& branch) { branch.egress_in[slot] = {freed, empty, xoff}; });
}

int CardModel::packet(const Packet& packet) {
  Impl::PacketRec record;
  record.packet = packet;
  each([&](Impl& branch) { branch.packets.push_back(record); });
  return static_cast<int>(impl_->packets.size()) - 1;
}

// Cell bytes are shared by the branches and never changed in place.
void CardModel::write(uint64_t cycle, uint64_t address, const uint8_t* bytes) {
  Impl::WriteRec write;
  write.cycle = cycle;
  write.address = address;
  write.bytes = std::make_shared<Cell>();
  std::memcpy(write.bytes->data(), bytes, kCellBytes);
  each([&](Impl& branch) { branch.writes.push_back(write); });
}

void CardModel::write_response(uint64_t cycle, bool err) {
  each([&](Impl& branch) { branch.responses.push_back({cycle, err}); });
}

void CardModel::read_issue(uint64_t cycle, uint64_t address) {
  each([&](Impl& branch) { branch.issues.push_back({cycle, address}); });
}

void CardModel::read_landed(uint64_t cycle, bool err, const uint8_t* bytes) {
  Impl::ReadRec read;
  read.err = err;
  read.bytes = std::make_shared<Cell>();
  std::memcpy(read.bytes->data(), bytes, kCellBytes);
  each([&](Impl& branch) { branch.landings.push_back({cycle, read}); });
}

void CardModel::observe_ingress(uint64_t slot, bool valid, uint64_t word) {
  each([&](Impl& branch) {
    if (branch.next_cycle > slot * kPhases) branch.check_ingress(slot, valid, word);
    else branch.ingress_seen[slot] = {valid, word};
  });
  settle_branches();
}

void CardModel::observe_cell(uint64_t slot, int sub, bool valid, const uint8_t* bytes) {
  Cell cell{};
  if (valid) std::memcpy(cell.data(), bytes, kCellBytes);
  each([&](Impl& branch) {
    if (branch.next_cycle > slot * kPhases) branch.check_cell(slot, sub, valid, cell.data());
    else branch.cells_seen[{slot, sub}] = {valid, cell};
  });
  settle_branches();
}

void CardModel::observe_register(uint64_t first_cycle, uint64_t last_cycle, uint32_t address,
                                 uint32_t value) {
  each([&](Impl& branch) { branch.register_reads.push_back({first_cycle, last_cycle, address, value}); });
}

void CardModel::observe_write_start(uint64_t first_cycle, uint32_t address, uint32_t data, uint32_t strobe) {
  each([&](Impl& branch) { branch.write_start(first_cycle, address, data, strobe); });
}

void CardModel::observe_write(uint64_t first_cycle, uint64_t last_cycle, uint32_t address, uint32_t data,
                              uint32_t strobe) {
  each([&](Impl& branch) { branch.register_write(first_cycle, last_cycle, address, data, strobe); });
  settle_branches();
}

void CardModel::observe_write_refused(uint64_t first_cycle, uint64_t last_cycle, uint32_t address, uint32_t data,
                                      uint32_t strobe) {
  each([&](Impl& branch) { branch.register_refused(first_cycle, last_cycle, address, data, strobe); });
  settle_branches();
}

void CardModel::advance(uint64_t cycle) {
  each([&](Impl& branch) { branch.advance(cycle); });
  settle_branches();
}

uint64_t CardModel::processed_cycle() const { return impl_->next_cycle; }

void CardModel::finish() {
  each([](Impl& branch) { branch.finish(); });
  settle_branches();
}

const std::vector<std::string>& CardModel::errors() const { return errors_; }
int CardModel::checks() const { return impl_->checks; }
int CardModel::branches() const { return 1 + static_cast<int>(others_.size()); }

Verdict CardModel::verdict(int packet_id) const {
  if (packet_id < 0 || packet_id >= static_cast<int>(impl_->packets.size())) return VERDICT_PENDING;
  return impl_->packets[packet_id].verdict;
}

int CardModel::packets() const { return static_cast<int>(impl_->packets.size()); }

bool CardModel::output(uint64_t slot, SlotOutput& result) const {
  if (impl_->next_cycle < slot * kPhases) return false;
  result = impl_->output_of(slot);
  return true;
}

uint32_t CardModel::counter(Counter counter) const { return impl_->count[counter]; }

uint32_t CardModel::class_counter(int tclass, ClassCounter counter) const {
  if (tclass < 0 || tclass > 3 || counter < 0 || counter >= CLASS_COUNTERS) return 0;
  return impl_->class_count[tclass][counter];
}

ReadPrediction CardModel::predict_read(uint64_t first_cycle, uint64_t last_cycle, uint32_t address) const {
  return impl_->predict(first_cycle, last_cycle, address);
}

uint32_t CardModel::register_value(uint32_t address) const {
  const Impl& impl = *impl_;
  if (address == 0x000) return impl.build_id();
  if (address == 0x004) return impl.enable_slot != kNever ? 1u : 0u;
  auto value = impl.written.find(address);
  return value == impl.written.end() ? 0u : value->second;
}

uint32_t CardModel::status() const {
  const Impl& impl = *impl_;
  uint64_t cycle = impl.next_cycle == 0 ? 0 : impl.next_cycle - 1;
  bool ready = impl.enabled(slot_of(cycle)) && cycle >= impl.ready_at();
  bool building = impl.enabled(slot_of(cycle)) && !ready;
  uint32_t value = (ready ? 1u : 0u) | (building ? 2u : 0u);
  value |= impl.locked ? 4u : 0u;
  value |= impl.withheld(slot_of(cycle)) ? 8u : 0u;
  if (ready) value |= static_cast<uint32_t>(free_pages() & 0x7FFF) << 16;
  return value;
}

uint32_t CardModel::irq_status() const { return impl_->irq; }
void CardModel::clear_irq(uint32_t bits) {
  each([&](Impl& branch) { branch.irq &= ~bits; });
}

VoqState CardModel::voq(int voq) const {
  const Impl& impl = *impl_;
  VoqState state;
  if (voq < 0 || voq >= kVoqSpace) return state;
  const Impl::PackVoq& pack = impl.pack_voq[voq];
  const Impl::SlotVoq& slot = impl.slot_voq[voq];
  uint64_t frontier = impl.packet_next < impl.packets.size()
                          ? slot_of(impl.packets[impl.packet_next].packet.start_cycle)
                          : slot_of(impl.next_cycle);
  state.claim = static_cast<int>(pack.opened - impl.departed_by(voq, frontier));
  state.occupancy = slot.occupancy;
  state.pending = slot.pending;
  state.fetched = slot.fetched;
  state.pages = slot.pages;
  state.next_seq = pack.next_seq;
  state.expect_seq = slot.expect_seq;
  state.open = pack.open;
  state.fill = pack.fill;
  return state;
}

int CardModel::free_pages() const {
  return static_cast<int>(impl_->s.dram_pages - impl_->pages_taken +
                          static_cast<long>(impl_->page_returns.size()));
}

bool CardModel::locked() const { return impl_->locked; }

bool CardModel::withholding() const {
  uint64_t cycle = impl_->next_cycle == 0 ? 0 : impl_->next_cycle - 1;
  return impl_->withheld(slot_of(cycle));
}

int CardModel::records_queued() const { return static_cast<int>(impl_->records.size()); }

int CardModel::cells_unwritten() const {
  int total = 0;
  for (const auto& state : impl_->pack_voq) total += static_cast<int>(state.closed.size());
  return total;
}

}  // namespace itm
