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
      "CNT_DRAM_WRITE_ERR", "CNT_DRAM_READ_ERR"};
  return counter >= 0 && counter < CNT_COUNT ? names[counter] : "?";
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

  struct Event { uint64_t earliest; uint64_t latest; };

  struct RegisterRead { uint64_t first; uint64_t last; uint32_t address; uint32_t value; };

  // signed change of a per-VOQ count within a window of cycles
  struct Delta { uint64_t earliest; uint64_t latest; int amount; };

  // BUCKET as written, taking effect in slots first to last
  struct BucketSetting { uint64_t first; uint64_t last; int rate; int depth; };

  struct RegisterWrite { uint64_t first; uint64_t last; uint32_t data; };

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
    uint64_t open_cycle = 0;
    uint64_t end_cycle = 0;                     // end beat of its last packet
  };

  struct PackVoq {
    bool open = false;
    bool stale = false;                         // open past the flush bound, reported
    int fill = 0;
    Cell cell{};
    uint64_t open_cycle = 0;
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

  // register writes and per-VOQ count changes for the reads
  std::vector<RegisterWrite> irq_clears;
  std::vector<RegisterWrite> voq_selects;
  std::vector<std::vector<Delta>> claim_delta;
  std::vector<std::vector<Delta>> occupancy_delta;
  std::vector<std::vector<Delta>> page_delta;

  // counters and their event windows
  uint32_t count[CNT_COUNT] = {};
  std::vector<Event> count_events[CNT_COUNT];

  explicit Impl(const Settings& settings) : s(settings) {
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

  void raise(int bit, uint64_t cycle) {
    irq |= 1u << bit;
    irq_cycles[bit].push_back(cycle);
  }

  bool enabled(uint64_t slot) const { return enable_slot != kNever && slot >= enable_slot; }

  bool withheld(uint64_t slot) const {
    return withhold_first != kNever && slot >= withhold_first && slot <= withhold_last;
  }

  uint64_t ready_at() const {
    if (ready_given) return ready;
    if (enable_slot == kNever) return kNever;
    return enable_slot * kPhases + s.dram_pages + 8;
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
      case 0: receive(slot); check_outputs(slot); break;
      case 2: count_pending(slot); break;
      case 3: depart(slot, 0, cycle); break;
      case 4: depart(slot, 1, cycle); break;
      case 5: announce(slot, cycle); break;
      case 6: sample_egress(slot); break;
      default: break;
    }
  }

  // ---- receipt, lock and delay line ----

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
      if (!grant.valid) {
        bump(CNT_GRANT_MISSING, cycle, cycle);
      } else if (!lps::crc_ok(grant.word)) {
        bump(CNT_GRANT_CRC, cycle, cycle);
      } else if (withheld(slot)) {
        // refused, position missed
      } else if (word.marker) {
        row.accepted = true;
        locked = true;
        ever_locked = true;
        lock_slot = slot;
        receive_count = word.seq;
      } else if (!locked || word.seq == receive_count) {
        row.accepted = true;
      } else {
        sequence_error = true;
        bump(CNT_GRANT_SEQ, cycle, cycle);
      }
      row.word = word;
      row.marker = row.accepted && word.marker;
    }

    // lock loss
    if (row.accepted) error_run = 0;
    if (sequence_error && ++error_run >= s.lock_loss) {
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
  Verdict admit(const Packet& packet, bool late_view) {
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
    int tclass = packet.tclass;
    bool good = free - pages >= s.adm_reserve && claim + cells <= long(s.cap[tclass]) &&
                claim + cells <= (free << s.alpha[tclass]);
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
        Verdict early = admit(packet, false);
        Verdict late = admit(packet, true);
        if (early == late) {
          record.verdict = early;
        } else {
          int found = admitted_by_writes(voq, packet);
          if (found < 0) return;
          record.verdict = found ? VERDICT_ADMIT : VERDICT_DROP_ADMISSION;
        }
        uint64_t start = packet.start_cycle;
        uint64_t decided = start + kDecideCycles;
        switch (record.verdict) {
          case VERDICT_ADMIT:
            bump_at(CNT_PKT_ACCEPTED, start, decided);
            claim_delta[voq].push_back({start, decided, ceil_div(packet.length, kSegDataMax)});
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

  void open_cell(int voq, uint64_t earliest, uint64_t latest) {
    PackVoq& state = pack_voq[voq];
    state.open = true;
    state.stale = false;
    state.fill = 0;
    state.cell.fill(0);
    state.open_cycle = earliest;
    if (state.opened % kPageCells == 0) {
      ++pages_taken;
      take_events.push_back({earliest, latest});
      page_delta[voq].push_back({earliest, latest + kCountSlack, 1});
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
      if (!state.open) open_cell(voq, packet.start_cycle, packet.end_cycle);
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
    if (unused) claim_delta[voq].push_back({packet.end_cycle, packet.end_cycle + kCountSlack, -unused});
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
  // their write and rates change at the last slot of their write, so a
  // close in flight can leave the real bucket one lower than this count.
  std::vector<int> tokens_low() const {
    uint64_t last = slot_of(next_cycle) + 1;
    std::vector<int> taken(last + 1, 0);
    for (const EarlyClose& close : early_closes)
      if (slot_of(close.written) <= last) ++taken[slot_of(close.written)];
    std::vector<int> held(last + 1, 0);
    int tokens = 0;
    int timer = 0;
    size_t setting = 0;
    for (uint64_t slot = 0; slot <= last; ++slot) {
      while (setting + 1 < bucket.size() && bucket[setting + 1].last <= slot) {
        ++setting;
        tokens = std::min(tokens, bucket[setting].depth);
        timer = 0;
      }
      if (++timer >= bucket[setting].rate) {
        timer = 0;
        tokens = std::min(tokens + 1, bucket[setting].depth);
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
      bool swept = slot_of(check->write_cycle) >= slot_of(check->open_cycle) + s.flush_timeout;
      expect(at_end || swept, check->write_cycle,
             "cell " + std::to_string(check->index) + " of VOQ " + std::to_string(check->voq) +
                 " closed early with older cells held and before its flush timeout");
      check = early_checks.erase(check);
    }
  }

  // A cell open past its flush timeout is queued within 32 slots and then
  // waits for a token, behind at most every other VOQ.
  void check_flush() {
    int rate = 0;
    for (const BucketSetting& setting : bucket) rate = std::max(rate, setting.rate);
    uint64_t bound = uint64_t(s.flush_timeout) + 32 + uint64_t(rate) * (voqs + 1) + kFlushSlack;
    uint64_t now = slot_of(next_cycle);
    for (int voq = 0; voq < voqs; ++voq) {
      PackVoq& state = pack_voq[voq];
      if (!state.open || state.stale || !state.writes.empty()) continue;
      if (now <= slot_of(state.open_cycle) + bound) continue;
      state.stale = true;
      fail(next_cycle, "cell " + std::to_string(state.opened - 1) + " of VOQ " + std::to_string(voq) +
                                    " still open " + std::to_string(now - slot_of(state.open_cycle)) +
                                    " slots after it opened");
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
  bool settled(const RegisterRead& read) const {
    if (finishing) return true;
    if (next_cycle <= read.last + kSettleCycles) return false;
    uint64_t horizon = read.last + kDecideCycles + kCountSlack;
    if (packets.empty() || packets.back().packet.start_cycle <= horizon) return false;
    if (packet_next < packets.size() && packets[packet_next].packet.start_cycle <= horizon) return false;
    return true;
  }

  // Reads settle in the order they were given, apart from the close
  // counters, which are held until finish().
  void check_registers() {
    while (!register_reads.empty()) {
      const RegisterRead& read = register_reads.front();
      bool closes = read.address == counter_address(CNT_CELL_CLOSED) ||
                    read.address == counter_address(CNT_EARLY_CLOSE);
      if (closes && !finishing) {
        final_reads.push_back(read);
      } else {
        if (!settled(read)) return;
        check_register(read);
      }
      register_reads.pop_front();
    }
    if (!finishing) return;
    for (const RegisterRead& read : final_reads) check_register(read);
    final_reads.clear();
  }

  // Range of a count made of signed changes, each seen or not within the
  // access
  std::pair<long, long> delta_range(const std::vector<Delta>& deltas, uint64_t first, uint64_t last) const {
    long low = 0;
    long high = 0;
    for (const Delta& delta : deltas) {
      if (delta.latest < first) {
        low += delta.amount;
        high += delta.amount;
      } else if (delta.earliest <= last) {
        (delta.amount < 0 ? low : high) += delta.amount;
      }
    }
    return {low, high};
  }

  // VOQ_SEL as written before the access, -1 when a write overlaps it
  int selected_voq(uint64_t first) const {
    int voq = 0;
    for (const RegisterWrite& write : voq_selects) {
      if (write.last <= first) voq = static_cast<int>(write.data & 0xFF);
      else if (write.first <= first) return -1;
    }
    return voq;
  }

  void check_voq_read(const RegisterRead& read) {
    int voq = selected_voq(read.first);
    if (voq < 0) return;
    const char* name = read.address == 0x038 ? "VOQ_OCC" : read.address == 0x03C ? "VOQ_CELLS" : "VOQ_PAGES";
    if (voq / 4 >= s.outputs) {
      expect(read.value == 0, read.last, std::string(name) + " of VOQ " + std::to_string(voq) + " read " +
                                             std::to_string(read.value) + ", expected 0");
      return;
    }
    const std::vector<Delta>& deltas = read.address == 0x038   ? occupancy_delta[voq]
                                       : read.address == 0x03C ? claim_delta[voq]
                                                               : page_delta[voq];
    std::pair<long, long> range = delta_range(deltas, read.first, read.last);
    long value = static_cast<long>(read.value);
    expect(value >= range.first && value <= range.second, read.last,
           std::string(name) + " of VOQ " + std::to_string(voq) + " read " + std::to_string(value) + ", expected " +
               std::to_string(range.first) + (range.second > range.first ? " to " + std::to_string(range.second) : ""));
  }

  // IRQ_STATUS bit: set when an event came before the access and after the
  // last clear, clear when no event came after a clear that preceded it
  void check_irq_read(const RegisterRead& read) {
    uint64_t first = read.first > kCountSlack ? read.first - kCountSlack : 0;
    uint64_t last = read.last + kCountSlack;
    for (int bit = 0; bit < 3; ++bit) {
      bool seen = (read.value >> bit) & 1;
      uint64_t cleared_by = 0;                  // cycle after which a clear surely took effect
      uint64_t cleared_from = 0;                // earliest cycle a clear may have taken effect
      bool any_clear = false;
      for (const RegisterWrite& clear : irq_clears) {
        if (!((clear.data >> bit) & 1) || clear.first > read.last) continue;
        any_clear = true;
        cleared_by = std::max(cleared_by, clear.last);
        cleared_from = std::max(cleared_from, clear.first);
      }
      bool must = false;
      bool may = false;
      for (uint64_t event : irq_cycles[bit]) {
        if (event > last) break;
        may |= !any_clear || event + kCountSlack >= cleared_from;
        must |= event < first && (!any_clear || event > cleared_by + kCountSlack);
      }
      if (seen) expect(may, read.last, "IRQ_STATUS bit " + std::to_string(bit) + " set with no event");
      else expect(!must, read.last, "IRQ_STATUS bit " + std::to_string(bit) + " clear after its event");
    }
  }

  void check_register(const RegisterRead& read) {
    uint64_t first = read.first > kCountSlack ? read.first - kCountSlack : 0;
    uint64_t last = read.last + kCountSlack;
    if (read.address >= 0x100 && read.address < counter_address(CNT_COUNT) && read.address % 4 == 0) {
      Counter counter = static_cast<Counter>((read.address - 0x100) / 4);
      uint64_t low = 0;
      uint64_t high = 0;
      uint64_t missed = 0;                      // earliest cycle of the last event surely counted
      for (const Event& event : count_events[counter]) {
        if (event.latest < read.first) {
          ++low;
          if (low == uint64_t(read.value) + 1) missed = event.earliest;
        }
        if (event.earliest <= read.last) ++high;
      }
      uint32_t offset = read.value - static_cast<uint32_t>(low);
      expect(offset <= high - low, read.last,
             std::string(counter_name(counter)) + " read " + std::to_string(read.value) + ", expected " +
                 std::to_string(low) + (high > low ? " to " + std::to_string(high) : "") +
                 (read.value < low ? ", event " + std::to_string(read.value + 1) + " from cycle " +
                                         std::to_string(missed) + " not counted"
                                   : ""));
      return;
    }
    if (read.address == 0x038 || read.address == 0x03C || read.address == 0x040) {
      check_voq_read(read);
      return;
    }
    if (read.address == 0x02C) {
      check_irq_read(read);
      return;
    }
    if (read.address != 0x008) return;

    uint32_t value = read.value;
    uint64_t ready_cycle = ready_at();
    bool ready_low = first < ready_cycle;
    bool ready_high = last >= ready_cycle;
    bool ready = value & 1;
    expect(ready ? ready_high : ready_low, read.last, "STATUS.ready " + std::to_string(ready));
    bool building_bit = (value >> 1) & 1;
    bool building_possible = enable_slot != kNever && last >= enable_slot * kPhases && first < ready_cycle;
    bool idle_possible = enable_slot == kNever || first < enable_slot * kPhases || last >= ready_cycle;
    expect(building_bit ? building_possible : idle_possible, read.last,
           "STATUS.building " + std::to_string(building_bit));
    for (int bit = 0; bit < 2; ++bit) {
      bool seen = (value >> (2 + bit)) & 1;
      bool possible = false;
      for (uint64_t slot = slot_of(first); slot <= slot_of(last); ++slot) {
        uint8_t flags = slot < link_flags.size() ? link_flags[slot] : (link_flags.empty() ? 0 : link_flags.back());
        if (((flags >> bit) & 1) == seen) possible = true;
      }
      expect(possible, read.last, std::string(bit == 0 ? "STATUS.locked " : "STATUS.withholding ") +
                                      std::to_string(seen));
    }

    // free pages read 0 until the walk is done
    long free = (value >> 16) & 0x7FFF;
    if (ready_low && free == 0) {
      ++checks;
      return;
    }
    long free_low = s.dram_pages;
    long free_high = s.dram_pages;
    for (const Event& event : take_events) {
      if (event.earliest <= last) --free_low;
      if (event.latest + kCountSlack < first) --free_high;
    }
    for (uint64_t slot : page_returns) {
      if ((slot + 1) * kPhases < first) ++free_low;
      if (slot * kPhases <= last) ++free_high;
    }
    if (!ready_high) free_low = free_high = 0;
    expect(free >= free_low && free <= free_high, read.last,
           "STATUS.free_pages " + std::to_string(free) + ", expected " + std::to_string(free_low) +
               (free_high > free_low ? " to " + std::to_string(free_high) : ""));
  }

  void register_write(uint64_t first, uint64_t last, uint32_t address, uint32_t data) {
    if (address == 0x014) {
      int rate = data & 0xFF;
      int depth = (data >> 8) & 0xFF;
      if (rate < 1 || depth < 1) return;
      bucket.push_back({slot_of(first), slot_of(last), rate, depth});
    } else if (address == 0x02C) {
      irq_clears.push_back({first, last, data & 7u});
    } else if (address == 0x034) {
      voq_selects.push_back({first, last, data});
    }
  }
};

// =============================================================================
// Public interface
// =============================================================================

CardModel::CardModel(const Settings& settings) : impl_(new Impl(settings)) {}
CardModel::~CardModel() = default;

const Settings& CardModel::settings() const { return impl_->s; }

void CardModel::enable(uint64_t slot) { impl_->enable_slot = slot; }
uint64_t CardModel::ready_cycle() const { return impl_->ready_at(); }

void CardModel::set_ready_cycle(uint64_t cycle) {
  impl_->ready = cycle;
  impl_->ready_given = true;
}

void CardModel::grant(uint64_t slot, bool valid, uint64_t word) { impl_->grant_in[slot] = {valid, word}; }

void CardModel::egress(uint64_t slot, const std::array<int, 4>& freed, unsigned empty, bool xoff) {
  impl_->egress_in[slot] = {freed, empty, xoff};
}

int CardModel::packet(const Packet& packet) {
  Impl::PacketRec record;
  record.packet = packet;
  impl_->packets.push_back(record);
  return static_cast<int>(impl_->packets.size()) - 1;
}

void CardModel::write(uint64_t cycle, uint64_t address, const uint8_t* bytes) {
  Impl::WriteRec write;
  write.cycle = cycle;
  write.address = address;
  write.bytes = std::make_shared<Cell>();
  std::memcpy(write.bytes->data(), bytes, kCellBytes);
  impl_->writes.push_back(write);
}

void CardModel::write_response(uint64_t cycle, bool err) { impl_->responses.push_back({cycle, err}); }
void CardModel::read_issue(uint64_t cycle, uint64_t address) { impl_->issues.push_back({cycle, address}); }

void CardModel::read_landed(uint64_t cycle, bool err, const uint8_t* bytes) {
  Impl::ReadRec read;
  read.err = err;
  read.bytes = std::make_shared<Cell>();
  std::memcpy(read.bytes->data(), bytes, kCellBytes);
  impl_->landings.push_back({cycle, read});
}

void CardModel::observe_ingress(uint64_t slot, bool valid, uint64_t word) {
  if (impl_->next_cycle > slot * kPhases) impl_->check_ingress(slot, valid, word);
  else impl_->ingress_seen[slot] = {valid, word};
}

void CardModel::observe_cell(uint64_t slot, int sub, bool valid, const uint8_t* bytes) {
  Cell cell{};
  if (valid) std::memcpy(cell.data(), bytes, kCellBytes);
  if (impl_->next_cycle > slot * kPhases) impl_->check_cell(slot, sub, valid, cell.data());
  else impl_->cells_seen[{slot, sub}] = {valid, cell};
}

void CardModel::observe_register(uint64_t first_cycle, uint64_t last_cycle, uint32_t address,
                                 uint32_t value) {
  impl_->register_reads.push_back({first_cycle, last_cycle, address, value});
}

void CardModel::observe_write(uint64_t first_cycle, uint64_t last_cycle, uint32_t address, uint32_t data) {
  impl_->register_write(first_cycle, last_cycle, address, data);
}

void CardModel::advance(uint64_t cycle) { impl_->advance(cycle); }
uint64_t CardModel::processed_cycle() const { return impl_->next_cycle; }
void CardModel::finish() { impl_->finish(); }

const std::vector<std::string>& CardModel::errors() const { return impl_->errors; }
int CardModel::checks() const { return impl_->checks; }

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
void CardModel::clear_irq(uint32_t bits) { impl_->irq &= ~bits; }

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
