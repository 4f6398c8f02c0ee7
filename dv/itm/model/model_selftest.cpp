// =============================================================================
// model_selftest.cpp : self-test of the ingress card model
// =============================================================================
#include "itm_model.h"

#include "lps_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

using namespace itm;

namespace {

// =============================================================================
// Checks
// =============================================================================

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::fprintf(stderr, "FAIL %s\n", name.c_str());
  }
}

void check_clean(const CardModel& model, const std::string& name) {
  for (const std::string& error : model.errors()) std::fprintf(stderr, "  %s: %s\n", name.c_str(), error.c_str());
  check(model.errors().empty(), name + " without model errors");
}

bool has_error(const CardModel& model, const std::string& text) {
  for (const std::string& error : model.errors())
    if (error.find(text) != std::string::npos) return true;
  return false;
}

// =============================================================================
// Hand-built cells
// =============================================================================

// Packet bytes numbered from a seed, so that every packet is told apart
std::vector<uint8_t> bytes_of(int length, int seed) {
  std::vector<uint8_t> bytes(length);
  for (int index = 0; index < length; ++index) bytes[index] = static_cast<uint8_t>(seed * 37 + index);
  return bytes;
}

struct Segment {
  int offset;                                   // payload byte of its header
  int pkt_len;
  bool aborted, last, first;
  const std::vector<uint8_t>* data;
  int from;                                     // first packet byte held
  int length;
};

// The header is written here field by field from the bit table, apart from
// the shared control word CRC routine.
Cell build_cell(int source, int out_port, int tclass, int seq, int used,
                const std::vector<Segment>& segments, bool null_flag = false) {
  Cell cell{};
  uint64_t low = (uint64_t(null_flag) << 54) | (uint64_t(source) << 48) | (uint64_t(out_port) << 42) |
                 (uint64_t(tclass) << 40) | (uint64_t(seq) << 24) | (uint64_t(used) << 16);
  for (int index = 0; index < 8; ++index) cell[index] = static_cast<uint8_t>(low >> (8 * index));
  uint8_t ordered[14];
  for (int index = 0; index < 14; ++index) ordered[index] = cell[15 - index];
  uint16_t crc = lps::crc16_bytes(ordered, 14);
  cell[0] = static_cast<uint8_t>(crc);
  cell[1] = static_cast<uint8_t>(crc >> 8);

  for (const Segment& segment : segments) {
    uint32_t value = (uint32_t(segment.pkt_len) << 16) | (uint32_t(segment.aborted) << 10) |
                     (uint32_t(segment.last) << 9) | (uint32_t(segment.first) << 8) |
                     uint32_t(segment.length);
    uint8_t* at = cell.data() + 16 + segment.offset;
    for (int index = 0; index < 4; ++index) at[index] = static_cast<uint8_t>(value >> (8 * index));
    for (int index = 0; index < segment.length; ++index) at[4 + index] = (*segment.data)[segment.from + index];
  }
  return cell;
}

// One full cell of a packet that fills it, 236 bytes from the given byte
Cell full_cell(int out_port, int tclass, int seq, const std::vector<uint8_t>& data, int from,
               bool first, bool last) {
  int length = 236;
  return build_cell(0, out_port, tclass, seq, 240,
                    {{0, first ? static_cast<int>(data.size()) : 0, false, last, first, &data, from, length}});
}

// =============================================================================
// Bench
// =============================================================================

// Feeds idle grant and egress inputs for every slot up to the given one and
// advances the model through it.
struct Bench {
  CardModel model;
  uint64_t fed = 0;                             // next slot without inputs
  std::vector<std::pair<uint64_t, uint64_t>> grants;  // slot, word
  std::array<int, 4> freed = {0, 0, 0, 0};
  unsigned empty = 0;
  bool xoff = false;

  explicit Bench(const Settings& settings) : model(settings) {}

  void grant_at(uint64_t slot, uint64_t word) { grants.push_back({slot, word}); }

  void feed(uint64_t slot) {
    for (; fed <= slot; ++fed) {
      bool valid = false;
      uint64_t word = 0;
      for (const auto& grant : grants) {
        if (grant.first != fed) continue;
        valid = true;
        word = grant.second;
      }
      model.grant(fed, valid, word);
      model.egress(fed, freed, empty, xoff);
    }
  }

  void run_to(uint64_t cycle) {
    feed(slot_of(cycle) + 1);
    model.advance(cycle);
  }

  SlotOutput out(uint64_t slot) {
    SlotOutput result;
    run_to(slot * kPhases);
    check(model.output(slot, result), "output of slot " + std::to_string(slot) + " available");
    return result;
  }
};

uint64_t grant_word(int seq, bool marker, int a_voq = -1, int b_voq = -1) {
  lps::GrantWord word;
  word.seq = seq & 0xFF;
  word.marker = marker;
  if (a_voq >= 0) word.a = {true, a_voq / 4, a_voq % 4};
  if (b_voq >= 0) word.b = {true, b_voq / 4, b_voq % 4};
  return word.pack();
}

Packet make_packet(uint64_t start, int out_port, int tclass, const std::vector<uint8_t>& bytes,
                   int length = -1, bool err = false) {
  Packet packet;
  packet.start_cycle = start;
  packet.end_cycle = start + (bytes.size() + 63) / 64 - 1;
  packet.out_port = out_port;
  packet.tclass = tclass;
  packet.length = length < 0 ? static_cast<int>(bytes.size()) : length;
  packet.bytes = bytes;
  packet.err = err;
  return packet;
}

// =============================================================================
// Formats
// =============================================================================

void test_formats() {
  Cell null = null_cell(5, 3, 2);
  Cell hand = build_cell(5, 3, 2, 0, 0, {}, true);
  check(null == hand, "null cell header from the field table");
  check(header_crc_ok(null.data()), "null cell CRC");
  check(iq_settings().outputs == 64 && cioq2_settings().grants == 2 && cioq8_settings().pages == 64,
        "build settings");

  CellHeader header = CellHeader::unpack(hand.data());
  check(header.null_cell && header.source == 5 && header.out_port == 3 && header.tclass == 2,
        "header unpack");

  SegHeader segment;
  segment.pkt_len = 200;
  segment.first = true;
  segment.length = 132;
  check(segment.pack() == ((200u << 16) | (1u << 8) | 132u), "segment header packing");

  // ingress word of the scheduler worked example, marker echo of seq 0x64
  lps::IngressWord word;
  word.seq = 0x64;
  word.status = 1;
  word.marker_echo = true;
  check(word.pack() == 0x6400000004018B4Cull, "ingress word worked example");
}

// =============================================================================
// Worked example of the cell format
// =============================================================================

void test_worked_example() {
  Settings settings = iq8_settings();
  settings.card_port = 9;

  // A bucket of one token never makes the end-beat close a must, so cell 0
  // can stay open as in the example.
  settings.bucket_depth = 1;
  Bench bench(settings);
  bench.model.enable(2);
  uint64_t ready = bench.model.ready_cycle();
  check(ready == 2 * 8 + 64 + 8, "default ready cycle");

  std::vector<uint8_t> first = bytes_of(100, 1);
  std::vector<uint8_t> second = bytes_of(200, 2);
  int one = bench.model.packet(make_packet(200, 3, 1, first));
  int two = bench.model.packet(make_packet(210, 3, 1, second));
  bench.run_to(260);
  check(bench.model.verdict(one) == VERDICT_ADMIT && bench.model.verdict(two) == VERDICT_ADMIT,
        "worked example admitted");

  // cell 0 holds packet 1 and the head of packet 2, cell 1 the rest
  Cell cell0 = build_cell(9, 3, 1, 0, 240,
                          {{0, 100, false, true, true, &first, 0, 100},
                           {104, 200, false, false, true, &second, 0, 132}});
  Cell cell1 = build_cell(9, 3, 1, 1, 72, {{0, 0, false, true, false, &second, 132, 68}});
  uint64_t page = settings.dram_base + 7 * kPageBytes;
  bench.model.write(270, page, cell0.data());
  bench.run_to(300);
  VoqState voq = bench.model.voq(3 * 4 + 1);
  check(voq.open && voq.fill == 72 && voq.claim == 2, "cell 1 open with 72 bytes");

  // cell 1 goes out once the flush timeout has passed since it opened
  uint64_t swept = 210 + 8 * (32 + 8);
  bench.model.write(swept, page + 256, cell1.data());
  bench.run_to(swept + 40);
  bench.model.finish();
  check_clean(bench.model, "worked example");
  check(bench.model.counter(CNT_PKT_ACCEPTED) == 2, "worked example accepted count");
  check(bench.model.counter(CNT_CELL_CLOSED) == 2, "worked example closed count");
  check(bench.model.counter(CNT_EARLY_CLOSE) == 1, "worked example early close count");
  check(bench.model.free_pages() == 63, "worked example takes one page");
  check(bench.model.class_counter(1, CLASS_PKT_ACCEPTED) == 2 && bench.model.class_counter(1, CLASS_BYTE_ACCEPTED) == 300,
        "worked example class 1 counts");
}

// The same two packets checked against cells with faults
void test_cell_faults() {
  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> first = bytes_of(100, 1);
  std::vector<uint8_t> second = bytes_of(200, 2);
  bench.model.packet(make_packet(200, 3, 1, first));
  bench.model.packet(make_packet(210, 3, 1, second));
  Cell cell0 = build_cell(0, 3, 1, 0, 240,
                          {{0, 100, false, true, true, &first, 0, 100},
                           {104, 200, false, false, true, &second, 0, 132}});
  Cell cell1 = build_cell(0, 3, 1, 1, 72, {{0, 0, false, true, false, &second, 132, 68}});
  cell0[100] ^= 1;
  bench.model.write(270, settings.dram_base + 4 * kPageBytes, cell0.data());

  // early close without a token or a timeout, and into the wrong cell slot
  bench.model.write(290, settings.dram_base + 4 * kPageBytes + 512, cell1.data());
  bench.run_to(400);
  bench.model.finish();
  check(has_error(bench.model, "differs from byte 100"), "corrupt payload byte found");
  check(has_error(bench.model, "expected 0x4100"), "wrong cell address found");
  check(has_error(bench.model, "closed early"), "early close with an older cell held found");
}

// Two early closes before the first token can have come in
void test_bucket() {
  Settings settings = iq8_settings();
  settings.bucket_rate = 255;
  settings.flush_timeout = 1;
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> first = bytes_of(100, 10);
  std::vector<uint8_t> second = bytes_of(100, 11);
  bench.model.packet(make_packet(200, 0, 0, first));
  bench.model.packet(make_packet(210, 0, 1, second));
  Cell cell0 = build_cell(0, 0, 0, 0, 104, {{0, 100, false, true, true, &first, 0, 100}});
  Cell cell1 = build_cell(0, 0, 1, 0, 104, {{0, 100, false, true, true, &second, 0, 100}});
  bench.model.write(400, settings.dram_base, cell0.data());
  bench.model.write(410, settings.dram_base + kPageBytes, cell1.data());
  bench.run_to(500);
  bench.model.finish();
  check(bench.model.errors().size() == 1 && has_error(bench.model, "more tokens"),
        "second early close without a token found");
}

// A BUCKET write that lowers the depth cuts the tokens held, so three early
// closes right after it are one too many
void test_bucket_write() {
  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(2);
  bench.model.observe_write(300, 320, 0x014, 0x01FF);
  std::vector<Cell> cells;
  std::vector<std::vector<uint8_t>> data;
  for (int voq = 0; voq < 3; ++voq) data.push_back(bytes_of(100, 20 + voq));
  for (int voq = 0; voq < 3; ++voq) {
    bench.model.packet(make_packet(400 + 10 * voq, 1, voq, data[voq]));
    cells.push_back(build_cell(0, 1, voq, 0, 104, {{0, 100, false, true, true, &data[voq], 0, 100}}));
  }
  for (int voq = 0; voq < 3; ++voq)
    bench.model.write(440 + 10 * voq, settings.dram_base + voq * kPageBytes, cells[voq].data());
  bench.run_to(600);
  bench.model.finish();
  check(bench.model.errors().size() == 1 && has_error(bench.model, "exceeds the bucket"),
        "early closes after a depth cut held to the new depth");
}

// A cell left open at its end beat with tokens in the bucket and no older
// cell, and register reads outside their windows, are reported
void test_required_close_and_reads() {
  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(2);
  bench.model.observe_write(100, 110, 0x034, 4);
  std::vector<uint8_t> first = bytes_of(100, 30);
  std::vector<uint8_t> second = bytes_of(100, 31);
  bench.model.packet(make_packet(200, 1, 0, first));
  bench.model.packet(make_packet(300, 1, 0, second));
  Cell cell = build_cell(0, 1, 0, 0, 208,
                         {{0, 100, false, true, true, &first, 0, 100},
                          {104, 100, false, true, true, &second, 0, 100}});
  bench.model.write(320, settings.dram_base, cell.data());

  bench.model.observe_register(190, 202, counter_address(CNT_PKT_ACCEPTED), 0);
  bench.model.observe_register(206, 220, counter_address(CNT_PKT_ACCEPTED), 0);
  bench.model.observe_register(250, 260, 0x03C, 1);
  bench.model.observe_register(250, 260, 0x040, 2);
  bench.model.observe_register(250, 260, 0x02C, 0);
  bench.model.observe_register(250, 260, 0x02C, 2);
  bench.run_to(400);
  bench.model.finish();
  check(has_error(bench.model, "left open at its end beat"), "required end-beat close found");
  check(has_error(bench.model, "CNT_PKT_ACCEPTED read 0, expected 1"), "accepted count 4 cycles after the start beat");
  check(has_error(bench.model, "VOQ_PAGES of VOQ 4 read 2, expected 1"), "VOQ_PAGES against the model");
  check(has_error(bench.model, "IRQ_STATUS read 0x2, expected {0:0 0x0, 1:1 0x0, 2:2 0x0}"),
        "IRQ_STATUS bit without an event");
  check(bench.model.errors().size() == 4, "no other error in the register reads");
}

// An open cell whose close is not yet known holds the packet path back
void test_close_resolution() {
  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> first = bytes_of(100, 3);
  std::vector<uint8_t> second = bytes_of(100, 4);
  std::vector<uint8_t> other = bytes_of(472, 5);
  bench.model.packet(make_packet(200, 0, 0, first));
  bench.model.packet(make_packet(300, 0, 0, second));
  bench.model.packet(make_packet(310, 1, 0, other));
  bench.run_to(330);
  check(bench.model.verdict(2) == VERDICT_PENDING, "packet behind an open cell waits");

  // the other VOQ's full cells are written first, which proves that the
  // open cell took the second packet
  Cell full0 = full_cell(1, 0, 0, other, 0, true, false);
  Cell full1 = full_cell(1, 0, 1, other, 236, false, true);
  bench.model.write(340, settings.dram_base + 2 * kPageBytes, full0.data());
  bench.model.write(341, settings.dram_base + 2 * kPageBytes + 256, full1.data());
  bench.run_to(350);
  check(bench.model.verdict(2) == VERDICT_ADMIT, "packet settled by a later write");
  VoqState voq = bench.model.voq(0);
  check(voq.open && voq.fill == 208, "second packet packed into the open cell");
  check(bench.model.counter(CNT_CELL_CLOSED) == 2, "full cells of the other VOQ closed");
  check_clean(bench.model, "close resolution");
}

// =============================================================================
// Admission
// =============================================================================

void test_admission() {
  Settings settings = iq8_settings();
  settings.dram_pages = 4;
  settings.adm_reserve = 1;
  settings.alpha = {0, 4, 8, 4};
  settings.cap = {0x7FFFF, 5, 0x7FFFF, 0x7FFFF};
  Bench bench(settings);
  bench.model.enable(2);
  check(bench.model.ready_cycle() == 16 + 4 + 8, "ready after the walk of 4 pages");

  struct Case { uint64_t start; int out, tclass, length; Verdict verdict; const char* why; };
  const Case cases[] = {
      {10, 0, 0, 64, VERDICT_DROP_NOT_READY, "disabled"},
      {20, 0, 0, 64, VERDICT_DROP_NOT_READY, "free list being built"},
      {100, 0, 0, 9216, VERDICT_DROP_ADMISSION, "40 cells above F x 2^0 = 4"},
      {120, 0, 1, 1000, VERDICT_ADMIT, "5 cells, cap 5"},
      {140, 0, 1, 64, VERDICT_DROP_ADMISSION, "cap 5 reached"},
      {160, 1, 2, 9216, VERDICT_DROP_ADMISSION, "F - 3 below the reserve"},
      {180, 1, 2, 3000, VERDICT_ADMIT, "13 cells, one page"},
      {220, 2, 0, 500, VERDICT_DROP_ADMISSION, "3 cells above F x 2^0 = 2"},
      {240, 2, 0, 200, VERDICT_ADMIT, "1 cell, F = 2"},
      {260, 3, 3, 64, VERDICT_DROP_ADMISSION, "F = 1 at the reserve"},
      {280, 8, 0, 64, VERDICT_DROP_META, "output 8"},
      {290, 3, 0, 63, VERDICT_DROP_META, "length 63"},
      {300, 3, 0, 9217, VERDICT_DROP_META, "length 9217"},
  };
  std::vector<int> ids;
  for (const Case& entry : cases) {
    std::vector<uint8_t> bytes = bytes_of(entry.length, entry.out);
    ids.push_back(bench.model.packet(make_packet(entry.start, entry.out, entry.tclass, bytes)));
  }
  bench.run_to(500);
  for (size_t index = 0; index < ids.size(); ++index)
    check(bench.model.verdict(ids[index]) == cases[index].verdict,
          std::string("admission: ") + cases[index].why + ", got " +
              verdict_name(bench.model.verdict(ids[index])));
  check(bench.model.counter(CNT_PKT_ACCEPTED) == 3, "admission accepted count");
  check(bench.model.counter(CNT_DROP_ADMISSION) == 5, "admission drop count");
  check(bench.model.counter(CNT_DROP_META) == 3, "metadata drop count");
  check(bench.model.counter(CNT_DROP_NOT_READY) == 2, "not ready drop count");
  check(bench.model.free_pages() == 1, "three pages taken");
  check(bench.model.voq(1).claim == 5 && bench.model.voq(1 * 4 + 2).claim == 13, "cell claims");
}

// A packet that ends short of its length field is stored as delivered and
// aborted, and one that runs long is cut at its length field
void test_abort() {
  Settings settings = iq8_settings();
  settings.bucket_depth = 1;
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> short_bytes = bytes_of(150, 6);
  std::vector<uint8_t> long_bytes = bytes_of(130, 7);
  bench.model.packet(make_packet(200, 2, 2, short_bytes, 300));
  int second = bench.model.packet(make_packet(210, 2, 2, long_bytes, 80));
  bench.run_to(250);
  VoqState voq = bench.model.voq(2 * 4 + 2);
  check(voq.open && voq.fill == 154, "short packet packed as delivered");
  check(bench.model.verdict(second) == VERDICT_ADMIT, "second packet admitted");

  // 238 bytes used leave fewer than 5 free, so the cell closes without a token
  std::vector<uint8_t> cut(long_bytes.begin(), long_bytes.begin() + 80);
  Cell cell = build_cell(0, 2, 2, 0, 238,
                         {{0, 300, true, true, true, &short_bytes, 0, 150},
                          {154, 80, true, true, true, &cut, 0, 80}});
  bench.model.write(260, settings.dram_base, cell.data());
  bench.run_to(300);
  check(!bench.model.voq(2 * 4 + 2).open, "cell with 2 bytes free closed");
  check(bench.model.counter(CNT_ABORT) == 2, "abort count");
  bench.model.finish();
  check_clean(bench.model, "abort");
  check(bench.model.counter(CNT_EARLY_CLOSE) == 0, "close at fewer than 5 free takes no token");
}

// =============================================================================
// Link
// =============================================================================

void test_lock_and_status() {
  Settings settings = iq8_settings();
  settings.grant_delay = 4;
  settings.lock_loss = 2;
  Bench bench(settings);
  bench.xoff = true;
  bench.model.enable(10);

  // unlocked words, a marker, then a bad CRC, a missing word and a bad seq
  for (uint64_t slot = 10; slot < 13; ++slot) bench.grant_at(slot, grant_word(0x20, false));
  bench.grant_at(13, grant_word(0x64, true));
  bench.grant_at(14, grant_word(0x65, false));
  bench.grant_at(15, grant_word(0x66, false) ^ 1);
  bench.grant_at(16, grant_word(0x67, false));
  bench.grant_at(18, grant_word(0x99, false));
  bench.grant_at(19, grant_word(0x6A, false));
  bench.grant_at(20, grant_word(0x10, false));
  bench.grant_at(21, grant_word(0x11, false));
  for (uint64_t slot = 22; slot < 300; ++slot) bench.grant_at(slot, grant_word(0x30, false));
  bench.grant_at(100, grant_word(0x50, true));

  check(!bench.out(10).ing_valid && bench.out(11).ing_valid, "first ingress word in slot 11");

  // row s leaves in slot s + 4, seq before the lock is the slot number
  struct Expect { uint64_t slot; int seq; int status; bool echo; };
  const Expect expects[] = {
      {14, 10, 0, false}, {16, 12, 0, false}, {17, 0x64, 1, true}, {18, 0x65, 3, false},
      {19, 0x66, 6, false}, {20, 0x67, 5, false}, {21, 0x68, 2, false},
  };
  for (const Expect& entry : expects) {
    lps::IngressWord word;
    word.seq = entry.seq;
    word.status = entry.status;
    word.marker_echo = entry.echo;
    word.egress_fc = 1;
    SlotOutput out = bench.out(entry.slot);
    check(out.ing_valid && out.ing_word == word.pack(),
          "ingress word of slot " + std::to_string(entry.slot) + " seq " + std::to_string(entry.seq));
  }
  check(bench.model.counter(CNT_GRANT_CRC) == 1, "bad CRC counted");
  check(bench.model.counter(CNT_GRANT_MISSING) == 1, "missing word counted");

  // seq errors in slots 20 and 21 drop lock, words withheld in 22 to 277
  bench.run_to(22 * 8 + 1);
  check(bench.model.counter(CNT_GRANT_SEQ) == 3, "sequence errors counted");
  check(bench.model.counter(CNT_LOCK_LOST) == 1, "lock lost once");
  check(!bench.model.locked() && bench.model.withholding(), "withholding after lock loss");
  check(bench.model.irq_status() == IRQ_LOCK_LOST, "lock lost interrupt");
  check(bench.out(21).ing_valid && !bench.out(22).ing_valid, "last word before the withhold");
  bench.run_to(101 * 8 + 1);
  check(!bench.model.locked() && bench.model.withholding(), "marker word refused in the withhold");
  check(!bench.out(277).ing_valid && bench.out(278).ing_valid, "words again after 256 slots");
  check(bench.model.counter(CNT_GRANT_SEQ) == 3 && bench.model.counter(CNT_LOCK_LOST) == 1,
        "no lock from the marker in the withhold");
  SlotOutput after = bench.out(279);
  lps::IngressWord word = lps::IngressWord::unpack(after.ing_word);
  check(word.status == 0, "status bits of words refused in the withhold");
  bench.model.finish();
  check_clean(bench.model, "lock and status");
}

// =============================================================================
// Slot path
// =============================================================================

void test_departures() {
  Settings settings = cioq8_settings();
  settings.grant_delay = 4;
  settings.cap = {4, 0x7FFFF, 0x7FFFF, 0x7FFFF};
  Bench bench(settings);
  bench.freed = {10, 20, 30, 40};
  bench.empty = 0x5;
  bench.model.enable(10);
  const int voq = 1 * 4 + 0;

  // lock in slot 10 with seq 0, so seq is slot - 10 from there
  for (uint64_t slot = 10; slot < 200; ++slot) {
    int seq = static_cast<int>(slot - 10);
    if (slot == 10) bench.grant_at(slot, grant_word(seq, true));
    else if (slot == 40) bench.grant_at(slot, grant_word(seq, false, voq, voq));
    else if (slot == 50) bench.grant_at(slot, grant_word(seq, false, voq));
    else if (slot == 51) bench.grant_at(slot, grant_word(seq, false, voq));
    else if (slot == 52) bench.grant_at(slot, grant_word(seq, false, -1, 2 * 4 + 0));
    else if (slot == 53) bench.grant_at(slot, grant_word(seq, false, voq));
    else bench.grant_at(slot, grant_word(seq, false));
  }

  // four full cells of one packet, on page 5
  std::vector<uint8_t> data = bytes_of(944, 8);
  int id = bench.model.packet(make_packet(160, 1, 0, data));
  bench.run_to(200);
  check(bench.model.verdict(id) == VERDICT_ADMIT, "four cells within cap 4");
  Cell cells[4];
  uint64_t base = settings.dram_base + 5 * kPageBytes;
  for (int index = 0; index < 4; ++index) {
    cells[index] = full_cell(1, 0, index, data, 236 * index, index == 0, index == 3);
    bench.model.write(201 + index, base + 256 * index, cells[index].data());
  }

  // responses in phases 0, 4, 5 and 6 of slot 30
  bench.model.write_response(240, false);
  bench.model.write_response(244, false);
  bench.model.write_response(245, false);
  bench.model.write_response(246, true);

  // two records in the word of slot 31, the other two in slot 32
  lps::IngressWord word31;
  word31.seq = 17;
  word31.arr_count = 2;
  word31.arr0 = {1, 0};
  word31.arr1 = {1, 0};
  word31.status = 7;
  word31.egress_fc = 20;
  check(bench.out(31).ing_word == word31.pack(), "two records in the next word");
  SlotOutput out32 = bench.out(32);
  lps::IngressWord word32 = lps::IngressWord::unpack(out32.ing_word);
  check(word32.arr_count == 2, "records answered in phase 5 and later wait a slot");
  check(bench.model.counter(CNT_DRAM_WRITE_ERR) == 1 && (bench.model.irq_status() & IRQ_WRITE_ERR),
        "write error counted");

  // snapshot of VOQ 4 is taken by seq 4, in the word of slot 14 + 4; the
  // next pass of seq 4 is slot 270, so check occupancy directly instead
  check(bench.model.voq(voq).occupancy == 4, "four cells announced");

  // two grants of one word take cells 0 and 1
  bench.model.read_issue(40 * 8 + 3, base);
  bench.model.read_issue(40 * 8 + 4, base + 256);
  bench.model.read_landed(41 * 8 + 0, false, cells[0].data());
  bench.model.read_landed(41 * 8 + 1, false, cells[1].data());
  SlotOutput out44 = bench.out(44);
  check(out44.cell[0].kind == CELL_DATA && out44.cell[0].bytes == cells[0], "grant A takes cell 0");
  check(out44.cell[1].kind == CELL_DATA && out44.cell[1].bytes == cells[1], "grant B takes cell 1");
  check(bench.model.voq(voq).occupancy == 2, "two cells departed");

  // admission sees those departures, decided in slot 43, from slot 45 on,
  // may see them in slots 42 to 44, and cannot see them before
  std::vector<uint8_t> small = bytes_of(64, 9);
  std::vector<uint8_t> other = bytes_of(64, 10);
  int before = bench.model.packet(make_packet(41 * 8 + 2, 1, 0, small));
  int window = bench.model.packet(make_packet(44 * 8 + 2, 1, 0, small));
  int after = bench.model.packet(make_packet(45 * 8 + 2, 1, 0, other));

  // cell 2 lands in phase 3 of slot 53, when its grant is resolved
  bench.model.read_issue(50 * 8 + 3, base + 512);
  bench.model.read_landed(53 * 8 + 3, false, cells[2].data());
  bench.model.read_issue(53 * 8 + 3, base + 768);
  bench.model.read_landed(54 * 8 + 7, true, cells[3].data());
  SlotOutput out54 = bench.out(54);
  check(out54.cell[0].kind == CELL_NULL && out54.cell[0].null_kind == NULL_LATE &&
            out54.cell[0].bytes == build_cell(0, 1, 0, 0, 0, {}, true),
        "late null cell");
  check(out54.cell[1].kind == CELL_NONE, "no cell B without grant B");
  SlotOutput out55 = bench.out(55);
  check(out55.cell[0].kind == CELL_DATA && out55.cell[0].bytes == cells[2], "late cell leaves later");

  // phantom grant B to an empty VOQ
  SlotOutput out56 = bench.out(56);
  check(out56.cell[0].kind == CELL_NONE && out56.cell[1].kind == CELL_NULL &&
            out56.cell[1].null_kind == NULL_PHANTOM && out56.cell[1].bytes == null_cell(0, 2, 0),
        "phantom null cell in sub-slot B");

  // a read with an error response departs as a null cell
  SlotOutput out57 = bench.out(57);
  check(out57.cell[0].kind == CELL_NULL && out57.cell[0].null_kind == NULL_READ_ERR, "read error null");
  check(bench.model.voq(voq).occupancy == 0 && bench.model.voq(voq).expect_seq == 4,
        "discarded cell leaves the VOQ");

  bench.run_to(60 * 8);
  check(bench.model.verdict(before) == VERDICT_DROP_ADMISSION, "departure of a later slot not seen");
  check(bench.model.verdict(window) == VERDICT_PENDING, "order-free departure waits for the writes");
  check(bench.model.verdict(after) == VERDICT_PENDING, "packet behind it waits");
  check(bench.model.counter(CNT_CELL_DEPARTED) == 3, "departed count");
  check(bench.model.counter(CNT_NULL_LATE) == 1, "late count");
  check(bench.model.counter(CNT_NULL_PHANTOM) == 1, "phantom count");
  check(bench.model.counter(CNT_NULL_READ_ERR) == 1, "read error null count");
  check(bench.model.counter(CNT_DRAM_READ_ERR) == 1, "read error response count");
  check(bench.model.counter(CNT_CELL_ANNOUNCED) == 4, "announced count");

  // observed outputs are compared, and a wrong one is reported
  bench.model.observe_cell(61, 0, false, nullptr);
  bench.model.observe_ingress(61, true, bench.out(61).ing_word);
  bench.model.observe_ingress(62, true, 0);
  bench.run_to(63 * 8);

  // the card saw the departures, so both packets share cell 4
  Cell shared = build_cell(0, 1, 0, 4, 136,
                           {{0, 64, false, true, true, &small, 0, 64},
                            {68, 64, false, true, true, &other, 0, 64}});
  bench.model.write(90 * 8, base + 1024, shared.data());
  bench.run_to(92 * 8);
  check(bench.model.verdict(window) == VERDICT_ADMIT, "order-free admission taken from the write");
  check(bench.model.verdict(after) == VERDICT_ADMIT, "departure of an earlier slot seen");
  check(bench.model.counter(CNT_PKT_ACCEPTED) == 3, "accepted count after the window");

  // cell 4 departs in slot 98, and a packet of four cells in slot 99 fits
  // only if that departure is seen, which the card did not
  bench.model.write_response(92 * 8 + 1, false);
  bench.grant_at(95, grant_word(85, false, voq));
  bench.model.read_issue(95 * 8 + 3, base + 1024);
  bench.model.read_landed(96 * 8, false, shared.data());
  std::vector<uint8_t> large = bytes_of(944, 11);
  std::vector<uint8_t> last = bytes_of(64, 12);
  int refused = bench.model.packet(make_packet(99 * 8 + 1, 1, 0, large));
  int taken = bench.model.packet(make_packet(110 * 8 + 1, 1, 0, last));
  Cell alone = build_cell(0, 1, 0, 5, 68, {{0, 64, false, true, true, &last, 0, 64}});
  bench.model.write(112 * 8, base + 1280, alone.data());
  bench.run_to(152 * 8);
  check(bench.out(99).cell[0].kind == CELL_DATA, "cell 4 departs");
  check(bench.model.verdict(refused) == VERDICT_DROP_ADMISSION, "order-free drop taken from the write");
  check(bench.model.verdict(taken) == VERDICT_ADMIT, "next packet in a new cell");

  // registers within their windows
  bench.model.observe_register(440, 470, counter_address(CNT_CELL_DEPARTED), 3);
  bench.model.observe_register(440, 470, counter_address(CNT_NULL_LATE), 2);
  bench.model.observe_register(600, 640, 0x008, 0x003F0005);
  bench.model.observe_register(40, 60, 0x008, 0x00000000);
  bench.model.finish();
  const std::vector<std::string>& errors = bench.model.errors();
  check(has_error(bench.model, "ing_word 0x0"), "wrong ingress word reported");
  check(has_error(bench.model, "CNT_NULL_LATE read 2"), "wrong counter read reported");
  int others = 0;
  for (const std::string& error : errors) {
    if (error.find("ing_word 0x0") != std::string::npos) continue;
    if (error.find("CNT_NULL_LATE") != std::string::npos) continue;
    std::fprintf(stderr, "  departures: %s\n", error.c_str());
    ++others;
  }
  check(others == 0, "departures without other model errors");
}

// =============================================================================
// Class counters and written cells
// =============================================================================

// Every drop reason counts as dropped with its length field, an aborted
// packet as accepted with its length field
void test_class_counters() {
  Settings settings = iq8_settings();
  settings.bucket_depth = 1;
  settings.cap = {0x7FFFF, 1, 0x7FFFF, 0x7FFFF};
  Bench bench(settings);
  bench.model.enable(2);

  struct Case { uint64_t start; int out, tclass, length, delivered; Verdict verdict; };
  const Case cases[] = {
      {20, 0, 1, 100, 100, VERDICT_DROP_NOT_READY},
      {100, 8, 2, 64, 64, VERDICT_DROP_META},
      {110, 1, 2, 9300, 9300, VERDICT_DROP_META},
      {300, 1, 3, 40, 40, VERDICT_DROP_META},
      {320, 0, 0, 100, 100, VERDICT_ADMIT},
      {330, 1, 0, 300, 150, VERDICT_ADMIT},
      {340, 2, 1, 200, 200, VERDICT_ADMIT},
      {350, 2, 1, 64, 64, VERDICT_DROP_ADMISSION},
  };
  std::vector<int> ids;
  for (const Case& entry : cases) {
    std::vector<uint8_t> bytes = bytes_of(entry.delivered, entry.out);
    ids.push_back(bench.model.packet(make_packet(entry.start, entry.out, entry.tclass, bytes, entry.length)));
  }

  // one good write response and one with an error
  std::vector<uint8_t> data = bytes_of(100, 40);
  std::vector<uint8_t> more = bytes_of(100, 41);
  Cell cell = build_cell(0, 3, 0, 0, 104, {{0, 100, false, true, true, &data, 0, 100}});
  Cell other = build_cell(0, 3, 1, 0, 104, {{0, 100, false, true, true, &more, 0, 100}});
  bench.model.packet(make_packet(400, 3, 0, data));
  bench.model.packet(make_packet(410, 3, 1, more));
  bench.model.write(420, settings.dram_base + 9 * kPageBytes, cell.data());
  bench.model.write(425, settings.dram_base + 10 * kPageBytes, other.data());
  bench.model.write_response(430, false);
  bench.model.write_response(431, true);

  // reads of the class 2 drops: the length field 9300 counts, and the
  // window of the second drop decision allows the value before or after it
  const uint32_t c2_bytes = class_counter_address(2, CLASS_BYTE_DROPPED);
  bench.model.observe_register(106, 108, c2_bytes, 64);
  bench.model.observe_register(106, 108, c2_bytes, 9364);
  bench.model.observe_register(112, 113, c2_bytes, 9364);
  bench.model.observe_register(111, 113, c2_bytes, 64);
  bench.model.observe_register(111, 113, c2_bytes, 9300);
  bench.model.observe_register(200, 210, c2_bytes, 9364);
  bench.model.observe_register(200, 210, class_counter_address(2, CLASS_PKT_DROPPED), 2);
  bench.model.observe_register(600, 610, class_counter_address(0, CLASS_BYTE_ACCEPTED), 500);
  bench.model.observe_register(600, 610, class_counter_address(1, CLASS_PKT_DROPPED), 2);
  bench.model.observe_register(600, 610, class_counter_address(3, CLASS_BYTE_DROPPED), 40);
  bench.model.observe_register(600, 610, counter_address(CNT_CELL_WRITTEN), 1);
  bench.model.observe_register(600, 610, counter_address(CNT_DRAM_WRITE_ERR), 1);
  bench.model.observe_register(600, 610, class_counter_address(1, CLASS_BYTE_ACCEPTED), 200);
  bench.run_to(700);
  bench.model.finish();

  for (size_t index = 0; index < ids.size(); ++index)
    check(bench.model.verdict(ids[index]) == cases[index].verdict,
          "class counters: verdict of packet " + std::to_string(index));
  struct Expect { int tclass; ClassCounter counter; uint32_t value; };
  const Expect expects[] = {
      {0, CLASS_PKT_ACCEPTED, 3},  {0, CLASS_BYTE_ACCEPTED, 500}, {0, CLASS_PKT_DROPPED, 0},
      {0, CLASS_BYTE_DROPPED, 0},  {1, CLASS_PKT_ACCEPTED, 2},    {1, CLASS_BYTE_ACCEPTED, 300},
      {1, CLASS_PKT_DROPPED, 2},   {1, CLASS_BYTE_DROPPED, 164},  {2, CLASS_PKT_DROPPED, 2},
      {2, CLASS_BYTE_DROPPED, 9364}, {3, CLASS_PKT_DROPPED, 1},   {3, CLASS_BYTE_DROPPED, 40},
  };
  for (const Expect& entry : expects)
    check(bench.model.class_counter(entry.tclass, entry.counter) == entry.value,
          std::string("CNT_C") + std::to_string(entry.tclass) + "_" + class_counter_name(entry.counter) + " " +
              std::to_string(entry.value) + ", model " +
              std::to_string(bench.model.class_counter(entry.tclass, entry.counter)));
  check(class_counter_address(3, CLASS_BYTE_DROPPED) == 0x1BC, "class counter map");
  check(counter_address(CNT_CELL_WRITTEN) == 0x148, "CNT_CELL_WRITTEN at 0x148");
  check(bench.model.counter(CNT_CELL_WRITTEN) == 1 && bench.model.counter(CNT_DRAM_WRITE_ERR) == 1,
        "written and write error counts");
  check(bench.model.counter(CNT_ABORT) == 1, "aborted packet counted");

  // the wrong reads: a drop seen before its start beat, a value that is
  // neither before nor after, and bytes delivered in place of the field
  check(has_error(bench.model, "CNT_C2_BYTE_DROPPED read 9364, expected 64"), "drop counted before its start beat");
  check(has_error(bench.model, "CNT_C2_BYTE_DROPPED read 9300, expected 64 or 9364"),
        "class byte count between two values");
  check(has_error(bench.model, "CNT_C1_BYTE_ACCEPTED read 200, expected 300"), "bytes of both class 1 packets");
  int wrong = 0;
  for (const std::string& error : bench.model.errors()) {
    if (error.find("CNT_C2_BYTE_DROPPED read 9364, expected 64") != std::string::npos) continue;
    if (error.find("CNT_C2_BYTE_DROPPED read 9300") != std::string::npos) continue;
    if (error.find("CNT_C1_BYTE_ACCEPTED read 200") != std::string::npos) continue;
    std::fprintf(stderr, "  class counters: %s\n", error.c_str());
    ++wrong;
  }
  check(wrong == 0, "class counter reads in their windows");

  // byte counters wrap at 32 bits
  ReadPrediction wrap;
  wrap.mapped = true;
  wrap.alternatives.push_back({{0, 0xFFFFFFFFu, 0xFFFFFF00u, 0x10u}});
  check(wrap.allows(0xFFFFFFF0u) && wrap.allows(0x5) && !wrap.allows(0x20) && !wrap.allows(0xFFFFFE00u),
        "counter range across the wrap");

  ReadPrediction window = bench.model.predict_read(111, 113, c2_bytes);
  check(window.settled && window.allows(64) && window.allows(9364) && !window.allows(9300) &&
            !window.allows(9365),
        "class byte count before or after one decision");
}

// =============================================================================
// Grants to an unlocked card
// =============================================================================

// A word with a good CRC and no marker is refused before the first lock and
// after a loss of lock, and its grants are not taken
void test_unlocked_words() {
  Settings settings = iq8_settings();
  settings.grant_delay = 4;
  settings.lock_loss = 1;
  Bench bench(settings);
  bench.model.enable(10);
  const int voq = 2 * 4 + 1;
  bench.grant_at(10, grant_word(0x20, false, voq));
  bench.grant_at(11, grant_word(11, false, voq));
  bench.grant_at(12, grant_word(0x40, true, voq));
  bench.grant_at(13, grant_word(0x41, false, voq));
  bench.grant_at(14, grant_word(0x42, false));
  for (uint64_t slot = 15; slot < 20; ++slot) bench.grant_at(slot, grant_word(static_cast<int>(0x34 + slot), false, voq));
  bench.grant_at(20, grant_word(0x10, false, voq));
  for (uint64_t slot = 21; slot < 300; ++slot) bench.grant_at(slot, grant_word(static_cast<int>(slot), false, voq));

  check(bench.out(14).cell[0].kind == CELL_NONE && bench.out(15).cell[0].kind == CELL_NONE,
        "no cell for the grants of unlocked words");
  lps::IngressWord word15 = lps::IngressWord::unpack(bench.out(15).ing_word);
  check(word15.status == 0 && word15.seq == 11, "unlocked word with its own seq not accepted");
  SlotOutput out16 = bench.out(16);
  check(out16.cell[0].kind == CELL_NULL && out16.cell[0].null_kind == NULL_PHANTOM,
        "grant of the marker word taken");
  check(bench.out(17).cell[0].kind == CELL_NULL, "grant of the locked word taken");

  // the sequence error of slot 20 drops lock, words refused to slot 276
  bench.run_to(300 * 8);
  check(bench.model.counter(CNT_GRANT_SEQ) == 1 && bench.model.counter(CNT_LOCK_LOST) == 1, "one loss of lock");
  SlotOutput late = bench.out(290);
  lps::IngressWord word = lps::IngressWord::unpack(late.ing_word);
  check(late.ing_valid && word.status == 0 && late.cell[0].kind == CELL_NONE,
        "unlocked words after the withhold not accepted");
  check(bench.model.counter(CNT_GRANT_SEQ) == 1, "unlocked words are no sequence errors");
  check(bench.model.counter(CNT_NULL_PHANTOM) == 7, "only locked grants give null cells, " + std::to_string(bench.model.counter(CNT_NULL_PHANTOM)));
  bench.model.finish();
  check_clean(bench.model, "unlocked words");
}

// =============================================================================
// Register map
// =============================================================================

bool reads(const CardModel& model, uint64_t cycle, uint32_t address, uint32_t value) {
  ReadPrediction prediction = model.predict_read(cycle, cycle + 10, address);
  return prediction.mapped && prediction.allows(value);
}

void test_register_map() {
  check(reads(CardModel(iq_settings()), 0, 0x000, 0x4C014164), "BUILD_ID of ITM-IQ");
  check(reads(CardModel(cioq2_settings()), 0, 0x000, 0x4C014264), "BUILD_ID of ITM-CIOQ2");
  check(reads(CardModel(iq8_settings()), 0, 0x000, 0x4C014108), "BUILD_ID of itm_iq8");
  check(reads(CardModel(cioq8_settings()), 0, 0x000, 0x4C014208), "BUILD_ID of itm_cioq8");
  check(reads(CardModel(iq_settings()), 0, 0x020, 16384), "DRAM_PAGES of ITM-IQ after reset");

  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(20);
  CardModel& model = bench.model;

  // reset values
  struct Reset { uint32_t address; uint32_t value; };
  const Reset resets[] = {{0x004, 0},          {0x00C, 24},    {0x010, 32},         {0x014, 0x0804},
                          {0x018, 0},          {0x01C, 0},     {0x020, 64},         {0x024, 0},
                          {0x028, 4},          {0x02C, 0},     {0x030, 0},          {0x034, 0},
                          {0x050, 0x0407FFFF}, {0x05C, 0x0407FFFF}, {0x008, 0}};
  for (const Reset& entry : resets)
    check(reads(model, 40, entry.address, entry.value), "reset value of " + std::to_string(entry.address));
  check(!reads(model, 40, 0x024, 0x00010000), "reserved bits read zero");
  check(!model.predict_read(40, 50, 0x044).mapped && !model.predict_read(40, 50, 0x14C).mapped &&
            !model.predict_read(40, 50, 0x1C0).mapped,
        "unmapped addresses");

  // merge by strobe and read back, before the enable
  model.observe_write(60, 70, 0x014, 0x00001234, 0x2);
  model.observe_write(80, 90, 0x034, 0x000001FF);
  model.observe_write(100, 110, 0x00C, 40);
  model.observe_write(120, 130, 0x030, 0xFFFFFFFF);
  check(reads(model, 140, 0x014, 0x1204), "BUCKET merged by byte");
  check(reads(model, 140, 0x034, 0xFF) && reads(model, 140, 0x00C, 40) && reads(model, 140, 0x030, 7),
        "VOQ_SEL, GRANT_DELAY and IRQ_ENABLE as written");
  check(reads(model, 140, 0x038, 0) && reads(model, 140, 0x03C, 0) && reads(model, 140, 0x040, 0),
        "VOQ window of an output above the build reads zero");
  check(model.register_value(0x014) == 0x1204 && model.register_value(0x000) == 0x4C014108, "register values");

  // the read across a write may see either value
  ReadPrediction across = model.predict_read(65, 68, 0x014);
  check(across.allows(0x0804) && across.allows(0x1204) && !across.allows(0x1234), "read across a write");

  // STATUS over the enable and the walk of 64 pages
  check(reads(model, 20 * 8 - 30, 0x008, 0) && !reads(model, 20 * 8 - 30, 0x008, 2), "STATUS before the enable");
  check(reads(model, 20 * 8 + 20, 0x008, 2) && !reads(model, 20 * 8 + 20, 0x008, 1), "STATUS.building in the walk");
  check(reads(model, 20 * 8 + 100, 0x008, 0x00400001) && !reads(model, 20 * 8 + 100, 0x008, 0x00400003) &&
            !reads(model, 20 * 8 + 100, 0x008, 0x00000001),
        "STATUS.ready with every page free");
  check(reads(model, 20 * 8 + 100, 0x004, 1) && !reads(model, 20 * 8 + 100, 0x004, 0), "CTRL.enable");

  // writes the card must refuse
  model.observe_write(300, 310, 0x00C, 3);
  model.observe_write(320, 330, 0x020, 32);
  model.observe_write(340, 350, 0x004, 0);
  model.observe_write(360, 370, 0x050, 0x09000010);
  model.observe_write(380, 390, 0x014, 0x0100);
  model.observe_write(400, 410, 0x010, 0);
  model.observe_write(420, 430, 0x028, 0x100);
  check(has_error(model, "GRANT_DELAY taken, pslverr expected"), "GRANT_DELAY out of range");
  check(has_error(model, "DRAM_PAGES taken, pslverr expected (written while CTRL.enable is set)"),
        "DRAM_PAGES while enabled");
  check(has_error(model, "CTRL.enable cleared while set"), "CTRL cleared while enabled");
  check(has_error(model, "alpha code above 8"), "alpha code 9");
  check(has_error(model, "BUCKET rate or depth 0") && has_error(model, "FLUSH_TIMEOUT 0") &&
            has_error(model, "LOCK_LOSS 0"),
        "zero fields");
  check(model.errors().size() == 7, "only the refused writes reported");
  check(reads(model, 500, 0x020, 64) && reads(model, 500, 0x028, 4), "refused writes leave the register");

  // reads of every register in their windows
  model.observe_register(500, 510, 0x000, 0x4C014108);
  model.observe_register(500, 510, 0x014, 0x1204);
  model.observe_register(500, 510, 0x008, 0x00400001);
  model.observe_register(500, 510, 0x030, 0x0F);
  model.observe_register(500, 510, 0x048, 0x12345678);
  bench.run_to(700);
  model.finish();
  check(has_error(model, "IRQ_ENABLE read 0xf, expected 0x7"), "IRQ_ENABLE reserved bits");
  check(model.errors().size() == 8, "other reads as predicted");
}

// The free list walk starts in the cycle of the CTRL write that sets the
// enable, and read-only registers take writes without pslverr
void test_walk_and_read_only() {
  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(20);
  CardModel& model = bench.model;
  model.observe_write_start(150, 0x004, 1);
  model.observe_write(150, 156, 0x004, 1);

  // walk from cycle 152 to 156, 64 pages
  check(model.ready_cycle() == 156 + 64 + 8, "ready cycle from the CTRL write");
  check(!reads(model, 140, 0x008, 2) && reads(model, 143, 0x008, 2), "STATUS.building from the CTRL write");
  check(!reads(model, 203, 0x008, 0x00400001) && reads(model, 205, 0x008, 0x00400001), "STATUS.ready after the walk");

  model.observe_write(300, 310, 0x008, 0xFFFFFFFF);
  model.observe_write(320, 330, 0x100, 5);
  model.observe_write(340, 350, 0x038, 1);
  model.observe_write_refused(360, 370, 0x1BC, 1);
  bench.run_to(500);
  check(has_error(model, "CNT_C3_BYTE_DROPPED refused with pslverr, expected to be taken"),
        "read-only write refused reported");
  check(model.errors().size() == 1, "read-only writes taken without a report");
  check(reads(model, 400, 0x100, 0), "counter write ignored");
  model.finish();
}

// LOCK_LOSS lowered below the run of sequence errors takes effect at the
// next error, and a write error in the cycle of its clear leaves the bit set
void test_lock_loss_run_and_irq_clear() {
  Settings settings = iq8_settings();
  settings.grant_delay = 4;
  settings.lock_loss = 8;
  Bench bench(settings);
  bench.model.enable(10);
  bench.grant_at(12, grant_word(0x40, true));
  bench.grant_at(13, grant_word(0x41, false));
  for (uint64_t slot = 14; slot < 17; ++slot) bench.grant_at(slot, grant_word(0x10, false));
  bench.grant_at(18, grant_word(0x10, false));
  for (uint64_t slot = 19; slot < 300; ++slot) bench.grant_at(slot, grant_word(0x10, false));
  bench.model.observe_write_start(17 * 8 + 1, 0x028, 2);
  bench.model.observe_write(17 * 8 + 1, 17 * 8 + 5, 0x028, 2);
  check(bench.out(18).ing_valid && !bench.out(19).ing_valid, "lock lost at the error after the write");
  bench.run_to(20 * 8);
  check(bench.model.counter(CNT_LOCK_LOST) == 1 && bench.model.counter(CNT_GRANT_SEQ) == 4,
        "fourth error drops lock with LOCK_LOSS 2");

  std::vector<uint8_t> data = bytes_of(100, 71);
  Cell cell = build_cell(0, 1, 2, 0, 104, {{0, 100, false, true, true, &data, 0, 100}});
  bench.model.packet(make_packet(200, 1, 2, data));
  bench.model.write(220, settings.dram_base, cell.data());
  bench.model.write_response(230, true);
  bench.model.observe_write(230, 230, 0x02C, 1);
  bench.run_to(400);
  ReadPrediction before = bench.model.predict_read(215, 229, 0x02C);
  check(before.allows(4) && !before.allows(5), "IRQ_STATUS not set before its event");
  check(reads(bench.model, 300, 0x02C, 5) && !reads(bench.model, 300, 0x02C, 4),
        "IRQ_STATUS set by an event in the cycle of its clear");
  bench.model.finish();
}

// =============================================================================
// Register writes during traffic
// =============================================================================

// Slot outputs of a reference run, given as observations to the model
std::vector<std::pair<bool, uint64_t>> ingress_words(const Settings& settings, uint64_t enable,
                                                     const std::vector<std::pair<uint64_t, uint64_t>>& grants,
                                                     uint64_t slots) {
  Bench reference(settings);
  reference.grants = grants;
  reference.model.enable(enable);
  std::vector<std::pair<bool, uint64_t>> words;
  for (uint64_t slot = 0; slot < slots; ++slot) {
    SlotOutput out = reference.out(slot);
    words.push_back({out.ing_valid, out.ing_word});
  }
  return words;
}

// Errors of a run whose LOCK_LOSS write spans the receipt of slot 22, fed
// the words of a card whose LOCK_LOSS was the given value throughout
// How the testbench tells the model of the write
enum WriteNotice { NOTICE_AHEAD, NOTICE_LIVE, NOTICE_REFUSED };

size_t lock_loss_run(int card_lock_loss, uint64_t write_first, uint64_t write_last, int* branches_seen,
                     uint32_t* lost, bool show = true, WriteNotice notice = NOTICE_AHEAD) {
  Settings settings = iq8_settings();
  settings.grant_delay = 4;
  std::vector<std::pair<uint64_t, uint64_t>> grants;
  grants.push_back({10, grant_word(0x10, true)});
  for (uint64_t slot = 11; slot < 120; ++slot) {
    bool error = slot >= 20 && slot <= 23;
    grants.push_back({slot, grant_word(static_cast<int>(0x10 + slot - 10 + (error ? 0x80 : 0)), false)});
  }
  Settings card = settings;
  card.lock_loss = card_lock_loss;
  std::vector<std::pair<bool, uint64_t>> words = ingress_words(card, 10, grants, 60);

  Bench bench(settings);
  bench.grants = grants;
  bench.model.enable(10);
  if (notice == NOTICE_AHEAD) bench.model.observe_write(write_first, write_last, 0x028, 3);
  *branches_seen = 1;
  bool ended = notice == NOTICE_AHEAD;
  for (uint64_t slot = 0; slot < 60; ++slot) {
    bench.model.observe_ingress(slot, words[slot].first, words[slot].second);
    if (!ended && write_first / 8 == slot) bench.model.observe_write_start(write_first, 0x028, 3);
    bench.run_to(slot * 8 + 7);
    *branches_seen = std::max(*branches_seen, bench.model.branches());
    if (!ended && slot * 8 + 7 >= write_last) {
      ended = true;
      if (notice == NOTICE_LIVE) bench.model.observe_write(write_first, write_last, 0x028, 3);
      else bench.model.observe_write_refused(write_first, write_last, 0x028, 3);
    }
  }
  bench.model.observe_register(59 * 8, 59 * 8 + 4, counter_address(CNT_LOCK_LOST), 1);
  bench.model.finish();
  *lost = bench.model.counter(CNT_LOCK_LOST);
  for (const std::string& error : bench.model.errors())
    if (show) std::fprintf(stderr, "  lock loss write: %s\n", error.c_str());
  check(bench.model.branches() == 1, "one branch left at the end");
  return bench.model.errors().size();
}

void test_lock_loss_write() {
  int branches = 0;
  uint32_t lost = 0;

  // LOCK_LOSS 4 to 3 in a window that holds the third error (slot 22): a
  // card that switched before it loses lock there, one that switched after
  // loses it at the fourth error
  check(lock_loss_run(3, 22 * 8 - 5, 22 * 8 + 5, &branches, &lost) == 0 && branches == 2 && lost == 1,
        "LOCK_LOSS switched before the receipt in its window");
  check(lock_loss_run(4, 22 * 8 - 5, 22 * 8 + 5, &branches, &lost) == 0 && branches == 2 && lost == 1,
        "LOCK_LOSS switched after the receipt in its window");

  // the window ends at the receipt, so the new value is certain there
  check(lock_loss_run(4, 22 * 8 - 5, 22 * 8, &branches, &lost, false) > 0 && branches == 1,
        "old LOCK_LOSS after the window reported");

  // the write given at the start of the access and at its end
  check(lock_loss_run(3, 21 * 8 - 5, 23 * 8 + 5, &branches, &lost, true, NOTICE_LIVE) == 0 && branches >= 2 &&
            lost == 1,
        "LOCK_LOSS given live, switched before the third error");
  check(lock_loss_run(4, 21 * 8 - 5, 23 * 8 + 5, &branches, &lost, true, NOTICE_LIVE) == 0 && lost == 1,
        "LOCK_LOSS given live, switched after the third error");
  check(lock_loss_run(4, 21 * 8 - 5, 22 * 8 - 1, &branches, &lost, false, NOTICE_LIVE) > 0,
        "LOCK_LOSS given live, old value after the access reported");

  // a write that the card refused leaves the old value in every event
  check(lock_loss_run(4, 21 * 8 - 5, 23 * 8 + 5, &branches, &lost, false, NOTICE_REFUSED) == 1,
        "LOCK_LOSS refused, card as before and the refusal reported");

  // a loss at the second error fits neither value
  check(lock_loss_run(2, 22 * 8 - 5, 22 * 8 + 5, &branches, &lost, false) > 0,
        "loss of lock outside both values reported");
}

// Two full cells of one packet hold the cap of class 0, and a write raises
// it while the next packets start
struct AdmissionWrite {
  Settings settings;
  std::vector<uint8_t> first = bytes_of(472, 50);
  std::vector<uint8_t> second = bytes_of(100, 51);
  std::vector<uint8_t> third = bytes_of(100, 52);
  uint64_t page = 0;

  AdmissionWrite() {
    settings = iq8_settings();
    settings.cap = {2, 0x7FFFF, 0x7FFFF, 0x7FFFF};
    settings.flush_timeout = 1;
    page = settings.dram_base + 3 * kPageBytes;
  }

  // Packets at 300 and 306, the cap raised to 10 in cycles 298 to 310
  size_t run(bool second_in, bool third_in, Verdict* verdicts) {
    Bench bench(settings);
    bench.model.enable(2);
    bench.model.observe_write(298, 310, 0x050, 0x0400000A);
    int ids[3];
    ids[0] = bench.model.packet(make_packet(200, 0, 0, first));
    ids[1] = bench.model.packet(make_packet(300, 0, 0, second));
    ids[2] = bench.model.packet(make_packet(306, 0, 0, third));
    Cell cell0 = full_cell(0, 0, 0, first, 0, true, false);
    Cell cell1 = full_cell(0, 0, 1, first, 236, false, true);
    bench.model.write(220, page, cell0.data());
    bench.model.write(221, page + 256, cell1.data());

    std::vector<Segment> segments;
    int offset = 0;
    if (second_in) {
      segments.push_back({offset, 100, false, true, true, &second, 0, 100});
      offset += 104;
    }
    if (third_in) {
      segments.push_back({offset, 100, false, true, true, &third, 0, 100});
      offset += 104;
    }
    if (offset > 0) {
      Cell cell2 = build_cell(0, 0, 0, 2, offset, segments);
      bench.model.write(400, page + 512, cell2.data());
    }
    bench.run_to(2400);
    bench.model.finish();
    for (int k = 0; k < 3; ++k) verdicts[k] = bench.model.verdict(ids[k]);
    for (const std::string& error : bench.model.errors())
      if (third_in) std::fprintf(stderr, "  admission write: %s\n", error.c_str());
    return bench.model.errors().size();
  }
};

void test_admission_write() {
  AdmissionWrite scene;
  Verdict verdicts[3];

  // both packets after the switch
  check(scene.run(true, true, verdicts) == 0 && verdicts[1] == VERDICT_ADMIT && verdicts[2] == VERDICT_ADMIT,
        "cap raised before both packets");

  // the switch between them
  check(scene.run(false, true, verdicts) == 0 && verdicts[1] == VERDICT_DROP_ADMISSION &&
            verdicts[2] == VERDICT_ADMIT,
        "cap raised between the packets");

  // the first packet saw the new cap, so the second must too
  check(scene.run(true, false, verdicts) > 0, "packet after a packet that saw the new cap dropped, reported");
}

// A FLUSH_TIMEOUT write lets a cell behind older ones close by the sweep
size_t flush_run(uint64_t write_first, uint64_t write_last) {
  Settings settings = iq8_settings();
  settings.flush_timeout = 100;
  Bench bench(settings);
  bench.model.enable(2);
  if (write_last > 0) bench.model.observe_write(write_first, write_last, 0x010, 5);
  std::vector<uint8_t> first = bytes_of(472, 60);
  std::vector<uint8_t> second = bytes_of(100, 61);
  bench.model.packet(make_packet(200, 0, 0, first));
  bench.model.packet(make_packet(300, 0, 0, second));
  uint64_t page = settings.dram_base;
  Cell cell0 = full_cell(0, 0, 0, first, 0, true, false);
  Cell cell1 = full_cell(0, 0, 1, first, 236, false, true);
  Cell cell2 = build_cell(0, 0, 0, 2, 104, {{0, 100, false, true, true, &second, 0, 100}});
  bench.model.write(220, page, cell0.data());
  bench.model.write(221, page + 256, cell1.data());
  bench.model.write(48 * 8, page + 512, cell2.data());
  bench.run_to(800);
  bench.model.finish();
  return bench.model.errors().size();
}

// A cell behind older ones that the sweep never closes, run to the slot
bool flush_stuck(uint64_t slots) {
  Settings settings = iq8_settings();
  settings.flush_timeout = 5;
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> first = bytes_of(472, 62);
  std::vector<uint8_t> second = bytes_of(100, 63);
  bench.model.packet(make_packet(200, 0, 0, first));
  bench.model.packet(make_packet(300, 0, 0, second));
  Cell cell0 = full_cell(0, 0, 0, first, 0, true, false);
  Cell cell1 = full_cell(0, 0, 1, first, 236, false, true);
  bench.model.write(220, settings.dram_base, cell0.data());
  bench.model.write(221, settings.dram_base + 256, cell1.data());
  bench.run_to(slots * 8);
  return has_error(bench.model, "cell 2 of VOQ 0 still open");
}

void test_flush_write() {
  // queued by slot 37 + 5 + 32, then two token intervals and the margin
  check(!flush_stuck(37 + 5 + 32 + 2 * 4 + 64), "cell open within its flush bound");
  check(flush_stuck(37 + 5 + 32 + 2 * 4 + 66), "cell open past its flush bound reported");

  check(flush_run(0, 0) == 1, "sweep close before the timeout reported");
  check(flush_run(45 * 8 - 3, 45 * 8 + 20) == 0, "sweep close after a FLUSH_TIMEOUT write");
  check(flush_run(49 * 8, 49 * 8 + 20) == 1, "FLUSH_TIMEOUT written after the close");
}

// A 600-byte packet whose input is held before its eighth beat. Cells 0 and
// 1 fill and stay in DRAM, and cell 2 opens at byte 472 and is left open.
bool held_tail_stuck(uint64_t slots) {
  Settings settings = iq8_settings();
  settings.flush_timeout = 5;
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> data = bytes_of(600, 64);
  Packet packet = make_packet(200, 0, 0, data);
  packet.end_cycle = 1009;
  bench.model.packet(packet);
  Cell cell0 = full_cell(0, 0, 0, data, 0, true, false);
  Cell cell1 = full_cell(0, 0, 1, data, 236, false, false);
  bench.model.write(220, settings.dram_base, cell0.data());
  bench.model.write(1015, settings.dram_base + 256, cell1.data());
  bench.run_to(slots * 8);
  return has_error(bench.model, "cell 2 of VOQ 0 still open");
}

// The same packet without a hold, from phase 4 of slot 24, so that byte 472
// is packed in slot 25. Cell 2 is written by the sweep in the given slot.
bool tail_swept_early(uint64_t slot) {
  Settings settings = iq8_settings();
  settings.flush_timeout = 5;
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> data = bytes_of(600, 65);
  bench.model.packet(make_packet(196, 0, 0, data));
  Cell cell0 = full_cell(0, 0, 0, data, 0, true, false);
  Cell cell1 = full_cell(0, 0, 1, data, 236, false, false);
  Cell cell2 = build_cell(0, 0, 0, 2, 132, {{0, 0, false, true, false, &data, 472, 128}});
  bench.model.write(215, settings.dram_base, cell0.data());
  bench.model.write(216, settings.dram_base + 256, cell1.data());
  bench.model.write(slot * 8 + 2, settings.dram_base + 512, cell2.data());
  bench.run_to(400);
  bench.model.finish();
  return has_error(bench.model, "cell 2 of VOQ 0 closed early");
}

void test_continuation_age() {
  // the age runs from slot 125, the latest for byte 472, and not from the
  // start beat in slot 25
  check(!held_tail_stuck(200), "held tail cell aged from its first byte");
  check(!held_tail_stuck(125 + 5 + 32 + 2 * 4 + 64), "held tail cell open within its flush bound");
  check(held_tail_stuck(125 + 5 + 32 + 2 * 4 + 66), "held tail cell open past its flush bound reported");

  check(tail_swept_early(29), "tail cell swept 4 slots after its first byte reported");
  check(!tail_swept_early(30), "tail cell swept 5 slots after its first byte");
}

// VOQ_PAGES of VOQ 8 read in slot 62, well after the page take of a packet
// that ends in cycle 401. Eight full cells of VOQ 4 go to DRAM ahead of it,
// and without their write responses the write buffer stays full.
bool page_take_held(bool answered) {
  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(2);
  bench.model.observe_write(100, 110, 0x034, 8);
  std::vector<uint8_t> ahead = bytes_of(236 * settings.write_cells, 80);
  std::vector<uint8_t> held = bytes_of(100, 81);
  bench.model.packet(make_packet(200, 1, 0, ahead));
  bench.model.packet(make_packet(400, 2, 0, held));
  for (int index = 0; index < settings.write_cells; ++index) {
    Cell cell = full_cell(1, 0, index, ahead, 236 * index, index == 0, index == settings.write_cells - 1);
    uint64_t cycle = 240 + 8 * static_cast<uint64_t>(index);
    bench.model.write(cycle, settings.dram_base + 256 * static_cast<uint64_t>(index), cell.data());
    if (answered) bench.model.write_response(cycle + 20, false);
  }
  bench.run_to(600);
  ReadPrediction pages = bench.model.predict_read(496, 506, 0x040);
  return pages.mapped && pages.allows(0) && pages.allows(1);
}

void test_held_page_take() {
  check(page_take_held(false), "page take held behind a full write buffer");
  check(!page_take_held(true), "page take exact with room in the write buffer");
}

// IRQ_STATUS clears and VOQ_SEL writes as seen by reads
void test_irq_and_select_writes() {
  Settings settings = iq8_settings();
  Bench bench(settings);
  bench.model.enable(2);
  std::vector<uint8_t> data = bytes_of(100, 70);
  Cell cell = build_cell(0, 1, 2, 0, 104, {{0, 100, false, true, true, &data, 0, 100}});
  bench.model.packet(make_packet(200, 1, 2, data));
  bench.model.write(220, settings.dram_base, cell.data());
  bench.model.write_response(230, true);
  bench.model.observe_write(100, 120, 0x034, 1 * 4 + 2);
  bench.model.observe_write(300, 320, 0x034, 0);
  bench.run_to(400);
  check(bench.model.irq_status() == IRQ_WRITE_ERR, "write error interrupt");
  check(reads(bench.model, 330, 0x02C, 1) && !reads(bench.model, 330, 0x02C, 0), "IRQ_STATUS set after the error");

  // the record of the response in phase 6 of slot 28 is announced in
  // phase 5 of slot 29, and a read across it may see either count
  check(reads(bench.model, 200, 0x038, 0) && !reads(bench.model, 200, 0x038, 1), "VOQ_OCC before the announce");
  check(reads(bench.model, 260, 0x038, 1) && !reads(bench.model, 260, 0x038, 0), "VOQ_OCC after the announce");
  ReadPrediction announce = bench.model.predict_read(29 * 8 + 2, 29 * 8 + 8, 0x038);
  check(announce.allows(0) && announce.allows(1) && !announce.allows(2), "VOQ_OCC across the announce");
  check(reads(bench.model, 250, 0x03C, 1) && reads(bench.model, 250, 0x040, 1), "VOQ_CELLS and VOQ_PAGES");
  check(reads(bench.model, 330, 0x03C, 0) && !reads(bench.model, 330, 0x03C, 1), "VOQ window after VOQ_SEL");
  ReadPrediction across = bench.model.predict_read(305, 315, 0x03C);
  check(across.allows(0) && across.allows(1), "VOQ window across a VOQ_SEL write");

  bench.model.observe_write(500, 520, 0x02C, 1);
  bench.run_to(600);
  check(reads(bench.model, 540, 0x02C, 0) && !reads(bench.model, 540, 0x02C, 1), "IRQ_STATUS cleared");
  ReadPrediction during = bench.model.predict_read(505, 510, 0x02C);
  check(during.allows(0) && during.allows(1), "IRQ_STATUS read across its clear");
  bench.model.finish();
}


// =============================================================================
// Closed loop
// =============================================================================

// A small card that makes legal but random choices (close points, write and
// read latencies, grants) drives the model. Every packet must come back
// whole and in order from the data cells that the model sends.
class LoopCard {
 public:
  LoopCard(const Settings& settings, unsigned seed) : settings_(settings), model_(settings), random_(seed) {
    for (int page = 0; page < settings.dram_pages; ++page) free_pages_.push_back(page);
    voq_.resize(256);
    reassembled_.resize(256);
  }

  // A register write in cycles first to last, which the card takes in a
  // random cycle of that window
  void write_at(uint64_t first, uint64_t last, uint32_t address, uint32_t value) {
    uint64_t at = first + random_() % (last - first + 1);
    switches_.push_back({first, last, at, address, value});
  }

  void run(uint64_t cycles, uint64_t traffic_end) {
    model_.enable(kEnableSlot);
    uint64_t next_packet = model_.ready_cycle() + 64;
    for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
      uint64_t slot = slot_of(cycle);
      int phase = phase_of(cycle);
      register_writes(cycle);
      if (phase == 0) start_slot(slot);
      if (cycle >= next_packet && cycle < traffic_end) next_packet = send_packet(cycle);
      if (packet_end_ && cycle == packet_end_->first) end_packet();
      issue_write(cycle);
      respond(cycle);
      issue_read(cycle);
      land_read(cycle);
      model_.advance(cycle);
    }
    model_.finish();
  }

  CardModel& model() { return model_; }
  std::vector<std::pair<int, bool>> decisions_;  // packet id, admitted
  int admitted = 0;
  int delivered = 0;
  int data_cells = 0;
  int early_closes = 0;
  int mismatches = 0;

 private:
  static constexpr uint64_t kEnableSlot = 4;
  static constexpr uint64_t kLockSlot = 6;
  const int active_[4] = {0, 5, 10, 31};

  struct Voq {
    bool open = false;
    int fill = 0;
    Cell cell{};
    uint64_t open_slot = 0;
    uint64_t address = 0;
    long opened = 0;
    int seq = 0;
    uint64_t page = 0;
    int held = 0;                               // closed and not departed
    std::vector<uint64_t> departures;           // decision slots
    std::deque<uint64_t> cells;                 // closed, in order
    size_t fetched = 0;                         // of cells
    bool busy = false;                          // packet in progress
  };

  struct Switch { uint64_t first, last, at; uint32_t address, value; };

  Settings settings_;
  CardModel model_;
  std::mt19937 random_;
  std::vector<Switch> switches_;
  std::deque<int> free_pages_;
  long taken_ = 0;
  std::vector<uint64_t> returns_;               // decision slots of page returns
  std::vector<Voq> voq_;
  int tokens_ = 0;
  int token_count_ = 0;
  std::deque<std::pair<uint64_t, Cell>> write_queue_;   // address, cell
  std::map<uint64_t, Cell> memory_;
  std::deque<uint64_t> responses_;
  std::deque<std::pair<uint64_t, uint64_t>> reads_;   // landing cycle, address
  std::vector<std::deque<std::vector<uint8_t>>> expected_;
  std::vector<std::vector<uint8_t>> reassembled_;
  std::unique_ptr<std::pair<uint64_t, int>> packet_end_;

  int chance(int percent) { return static_cast<int>(random_() % 100) < percent; }
  int pick(int low, int high) { return low + static_cast<int>(random_() % (high - low + 1)); }

  // ---- register writes: the model is told at both ends of the access ----

  void register_writes(uint64_t cycle) {
    for (const Switch& write : switches_) {
      if (cycle == write.first) model_.observe_write_start(write.first, write.address, write.value);
      if (cycle == write.at) {
        uint32_t value = write.value;
        if (write.address == 0x010) settings_.flush_timeout = static_cast<int>(value & 0xFFFF);
        if (write.address == 0x024) settings_.adm_reserve = static_cast<int>(value & 0x7FFF);
        if (write.address >= 0x050 && write.address <= 0x05C) {
          int tclass = static_cast<int>((write.address - 0x050) / 4);
          settings_.cap[tclass] = value & 0x7FFFF;
          settings_.alpha[tclass] = static_cast<int>((value >> 24) & 0xF);
        }
      }
      if (cycle == write.last) model_.observe_write(write.first, write.last, write.address, write.value);
    }
  }

  // ---- slot start: tokens, departures, sweep, grants ----

  void start_slot(uint64_t slot) {
    if (++token_count_ == settings_.bucket_rate) {
      token_count_ = 0;
      tokens_ = std::min(tokens_ + 1, settings_.bucket_depth);
    }

    SlotOutput out;
    if (model_.output(slot, out)) {
      for (const SubSlot& sub : out.cell) {
        if (sub.kind == CELL_NONE || sub.null_kind == NULL_LATE || sub.null_kind == NULL_PHANTOM) continue;
        depart(sub.voq, slot - 1);
        if (sub.kind == CELL_DATA) reassemble(sub.voq, sub.bytes);
      }
    }

    for (int voq : active_) {
      Voq& state = voq_[voq];
      if (!state.open || state.busy || slot < state.open_slot + settings_.flush_timeout || tokens_ == 0) continue;
      --tokens_;
      ++early_closes;
      close(voq);
    }

    if (slot < kEnableSlot) return;
    uint64_t word = 0;
    bool valid = slot >= kLockSlot || slot == kEnableSlot;
    if (slot >= kLockSlot) {
      int grants[2] = {-1, -1};
      for (int sub = 0; sub < settings_.grants; ++sub)
        if (chance(70)) grants[sub] = active_[pick(0, 3)];
      word = grant_word(static_cast<int>(slot - kLockSlot), slot == kLockSlot, grants[0], grants[1]);
    } else {
      word = grant_word(0, false);
    }
    model_.grant(slot, valid, word);
    model_.egress(slot, {0, 0, 0, 0}, 0, false);
  }

  void depart(int voq, uint64_t decided) {
    Voq& state = voq_[voq];
    uint64_t address = state.cells.front();
    state.cells.pop_front();
    --state.fetched;
    --state.held;
    state.departures.push_back(decided);
    uint64_t offset = address - settings_.dram_base;
    if ((offset / kCellBytes) % kPageCells == kPageCells - 1) {
      free_pages_.push_back(static_cast<int>(offset / kPageBytes));
      returns_.push_back(decided);
    }
  }

  // Admission with the departures of slot u - 1 seen or not, at random
  bool admits(int voq, int length, uint64_t slot) {
    uint64_t seen = slot - 2 + pick(0, 1);
    long cells = (length + kSegDataMax - 1) / kSegDataMax;
    long pages = (cells + kPageCells - 1) / kPageCells;
    long free = settings_.dram_pages - taken_;
    for (uint64_t decided : returns_) free += decided <= seen;
    long claim = voq_[voq].opened;
    for (uint64_t decided : voq_[voq].departures) claim -= decided <= seen;
    int tclass = voq % 4;
    return free - pages >= settings_.adm_reserve && claim + cells <= long(settings_.cap[tclass]) &&
           claim + cells <= (free << settings_.alpha[tclass]);
  }

  void reassemble(int voq, const Cell& cell) {
    ++data_cells;
    int used = CellHeader::unpack(cell.data()).used;
    int offset = 0;
    while (offset < used) {
      const uint8_t* at = cell.data() + kHeaderBytes + offset;
      SegHeader segment = SegHeader::unpack(at[0] | (at[1] << 8) | (at[2] << 16) | (uint32_t(at[3]) << 24));
      std::vector<uint8_t>& packet = reassembled_[voq];
      if (segment.first) packet.clear();
      packet.insert(packet.end(), at + kSegHeader, at + kSegHeader + segment.length);
      offset += kSegHeader + segment.length;
      if (!segment.last) continue;
      if (expected_[voq].empty() || expected_[voq].front() != packet) ++mismatches;
      if (!expected_[voq].empty()) expected_[voq].pop_front();
      ++delivered;
    }
  }

  // ---- packets and packing ----

  uint64_t send_packet(uint64_t cycle) {
    int voq = active_[pick(0, 3)];
    int length = chance(5) ? pick(2000, 9216) : pick(64, 700);
    std::vector<uint8_t> bytes(length);
    for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(random_());
    Packet packet;
    packet.start_cycle = cycle;
    packet.end_cycle = cycle + (length + 63) / 64 - 1;
    packet.out_port = voq / 4;
    packet.tclass = voq % 4;
    packet.length = length;
    packet.bytes = bytes;
    int id = model_.packet(packet);
    bool admit = admits(voq, length, slot_of(cycle));
    decisions_.push_back({id, admit});
    if (!admit) return packet.end_cycle + 1 + pick(2, 60);
    ++admitted;
    if (expected_.empty()) expected_.resize(256);
    expected_[voq].push_back(bytes);

    Voq& state = voq_[voq];
    state.busy = true;
    int position = 0;
    bool first = true;
    for (;;) {
      if (!state.open) open(voq, slot_of(cycle + position / 64));
      int room = kPayloadBytes - state.fill - kSegHeader;
      int take = std::min(length - position, room);
      bool last = position + take == length;
      SegHeader segment;
      segment.pkt_len = first ? length : 0;
      segment.first = first;
      segment.last = last;
      segment.length = take;
      uint32_t value = segment.pack();
      uint8_t* at = state.cell.data() + kHeaderBytes + state.fill;
      for (int index = 0; index < kSegHeader; ++index) at[index] = static_cast<uint8_t>(value >> (8 * index));
      std::memcpy(at + kSegHeader, bytes.data() + position, take);
      state.fill += kSegHeader + take;
      position += take;
      first = false;
      if (last) break;
      close(voq);
    }
    packet_end_.reset(new std::pair<uint64_t, int>(packet.end_cycle, voq));
    return packet.end_cycle + 1 + pick(2, 60);
  }

  void end_packet() {
    int voq = packet_end_->second;
    packet_end_.reset();
    Voq& state = voq_[voq];
    state.busy = false;
    if (kPayloadBytes - state.fill < kSegHeader + 1) {
      close(voq);
    } else if (state.held == 0 && tokens_ > 0) {
      --tokens_;
      ++early_closes;
      close(voq);
    }
  }

  void open(int voq, uint64_t slot) {
    Voq& state = voq_[voq];
    if (state.opened % kPageCells == 0) {
      ++taken_;
      state.page = free_pages_.front();
      free_pages_.pop_front();
    }
    state.address = settings_.dram_base + state.page * kPageBytes + (state.opened % kPageCells) * kCellBytes;
    ++state.opened;
    state.open = true;
    state.fill = 0;
    state.cell.fill(0);
    state.open_slot = slot;
  }

  void close(int voq) {
    Voq& state = voq_[voq];
    CellHeader header;
    header.source = settings_.card_port;
    header.out_port = voq / 4;
    header.tclass = voq % 4;
    header.seq = state.seq;
    header.used = state.fill;
    header.pack(state.cell.data());
    state.seq = (state.seq + 1) & 0xFFFF;
    state.open = false;
    ++state.held;
    state.cells.push_back(state.address);
    write_queue_.push_back({state.address, state.cell});
    memory_[state.address] = state.cell;
  }

  // ---- DRAM ----

  void issue_write(uint64_t cycle) {
    if (write_queue_.empty() || !chance(40)) return;
    model_.write(cycle, write_queue_.front().first, write_queue_.front().second.data());
    write_queue_.pop_front();
    uint64_t last = responses_.empty() ? cycle : responses_.back();
    responses_.push_back(std::max(last, cycle + pick(2, 40)) + 1);
  }

  void respond(uint64_t cycle) {
    while (!responses_.empty() && responses_.front() == cycle) {
      model_.write_response(cycle, false);
      responses_.pop_front();
    }
  }

  void issue_read(uint64_t cycle) {
    if (!chance(50)) return;
    for (int voq : active_) {
      VoqState state = model_.voq(voq);
      Voq& card = voq_[voq];
      if (state.fetched >= state.pending || state.fetched >= state.occupancy) continue;
      if (card.fetched >= card.cells.size()) continue;
      uint64_t address = card.cells[card.fetched++];
      model_.read_issue(cycle, address);
      uint64_t last = reads_.empty() ? cycle : reads_.back().first;
      reads_.push_back({std::max(last, cycle + pick(8, 60)) + 1, address});
      return;
    }
  }

  void land_read(uint64_t cycle) {
    while (!reads_.empty() && reads_.front().first == cycle) {
      model_.read_landed(cycle, false, memory_[reads_.front().second].data());
      reads_.pop_front();
    }
  }
};

struct LoopWrite { uint64_t first; uint64_t last; uint32_t address; uint32_t value; };

void test_closed_loop(const Settings& settings, const std::string& name, unsigned seed,
                      const std::vector<LoopWrite>& writes = {}) {
  LoopCard card(settings, seed);
  for (const LoopWrite& write : writes) card.write_at(write.first, write.last, write.address, write.value);
  card.run(120000, 90000);
  CardModel& model = card.model();
  int shown = 0;
  for (const std::string& error : model.errors())
    if (shown++ < 10) std::fprintf(stderr, "  %s: %s\n", name.c_str(), error.c_str());
  check(model.errors().empty(), name + " without model errors");
  int differ = 0;
  for (const auto& decision : card.decisions_)
    differ += (model.verdict(decision.first) == VERDICT_ADMIT) != decision.second;
  check(differ == 0, name + " verdicts as the card decided (" + std::to_string(differ) + " differ)");
  check(card.mismatches == 0, name + " packets reassembled from the data cells");
  check(card.delivered == card.admitted, name + " every packet delivered (" + std::to_string(card.delivered) +
                                             " of " + std::to_string(card.admitted) + ")");
  check(model.counter(CNT_PKT_ACCEPTED) == static_cast<uint32_t>(card.admitted), name + " accepted count");
  check(model.counter(CNT_CELL_DEPARTED) == static_cast<uint32_t>(card.data_cells), name + " departed count");
  check(model.counter(CNT_EARLY_CLOSE) == static_cast<uint32_t>(card.early_closes), name + " early close count");
  check(model.cells_unwritten() == 0, name + " every closed cell written");
  std::printf("%s: %d of %zu packets, %d cells, %d early closes, %u late, %u phantom, %d checks\n", name.c_str(),
              card.admitted, card.decisions_.size(), card.data_cells, card.early_closes, model.counter(CNT_NULL_LATE),
              model.counter(CNT_NULL_PHANTOM), model.checks());
}

}  // namespace

int main() {
  test_formats();
  test_worked_example();
  test_cell_faults();
  test_bucket();
  test_bucket_write();
  test_required_close_and_reads();
  test_close_resolution();
  test_admission();
  test_abort();
  test_lock_and_status();
  test_departures();
  test_class_counters();
  test_unlocked_words();
  test_register_map();
  test_walk_and_read_only();
  test_lock_loss_run_and_irq_clear();
  test_lock_loss_write();
  test_admission_write();
  test_flush_write();
  test_continuation_age();
  test_held_page_take();
  test_irq_and_select_writes();
  test_closed_loop(iq8_settings(), "loop iq8", 1);
  test_closed_loop(cioq8_settings(), "loop cioq8", 2);
  Settings starved = iq8_settings();
  starved.bucket_rate = 40;
  starved.bucket_depth = 2;
  starved.flush_timeout = 8;
  test_closed_loop(starved, "loop iq8 few tokens", 3);
  Settings tight = cioq8_settings();
  tight.dram_pages = 12;
  tight.adm_reserve = 2;
  tight.cap = {20, 20, 40, 40};
  tight.alpha = {0, 2, 4, 8};
  test_closed_loop(tight, "loop cioq8 few pages", 4);

  // admission and sweep registers written during traffic, each taken in a
  // random cycle of a 120-cycle access
  const std::vector<LoopWrite> writes = {
      {20000, 20120, 0x050, 0x00000004}, {30000, 30120, 0x024, 0},   {40000, 40120, 0x054, 0x0007FFFF},
      {50000, 50120, 0x050, 0x08000014}, {60000, 60120, 0x010, 4},   {70000, 70120, 0x024, 4},
      {80000, 80120, 0x010, 200},        {85000, 85120, 0x05C, 0x00000002},
  };
  for (unsigned seed = 6; seed < 12; ++seed)
    test_closed_loop(tight, "loop cioq8 register writes " + std::to_string(seed), seed, writes);
  test_closed_loop(cioq2_settings(), "loop cioq2", 5);
  std::printf("itm model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
