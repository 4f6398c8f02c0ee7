// =============================================================================
// model_selftest.cpp : self-test of the scheduler reference model
// =============================================================================
#include "lps_model.h"

#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

using namespace lps;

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

constexpr int kDown   = 0;
constexpr int kTrain  = 1;
constexpr int kMarker = 2;
constexpr int kUp     = 3;
constexpr int kRttErr = 4;

int seq8(int64_t value) { return static_cast<int>(value & 255); }

bool has_grant(uint64_t word) { return GrantWord::unpack(word).a.valid; }

// =============================================================================
// Line card
// =============================================================================

// Locks on a good marker, takes one cell per valid grant and reports status,
// snapshot and arrivals. Its reply to the grant word of slot t is sampled by
// the block in slot t + rtt.
class LineCard {
 public:
  explicit LineCard(int rtt) : rtt_(rtt) { voq_.fill(0); }

  void arrive(int out_port, int tclass) { waiting_.push_back({out_port, tclass}); }

  uint64_t word(int64_t slot, const std::vector<uint64_t>& grant_log) {
    int64_t sent = slot - rtt_;
    IngressWord reply;
    reply.seq = seq8(sent);

    // grant word
    bool good = sent >= 1 && sent < int64_t(grant_log.size()) && crc_ok(grant_log[sent]);
    applied_[seq8(sent)] = false;
    if (good) {
      GrantWord grant = GrantWord::unpack(grant_log[sent]);
      if (grant.marker) {
        locked_ = true;
        lock_slot_ = sent;
        reply.marker_echo = true;
      }
      if (locked_) {
        applied_[seq8(sent)] = true;
        for (const GrantField& field : {grant.a, grant.b}) {
          if (!field.valid) continue;
          int& cells = voq_[field.out_port * 4 + field.tclass];
          if (cells > 0) {
            --cells;
            ++cells_sent;
          } else {
            ++phantoms;
          }
        }
      }
    }

    // status, snapshot, arrivals
    for (int k = 0; k < 3; ++k)
      if (locked_ && sent - k >= lock_slot_ && applied_[seq8(sent - k)]) reply.status |= 1 << k;
    reply.snap_count = std::min(voq_[reply.seq], 511);
    Arrival* records[2] = {&reply.arr0, &reply.arr1};
    while (reply.arr_count < 2 && !waiting_.empty()) {
      Arrival arrival = waiting_.front();
      waiting_.erase(waiting_.begin());
      ++voq_[arrival.out_port * 4 + arrival.tclass];
      *records[reply.arr_count++] = arrival;
    }

    // egress side
    reply.egress_fc = egress_fc + freed[reply.seq & 3];
    reply.egress_empty = egress_empty;
    return reply.pack();
  }

  bool idle() const { return waiting_.empty(); }
  int cells(int out_port, int tclass) const { return voq_[out_port * 4 + tclass]; }

  int egress_fc = 0;
  std::array<int, 4> freed{};                   // CIOQ2 cumulative count per class
  bool egress_empty = false;
  int cells_sent = 0;
  int phantoms = 0;

 private:
  int rtt_;
  bool locked_ = false;
  int64_t lock_slot_ = 0;
  bool applied_[256] = {};
  std::array<int, 256> voq_;
  std::vector<Arrival> waiting_;
};

// =============================================================================
// Bench
// =============================================================================

// Model and line cards in a closed loop, with every tx word and crossbar
// configuration logged by slot.
struct Bench {
  Model model;
  int ports;
  int engines;
  std::vector<std::unique_ptr<LineCard>> cards;
  std::vector<std::vector<uint64_t>> grant_log;          // [port][slot]
  std::vector<std::vector<std::vector<Xbar>>> xbar_log;  // [slot][engine][output]
  std::vector<std::vector<Model::Grant>> commit_log;     // [slot]
  std::set<std::pair<int, int64_t>> corrupt_grant;       // (port, slot)
  std::set<std::pair<int, int64_t>> corrupt_ingress;
  std::set<std::pair<int, int64_t>> drop_ingress;

  explicit Bench(const ModelConfig& cfg)
      : model(cfg), ports(cfg.ports), engines(cfg.engines), cards(cfg.ports),
        grant_log(cfg.ports) {}

  LineCard& attach(int port, int rtt) {
    cards[port] = std::make_unique<LineCard>(rtt);
    return *cards[port];
  }

  void step() {
    int64_t slot = static_cast<int64_t>(model.slot());
    for (int port = 0; port < ports; ++port) {
      uint64_t word = model.tx_valid(port) ? model.tx_word(port) : 0;
      if (corrupt_grant.count({port, slot})) word ^= 1;
      grant_log[port].push_back(word);
    }
    std::vector<std::vector<Xbar>> xbar(engines, std::vector<Xbar>(ports));
    for (int engine = 0; engine < engines; ++engine)
      for (int out = 0; out < ports; ++out) xbar[engine][out] = model.xbar(engine, out);
    xbar_log.push_back(xbar);

    std::vector<bool> valid(ports, false);
    std::vector<uint64_t> words(ports, 0);
    for (int port = 0; port < ports; ++port) {
      if (!cards[port]) continue;
      words[port] = cards[port]->word(slot, grant_log[port]);
      valid[port] = !drop_ingress.count({port, slot});
      if (corrupt_ingress.count({port, slot})) words[port] ^= 1;
    }
    model.step(valid, words);
    commit_log.push_back(model.last_commits());
  }

  void run_until(int64_t slot) {
    while (int64_t(model.slot()) < slot) step();
  }
};

ModelConfig config(int ports = 64, int engines = 1) {
  ModelConfig cfg;
  cfg.ports = ports;
  cfg.engines = engines;
  cfg.enable = true;
  return cfg;
}

// =============================================================================
// CRC and word layout
// =============================================================================

void test_crc() {
  const char* digits = "123456789";
  check(crc16_bytes(reinterpret_cast<const uint8_t*>(digits), std::strlen(digits)) == 0x29B1,
        "crc check value");
  check(crc16(0) == 0x0E10, "crc of 48 zero bits");

  const uint64_t examples[] = {0x2A857FC0F400D3F4, 0x6400000004018B4C, 0xFF40003FFC04B47B,
                               0x2A4540000000E1B9, 0x6480000000007579, 0x0000000000000E10,
                               0x817FE00000006305};
  for (uint64_t word : examples) {
    char name[64];
    std::snprintf(name, sizeof name, "crc of worked example %016llX",
                  static_cast<unsigned long long>(word));
    check(crc_ok(word), name);
    check(!crc_ok(word ^ (uint64_t{1} << 40)), std::string(name) + " with a flipped bit");
  }

  // ingress examples
  IngressWord first;
  first.seq = 0x2A;
  first.arr_count = 2;
  first.arr0 = {5, 1};
  first.arr1 = {63, 3};
  first.snap_count = 7;
  first.status = 0b101;
  check(first.pack() == 0x2A857FC0F400D3F4, "ingress example 1 layout");

  IngressWord second;
  second.seq = 0x64;
  second.status = 0b001;
  second.marker_echo = true;
  check(second.pack() == 0x6400000004018B4C, "ingress example 2 layout");

  IngressWord third;
  third.seq = 0xFF;
  third.arr_count = 1;
  third.snap_count = 511;
  third.status = 0b111;
  third.egress_fc = 1;
  check(third.pack() == 0xFF40003FFC04B47B, "ingress example 3 layout");

  IngressWord decoded = IngressWord::unpack(0x2A857FC0F400D3F4);
  check(decoded.seq == 0x2A && decoded.arr_count == 2 && decoded.arr1.out_port == 63 &&
            decoded.arr1.tclass == 3 && decoded.snap_count == 7 && decoded.status == 5,
        "ingress example 1 decode");

  // grant examples
  GrantWord grant_a;
  grant_a.seq = 0x2A;
  grant_a.a = {true, 5, 1};
  check(grant_a.pack() == 0x2A4540000000E1B9, "grant example 1 layout");

  GrantWord marker;
  marker.seq = 0x64;
  marker.marker = true;
  check(marker.pack() == 0x6480000000007579, "grant example 2 layout");

  check(GrantWord{}.pack() == 0x0000000000000E10, "grant example 3 layout");

  GrantWord both;
  both.seq = 0x81;
  both.a = {true, 63, 3};
  both.b = {true, 0, 0};
  check(both.pack() == 0x817FE00000006305, "grant example 4 layout");
}

// =============================================================================
// Scripted bring-up
// =============================================================================

// Words are written by hand. With R = 64 and an up threshold of 8 the ports
// leave LINK_DOWN after slot 63, train on the words of slots 64 to 71 and
// send the marker in slot 72.
void test_bring_up() {
  ModelConfig cfg = config();
  Model model(cfg);
  const int64_t marker_slot = 72;

  struct Script {
    int port;
    int rtt;           // echo sampled marker_slot + rtt, 0 for never
  };
  const Script scripts[] = {{5, 10}, {6, 0}, {7, 70}, {8, 1}, {9, 64}};

  std::vector<int64_t> markers_port5;
  std::vector<int64_t> markers_port6;
  bool stale_taken = false;

  for (int64_t slot = 0; slot < 210; ++slot) {
    std::vector<bool> valid(64, false);
    std::vector<uint64_t> words(64, 0);

    for (const Script& script : scripts) {
      IngressWord word;
      int64_t echo_slot = marker_slot + script.rtt;
      if (script.rtt == 0 || slot < echo_slot) {
        word.seq = seq8(slot + 200);            // unlocked card
      } else {
        word.seq = seq8(slot - script.rtt);     // locked card
        word.marker_echo = slot == echo_slot;
        if (slot > echo_slot) word.status = 0b111;
      }
      valid[script.port] = true;
      words[script.port] = word.pack();
    }

    // stale words that must not be taken for the echo of port 5
    if (slot == 78) {
      IngressWord stale;
      stale.seq = seq8(marker_slot);
      words[5] = stale.pack();
    }
    if (slot == 79) {
      IngressWord wrong;
      wrong.seq = seq8(marker_slot + 1);
      wrong.marker_echo = true;
      words[5] = wrong.pack();
    }

    // four bad CRCs in a row on port 5
    if (slot >= 121 && slot <= 124) words[5] ^= 1;

    model.step(valid, words);

    if (GrantWord::unpack(model.tx_word(5)).marker) markers_port5.push_back(model.slot());
    if (GrantWord::unpack(model.tx_word(6)).marker) markers_port6.push_back(model.slot());

    if (slot == 62) check(model.link_state(5) == kDown, "port held down through slot 62");
    if (slot == 63) check(model.link_state(5) == kTrain, "port trains from slot 64");
    if (slot == 70) check(model.link_state(5) == kTrain, "still training after 7 words");
    if (slot == 71) {
      check(model.link_state(5) == kMarker, "marker requested after 8 good words");
      GrantWord expected;
      expected.seq = seq8(marker_slot);
      expected.marker = true;
      check(model.tx_word(5) == expected.pack(), "marker word of slot 72");
    }
    if (slot == 79) stale_taken = model.link_state(5) != kMarker;
    if (slot == 81) check(model.link_state(5) == kMarker, "no echo before slot 82");
    if (slot == 82) {
      check(model.link_state(5) == kUp, "port 5 up in the echo slot");
      check(model.rtt(5) == 10, "port 5 rtt 10");
      check(model.delay(5) == 54, "port 5 delay 54");
    }
    if (slot == 73) {
      check(model.link_state(8) == kUp && model.rtt(8) == 1, "port 8 rtt 1");
      check(model.delay(8) == 63, "port 8 delay 63");
    }
    if (slot == 136) {
      check(model.link_state(9) == kUp && model.rtt(9) == 64, "port 9 rtt 64");
      check(model.delay(9) == 0, "port 9 delay 0");
    }
    if (slot == 141) check(model.link_state(7) == kMarker, "port 7 waits for its echo");
    if (slot == 142) {
      check(model.link_state(7) == kRttErr, "port 7 rtt 70 is out of range");
      check(model.counter(7, EVENT_RTT_ERR) == 1, "port 7 RTT error counted");
    }
    if (slot == 120) {
      check(model.link_state(5) == kUp, "port 5 stays up");
      check(model.counter(5, EVENT_CRC) == 0 && model.counter(5, EVENT_SEQ) == 0 &&
                model.counter(5, EVENT_RANGE) == 0,
            "no word errors on port 5");
      check(!model.suspect(5), "port 5 not suspect");
      check(model.queue_words(5) == 0, "operation queue drained");
    }
    if (slot == 123) {
      check(model.link_state(5) == kUp, "three bad words keep the link up");
      check(model.counter(5, EVENT_CRC) == 3 && model.suspect(5), "bad words counted");
    }
    if (slot == 124) {
      check(model.link_state(5) == kDown, "fourth bad word takes the link down");
      check(model.counter(5, EVENT_LINK_DOWN) == 1, "link down counted");
      check(model.irq_status() & 1, "link down interrupt status");
    }
  }

  // down in slot 124, held through slot 188, trained on slots 189 to 196
  check(markers_port5 == std::vector<int64_t>{72, 197}, "port 5 markers before and after the flap");
  check(!stale_taken, "stale words not taken for the echo");
  check(markers_port6 == std::vector<int64_t>{72, 200}, "marker repeated 128 slots later");
}

// =============================================================================
// Arrival to grant latency
// =============================================================================

void test_latency() {
  Bench bench(config());
  LineCard& card0 = bench.attach(0, 64);
  LineCard& card1 = bench.attach(1, 64);
  LineCard& card2 = bench.attach(2, 60);
  bench.run_until(150);

  Model& model = bench.model;
  check(model.link_state(0) == kUp && model.delay(0) == 0, "input 0 up at delay 0");
  check(model.link_state(1) == kUp && model.delay(1) == 0, "input 1 up at delay 0");
  check(model.link_state(2) == kUp && model.delay(2) == 4, "input 2 up at delay 4");

  // arrival in the word of slot 150
  const int64_t arrival = 150;
  card0.arrive(1, 0);
  bench.run_until(arrival + 2);
  check(bench.commit_log[arrival].empty(), "no grant in the arrival slot");
  const auto& commits = bench.commit_log[arrival + 1];
  check(commits.size() == 1 && commits[0].in_port == 0 && commits[0].out_port == 1 &&
            commits[0].tclass == 0,
        "arrival committed by the next matching");
  check(model.image(0, 1, 0) == 0 && model.inflight(0, 1, 0) == 1, "commit moves I to N");

  bench.run_until(arrival + 70);
  GrantWord expected;
  expected.seq = seq8(arrival + 3);
  expected.a = {true, 1, 0};
  check(!has_grant(bench.grant_log[0][arrival + 2]), "no grant word at latency 2");
  check(bench.grant_log[0][arrival + 3] == expected.pack(), "grant word at latency 3");

  const Xbar& early = bench.xbar_log[arrival + 66][0][1];
  const Xbar& driven = bench.xbar_log[arrival + 67][0][1];
  check(!early.valid, "crossbar idle before R + L");
  check(driven.valid && driven.in_port == 0, "crossbar set R + L after the matching");

  check(model.inflight(0, 1, 0) == 0 && model.image(0, 1, 0) == 0, "grant resolved as applied");
  check(card0.cells_sent == 1 && card0.phantoms == 0, "cell sent without phantom");

  // latency 3 + d at delay 4
  const int64_t arrival2 = 230;
  bench.run_until(arrival2);
  card2.arrive(0, 2);
  bench.run_until(arrival2 + 10);
  check(!has_grant(bench.grant_log[2][arrival2 + 6]), "no grant word at 3 + d - 1");
  GrantWord delayed = GrantWord::unpack(bench.grant_log[2][arrival2 + 7]);
  check(delayed.a.valid && delayed.a.out_port == 0 && delayed.a.tclass == 2,
        "grant word at latency 3 + d");

  // XOFF holds the request
  const int64_t xoff_on = 250;
  const int64_t xoff_off = 260;
  bench.run_until(xoff_on);
  card1.egress_fc = 1;
  bench.step();
  check(model.xoff(1), "XOFF taken from the word");
  card0.arrive(1, 0);
  bench.run_until(xoff_off);
  card1.egress_fc = 0;
  bench.step();
  bool held = true;
  for (int64_t slot = xoff_on; slot < xoff_off; ++slot) held &= bench.commit_log[slot].empty();
  check(held, "no grant to an output under XOFF");
  check(bench.commit_log[xoff_off].size() == 1, "grant in the slot XOFF clears");
}

// =============================================================================
// Round-robin contention
// =============================================================================

void test_contention() {
  Bench bench(config());
  LineCard& card0 = bench.attach(0, 64);
  LineCard& card1 = bench.attach(1, 64);
  bench.attach(2, 64);
  bench.attach(7, 64);
  Model& model = bench.model;

  // two cells each from inputs 0 and 1 to output 2, m_141 to m_144 not diagonal
  const int64_t arrival = 140;
  bench.run_until(arrival);
  check(model.grant_pointer(0, 2) == 0, "grant pointer starts at 0");
  card0.arrive(2, 0);
  card0.arrive(2, 0);
  card1.arrive(2, 0);
  card1.arrive(2, 0);
  bench.step();

  const int winners[] = {0, 1, 0, 1};
  for (int index = 0; index < 4; ++index) {
    bench.step();
    const auto& commits = bench.commit_log[arrival + 1 + index];
    std::string label = "matching " + std::to_string(arrival + 1 + index);
    check(commits.size() == 1 && commits[0].in_port == winners[index] &&
              commits[0].out_port == 2,
          label + " grants input " + std::to_string(winners[index]));
    check(model.grant_pointer(0, 2) == winners[index] + 1,
          label + " moves the grant pointer past the winner");
    check(model.accept_pointer(0, winners[index]) == 3,
          label + " moves the accept pointer past output 2");
  }

  // m_192 is diagonal with k = 6, so output 7 starts at input 1
  const int64_t diagonal = 192;
  bench.run_until(diagonal - 1);
  card0.arrive(7, 0);
  card1.arrive(7, 0);
  bench.run_until(diagonal + 1);
  const auto& diagonal_commits = bench.commit_log[diagonal];
  check(diagonal_commits.size() == 1 && diagonal_commits[0].in_port == 1 &&
            diagonal_commits[0].out_port == 7,
        "diagonal matching starts output 7 at input 1");
  check(model.grant_pointer(0, 7) == 0, "diagonal matching leaves the grant pointer");
  bench.step();
  const auto& next_commits = bench.commit_log[diagonal + 1];
  check(next_commits.size() == 1 && next_commits[0].in_port == 0, "next matching uses the pointer");
  check(model.grant_pointer(0, 7) == 1, "pointer moves after the diagonal matching");
}

// =============================================================================
// Resolution and tiers
// =============================================================================

// Input 0 sends to output 1 at delay 0. Its grant words leave in slot s + 3
// and are reported by the ingress word of slot s + 67.
void test_resolution() {
  Bench bench(config());
  LineCard& card0 = bench.attach(0, 64);
  LineCard& card1 = bench.attach(1, 64);
  bench.attach(2, 64);
  LineCard& card3 = bench.attach(3, 64);
  Model& model = bench.model;

  // grant word lost on the way to the card
  bench.run_until(150);
  card0.arrive(1, 0);
  bench.corrupt_grant.insert({0, 153});
  bench.run_until(218);
  check(model.counter(0, EVENT_MISSED) == 1, "lost grant word resolves as missed");
  check(model.image(0, 1, 0) == 1 && model.inflight(0, 1, 0) == 0, "missed grant restores I");
  bench.step();
  check(bench.commit_log[218].size() == 1, "missed cell granted again");

  // two ingress words lost, the position is reported by status bit 2
  bench.run_until(250);
  card0.arrive(1, 0);
  bench.drop_ingress.insert({{0, 317}, {0, 318}});
  bench.run_until(320);
  check(model.counter(0, EVENT_SEQ) == 2 && model.suspect(0), "missing words counted");
  check(model.counter(0, EVENT_AMBIGUOUS) == 0 && model.counter(0, EVENT_MISSED) == 1 &&
            model.inflight(0, 1, 0) == 0,
        "status bit 2 resolves as applied");

  // three ingress words lost, the position is ambiguous
  bench.run_until(350);
  card0.arrive(1, 0);
  bench.drop_ingress.insert({{0, 417}, {0, 418}, {0, 419}});
  bench.run_until(421);
  check(model.link_state(0) == kUp, "three missing words keep the link up");
  check(model.counter(0, EVENT_AMBIGUOUS) == 1 && model.inflight(0, 1, 0) == 0 &&
            model.image(0, 1, 0) == 0,
        "unreported position resolves as applied and ambiguous");

  // arrival lost with its word, recovered by the snapshot of seq 4 in slot 580
  bench.run_until(560);
  card0.arrive(1, 0);
  bench.corrupt_ingress.insert({0, 560});
  bench.run_until(582);
  bool idle = true;
  for (int64_t slot = 561; slot <= 580; ++slot) idle &= bench.commit_log[slot].empty();
  check(model.counter(0, EVENT_CRC) == 1, "corrupted word counted");
  check(idle, "lost arrival not granted before its snapshot");
  check(bench.commit_log[581].size() == 1, "snapshot restores the lost arrival");

  // class 0 beats a weighted class at the grant step
  bench.run_until(650);
  card0.arrive(2, 1);
  card1.arrive(2, 0);
  check(model.grant_pointer(0, 2) == 0, "output 2 pointer at input 0");
  bench.run_until(653);
  const auto& strict = bench.commit_log[651];
  const auto& weighted = bench.commit_log[652];
  check(strict.size() == 1 && strict[0].in_port == 1 && strict[0].tclass == 0,
        "tier 0 granted first");
  check(weighted.size() == 1 && weighted[0].in_port == 0 && weighted[0].tclass == 1,
        "weighted class granted next");

  // class 1 of output 2 spent by m_701, so m_702 keeps only class 2 in the
  // first iteration although the pointer favours input 3
  bench.run_until(700);
  card1.arrive(2, 1);
  card1.arrive(2, 1);
  card3.arrive(2, 1);
  card0.arrive(2, 2);
  check(model.grant_pointer(0, 2) == 1 && model.deficit(0, 2, 1) == 1 && model.deficit(0, 2, 2) == 1,
        "output 2 pointer at input 1, deficits full");
  bench.run_until(703);
  const auto& spend = bench.commit_log[701];
  const auto& reduced = bench.commit_log[702];
  check(spend.size() == 1 && spend[0].in_port == 1 && spend[0].tclass == 1,
        "pointer picks input 1 while both classes have deficit");
  check(reduced.size() == 1 && reduced[0].in_port == 0 && reduced[0].tclass == 2,
        "reduced matrix prefers the class with deficit");
  check(model.deficit(0, 2, 1) == 1 && model.deficit(0, 2, 2) == 1, "deficits refilled once spent");
  check(card0.phantoms == 0 && card1.phantoms == 0 && card3.phantoms == 0, "no phantom grants");
}

// =============================================================================
// Change of R
// =============================================================================

// R = 8 differs from the reset value, so the change waits for 130 slots
// without a port in LINK_UP (slots 0 to 129) and the ports train from slot 131.
void test_rtt_change() {
  ModelConfig cfg = config();
  cfg.rtt_max = 8;
  Bench bench(cfg);
  LineCard& card0 = bench.attach(0, 8);
  bench.attach(1, 8);
  Model& model = bench.model;

  check(model.r_pending() && model.rtt_applied() == 64, "R change pending after reset");
  bench.run_until(129);
  check(model.r_pending() && model.link_state(0) == kDown, "ports held while R is pending");
  bench.step();
  check(!model.r_pending() && model.rtt_applied() == 8, "R applied after 130 quiet slots");
  check(model.link_state(0) == kDown, "still down in the slot R is applied");
  bench.step();
  check(model.link_state(0) == kTrain, "training once R is applied");

  // 8 words from slot 131, marker in slot 139, echo in slot 147
  bench.run_until(147);
  check(model.link_state(0) == kMarker, "waiting for the echo");
  bench.step();
  check(model.link_state(0) == kUp && model.rtt(0) == 8 && model.delay(0) == 0,
        "up at rtt 8, delay 0");

  const int64_t arrival = 160;
  bench.run_until(arrival);
  card0.arrive(1, 1);
  bench.run_until(arrival + 12);
  check(has_grant(bench.grant_log[0][arrival + 3]), "grant at latency 3 under R = 8");
  const Xbar& driven = bench.xbar_log[arrival + 1 + 2 + 8][0][1];
  check(driven.valid && driven.in_port == 0, "crossbar R + L = 10 slots after the matching");

  // a new R takes every port down until 130 quiet slots have passed
  const int64_t change = 200;
  bench.run_until(change);
  cfg.rtt_max = 16;
  model.set_config(cfg);
  bench.step();
  check(model.link_state(0) == kDown && model.link_state(1) == kDown, "pending R takes ports down");
  check(model.counter(0, EVENT_LINK_DOWN) == 1, "link down counted");
  bench.run_until(change + 129);
  check(model.r_pending(), "pending through 129 quiet slots");
  bench.step();
  check(!model.r_pending() && model.rtt_applied() == 16, "applied after 130 quiet slots");
}

// =============================================================================
// CIOQ2 ordering
// =============================================================================

// The echo starts an audit on every class of the output. It ends 130 slots
// later on the first word that reports the class empty. Two cells that
// arrive in one word are taken by m_A and m_B of the next slot and leave in
// one grant word.
void test_cioq2() {
  Bench bench(config(64, 2));
  LineCard& card0 = bench.attach(0, 64);
  LineCard& card1 = bench.attach(1, 64);
  card0.egress_empty = true;
  card1.egress_empty = true;
  Model& model = bench.model;

  bench.run_until(137);
  check(model.link_state(1) == kUp && model.audit(1, 0) == 1 && model.credit(1, 0) == 0,
        "audit masks the output at bring-up");
  bench.run_until(266);
  check(model.audit(1, 2) == 1, "audit masked for 130 slots");
  bench.run_until(280);
  bool released = true;
  for (int tclass = 0; tclass < 4; ++tclass)
    released &= model.audit(1, tclass) == 0 && model.credit(1, tclass) == 128;
  check(released, "audit ends with the credit at capacity");

  const int64_t arrival = 300;
  bench.run_until(arrival);
  card0.arrive(1, 0);
  card0.arrive(1, 0);
  bench.run_until(arrival + 8);

  const auto& first = bench.commit_log[arrival + 1];
  const auto& second = bench.commit_log[arrival + 2];
  check(bench.commit_log[arrival].empty(), "arrivals served after engine B sampled");
  check(first.size() == 1 && first[0].engine == 0 && first[0].in_port == 0,
        "engine A takes the first cell");
  check(second.size() == 1 && second[0].engine == 1 && second[0].in_port == 0,
        "engine B takes the second cell");
  check(model.credit(1, 0) == 126, "each commit consumes a credit");

  GrantWord expected;
  expected.seq = seq8(arrival + 3);
  expected.a = {true, 1, 0};
  expected.b = {true, 1, 0};
  check(bench.grant_log[0][arrival + 3] == expected.pack(), "grants A and B in one word");
}

// =============================================================================
// CIOQ2 credits
// =============================================================================

// Capacity 3 at output 1. Returns gathered in slot s are added after m_A of
// slot s + 1 has sampled, so the first matching to see them is m_B of s + 1.
// Ingress words of card 1 report class (slot - 64) mod 4.
void test_credit() {
  ModelConfig cfg = config(64, 2);
  cfg.credit_cap = 3;
  Bench bench(cfg);
  LineCard& card0 = bench.attach(0, 64);
  LineCard& card1 = bench.attach(1, 64);
  card0.egress_empty = true;
  card1.egress_empty = true;
  Model& model = bench.model;

  bench.run_until(280);
  bool full = true;
  for (int tclass = 0; tclass < 4; ++tclass) full &= model.credit(1, tclass) == 3;
  check(full, "audit end sets the capacity");

  // four cells against three credits
  bench.run_until(300);
  for (int cell = 0; cell < 4; ++cell) card0.arrive(1, 0);
  bench.run_until(308);
  size_t granted = 0;
  for (int64_t slot = 300; slot < 308; ++slot) granted += bench.commit_log[slot].size();
  check(granted == 3 && model.credit(1, 0) == 0 && model.image(0, 1, 0) == 1,
        "three credits, three grants");

  // one return in slot 308
  card1.freed[0] = 1;
  bench.step();
  check(model.credit(1, 0) == 0 && model.credit_returns(1, 0) == 1, "return gathered, not added");
  bench.step();
  check(model.credit(1, 0) == 1 && bench.commit_log[309].empty(),
        "return added after engine A sampled");
  check((model.credit_read(1) & 0xFF) == 0, "CREDIT read in phase 4 is taken before the return is added");
  bench.step();
  const auto& late = bench.commit_log[310];
  check(late.size() == 1 && late[0].engine == 1 && late[0].in_port == 0 && model.credit(1, 0) == 0,
        "engine B of the next slot takes the credit");

  // returns above the capacity
  bench.run_until(314);
  card1.freed[2] = 4;
  bench.run_until(316);
  check(model.credit(1, 2) == 3 && model.counter(1, EVENT_CREDIT) == 1 &&
            model.counter(0, EVENT_CREDIT) == 0,
        "sum above the capacity clipped and counted");

  // X granted in word 403 is ambiguous, Y in word 413 is missed
  bench.run_until(400);
  card0.arrive(1, 1);
  bench.run_until(410);
  card0.arrive(1, 1);
  bench.drop_ingress.insert({{0, 467}, {0, 468}, {0, 469}});
  bench.corrupt_grant.insert({0, 413});
  bench.run_until(470);
  check(model.credit(1, 1) == 1 && model.audit(1, 1) == 0, "two credits of class 1 consumed");
  bench.step();
  check(model.audit(1, 1) == 1 && model.credit(1, 1) == 0 &&
            model.counter(0, EVENT_AMBIGUOUS) == 1,
        "ambiguous resolution starts an audit at credit 0");
  check(((model.credit_read(1) >> 8) & 0xFF) == 1 && (model.port_status_read(1) & 0xF00) == 0,
        "audit started in the window shows from the next read slot");
  bench.run_until(478);
  check(model.counter(0, EVENT_MISSED) == 1 && model.credit_returns(1, 1) == 1,
        "missed return gathered during the audit");
  bench.step();
  check(model.credit(1, 1) == 0 && model.counter(1, EVENT_CREDIT) == 1,
        "return discarded for a class in audit");

  // masked for 130 slots, ended by the class 1 report of slot 601
  bench.run_until(601);
  check(model.audit(1, 1) != 0 && model.credit(1, 1) == 0, "class masked through slot 600");
  bench.step();
  const auto& regrant = bench.commit_log[601];
  check(model.audit(1, 1) == 0 && regrant.size() == 1 && regrant[0].tclass == 1 &&
            model.credit(1, 1) == 2,
        "audit ends at the capacity and the missed cell is granted again");
}

// Input 0 at RTT 8 holds its grants 56 slots in the delay line. A forced
// down in slot 305 cancels the grant of m_301 in slot 358, where its word
// would have been built. The sweep reads row 3, output 1 classes 2 and 3, in
// phase 3 of slot 320 and finds N = 1, so the audit starts in slot 321 and
// the cancelled credit is discarded.
void test_credit_cancel() {
  ModelConfig cfg = config(64, 2);
  cfg.credit_cap = 3;
  Bench bench(cfg);
  LineCard& card0 = bench.attach(0, 8);
  LineCard& card1 = bench.attach(1, 64);
  card1.egress_empty = true;
  Model& model = bench.model;

  bench.run_until(300);
  check(model.delay(0) == 56 && model.credit(1, 3) == 3, "input 0 at delay 56, output 1 open");
  card0.arrive(1, 3);
  bench.run_until(305);
  check(bench.commit_log[301].size() == 1 && model.credit(1, 3) == 2, "grant of m_301 committed");

  cfg.force_down.assign(64, false);
  cfg.force_down[0] = true;
  model.set_config(cfg);
  bench.step();
  check(model.link_state(0) == kDown && model.credit(1, 3) == 2 && model.audit(1, 3) == 0,
        "no audit in the slot of the down");

  // sweep audit
  bench.run_until(321);
  check(model.audit(1, 3) == 0 && model.credit(1, 3) == 2, "row 3 not yet acted on in slot 320");
  bench.step();
  check(model.audit(1, 3) == 1 && model.credit(1, 3) == 0,
        "delay-line grant found by the sweep starts an audit in slot 321");

  // cancel during the audit
  bench.run_until(358);
  check(model.grant_returns(1, 3) == 0, "record not cancelled before the slot of its word");
  bench.step();
  check(model.credit_returns(1, 3) == 1 && model.grant_returns(1, 3) == 1,
        "cancelled record gathered in the slot of its word");
  bench.step();
  check(model.credit(1, 3) == 0 && model.counter(1, EVENT_CREDIT) == 0,
        "cancelled credit discarded during the audit");

  // class 3 reported in slot 451, 130 slots after the start
  bench.run_until(451);
  check(model.audit(1, 3) != 0, "class masked through slot 450");
  bench.step();
  check(model.audit(1, 3) == 0 && model.credit(1, 3) == 3, "audit ends at the capacity");
}

// Input 0 gets five cells while it is disabled, four of class 1 and one of
// class 2 for output 1, where the quanta are 2 and 1. Every deficit is full
// when it is enabled for m_310. Each engine spends its own class 1 deficit
// twice, so m_B_311 still presents class 1 although both engines together
// have charged it four times. With one shared set it would present class 2.
void test_engine_deficits() {
  ModelConfig cfg = config(64, 2);
  cfg.quantum.assign(64, {0, 1, 1, 1});
  cfg.quantum[1] = {0, 2, 1, 1};
  Bench bench(cfg);
  LineCard& card0 = bench.attach(0, 64);
  LineCard& card1 = bench.attach(1, 64);
  card0.egress_empty = true;
  card1.egress_empty = true;
  Model& model = bench.model;

  bench.run_until(290);
  cfg.port_enable.assign(64, true);
  cfg.port_enable[0] = false;
  model.set_config(cfg);
  bench.run_until(300);
  for (int cell = 0; cell < 4; ++cell) card0.arrive(1, 1);
  card0.arrive(1, 2);
  bench.run_until(310);
  check(model.image(0, 1, 1) == 4 && model.image(0, 1, 2) == 1 && bench.commit_log[309].empty(),
        "cells held while input 0 is disabled");
  check(model.deficit(0, 1, 1) == 2 && model.deficit(1, 1, 1) == 2 && model.deficit(0, 1, 2) == 1 &&
            model.deficit(1, 1, 2) == 1,
        "both sets refilled while no class is eligible");

  cfg.port_enable[0] = true;
  model.set_config(cfg);
  bench.run_until(314);

  auto granted = [&](int64_t slot, int engine, int tclass) {
    for (const Model::Grant& grant : bench.commit_log[slot])
      if (grant.engine == engine) return grant.in_port == 0 && grant.tclass == tclass;
    return false;
  };
  check(granted(310, 0, 1) && bench.commit_log[310].size() == 1, "m_A_310 takes class 1");
  check(granted(311, 1, 1) && granted(311, 0, 1), "m_B_310 and m_A_311 take class 1");
  check(granted(312, 1, 1), "m_B_311 presents class 1 on its own deficit");
  check(granted(312, 0, 2), "m_A_312 turns to class 2 with its class 1 deficit spent");
  check(bench.commit_log[313].empty(), "m_B_312 finds class 2 taken");
  check(model.deficit(0, 1, 1) == 2 && model.deficit(0, 1, 2) == 1,
        "engine A set refilled after m_A_312 spends class 2");
  check(model.deficit(1, 1, 1) == 0 && model.deficit(1, 1, 2) == 1,
        "engine B set left at its own charges");
}

// Input 0 is forced down in slot 340 with three grants in its bank:
// - (1, 0) of m_301, whose grant word of slot 303 was lost, row 2 read in
//   phase 2 of slot 352,
// - (19, 1) of m_321, departed in slot 323, row 38 read in phase 6 of
//   slot 340,
// - (5, 0) of m_A_339, committed in the slot before the down and cancelled.
// Input 2 is forced down in slot 354 with a departed grant to (1, 0), and its
// sweep reads row 2 again in slot 368, which restarts the audit.
void test_sweep() {
  ModelConfig cfg = config(64, 2);
  Bench bench(cfg);
  LineCard& card0 = bench.attach(0, 64);
  LineCard& card2 = bench.attach(2, 64);
  LineCard& card1 = bench.attach(1, 64);
  card1.egress_empty = true;
  bench.attach(5, 64).egress_empty = true;
  bench.attach(19, 64).egress_empty = true;
  Model& model = bench.model;

  // grants in flight
  bench.run_until(300);
  card0.arrive(1, 0);
  bench.corrupt_grant.insert({0, 303});
  bench.run_until(320);
  card0.arrive(19, 1);
  card2.arrive(1, 0);
  bench.run_until(338);
  card0.arrive(5, 0);
  bench.run_until(340);
  check(model.inflight(0, 1, 0) == 1 && model.inflight(0, 19, 1) == 1 &&
            model.inflight(0, 5, 0) == 1 && model.inflight(2, 1, 0) == 1,
        "sweep: four grants in flight");
  check(model.credit(1, 0) == 126 && model.credit(19, 1) == 127 && model.credit(5, 0) == 127,
        "sweep: credits consumed");

  cfg.force_down.assign(64, false);
  cfg.force_down[0] = true;
  model.set_config(cfg);
  bench.step();
  check(model.link_state(0) == kDown && model.audit(19, 1) == 0, "sweep: no audit in slot 340");

  // row 38 read in slot 340
  bench.step();
  check(model.audit(19, 1) == 1 && model.credit(19, 1) == 0, "sweep: row 38 acted on in slot 341");
  check(model.audit(5, 0) == 0 && model.credit(5, 0) == 128,
        "sweep: commit of m_A_339 not seen, its credit comes back by the cancel");

  // row 2 read in slot 352, with a return above the capacity reported in it
  bench.run_until(352);
  check(model.audit(1, 0) == 0 && model.credit(1, 0) == 126, "sweep: row 2 not yet acted on");
  card1.freed[0] = 3;
  bench.step();
  check(model.credit_returns(1, 0) == 3 && model.audit(1, 0) == 0,
        "sweep: egress return of slot 352 gathered");
  bench.step();
  check(model.audit(1, 0) == 1 && model.credit(1, 0) == 0 && model.counter(1, EVENT_CREDIT) == 0,
        "sweep: audit started in slot 353 before the returns are added");

  // second sweep, input 2 down in slot 354
  cfg.force_down[2] = true;
  model.set_config(cfg);
  bench.run_until(369);
  check(model.link_state(2) == kDown && model.audit(1, 0) == 1, "sweep: second input down");
  bench.step();
  check(model.audit(1, 0) == 1 && model.credit(1, 0) == 0, "sweep: row 2 read again in slot 368 restarts the audit");
  check(model.audit(5, 0) == 0, "sweep: output 5 never audited");

  // without the restart the class 0 word of slot 484 would end the audit
  bench.run_until(499);
  check(model.audit(1, 0) == 1, "sweep: restarted audit masked through slot 498");
  bench.run_until(500);
  check(model.audit(1, 0) == 2, "sweep: restarted audit waits for a class 0 word");
  bench.step();
  check(model.audit(1, 0) == 0 && model.credit(1, 0) == 128, "sweep: credit restored at slot 500");
  check(model.audit(19, 1) == 0 && model.credit(19, 1) == 128, "sweep: output 19 credit restored");
}

// =============================================================================
// Loaded run
// =============================================================================

// Every port is looped through a line card with its own RTT. The run checks
// the matchings, the grant words and crossbar against the commits, that
// every cell meets its crossbar configuration, that no grant is a phantom
// and that every cell is delivered.
void test_loaded() {
  std::mt19937 random(7);
  ModelConfig cfg = config();
  cfg.quantum.resize(64);
  for (auto& quanta : cfg.quantum)
    for (int tclass = 1; tclass < 4; ++tclass) quanta[tclass] = 1 + int(random() % 3);
  Bench bench(cfg);
  Model& model = bench.model;

  std::vector<int> rtt(64);
  for (int port = 0; port < 64; ++port) {
    rtt[port] = 1 + int(random() % 64);
    bench.attach(port, rtt[port]);
  }

  const int64_t traffic_start = 200;
  const int64_t traffic_end = 2200;
  const int64_t end = 3000;
  int arrivals = 0;
  bench.run_until(traffic_start);
  bool all_up = true;
  for (int port = 0; port < 64; ++port)
    all_up &= model.link_state(port) == kUp && model.delay(port) == 64 - rtt[port];
  check(all_up, "loaded run: every port up at its delay");

  while (int64_t(model.slot()) < end) {
    if (int64_t(model.slot()) < traffic_end) {
      for (int port = 0; port < 64; ++port) {
        if (random() % 100 < 85) {
          bench.cards[port]->arrive(int(random() % 64), int(random() % 4));
          ++arrivals;
        }
      }
    }
    bench.step();
  }

  bool legal = true;
  for (const auto& commits : bench.commit_log) {
    std::set<int> inputs;
    std::set<int> outputs;
    for (const auto& grant : commits)
      legal &= inputs.insert(grant.in_port).second && outputs.insert(grant.out_port).second;
  }
  check(legal, "loaded run: every matching is legal");

  bool words_ok = true;
  bool grants_ok = true;
  bool xbar_ok = true;
  bool aligned = true;
  for (int64_t slot = traffic_start; slot < end - 70; ++slot) {
    std::vector<int> xbar_in(64, -1);
    for (const auto& grant : bench.commit_log[slot - 2 - 64]) xbar_in[grant.out_port] = grant.in_port;
    for (int out = 0; out < 64; ++out) {
      const Xbar& entry = bench.xbar_log[slot][0][out];
      xbar_ok &= entry.valid == (xbar_in[out] >= 0) && (!entry.valid || entry.in_port == xbar_in[out]);
    }

    for (int port = 0; port < 64; ++port) {
      uint64_t word = bench.grant_log[port][slot];
      GrantWord fields = GrantWord::unpack(word);
      words_ok &= crc_ok(word) && fields.seq == seq8(slot) && !fields.b.valid;

      GrantField expected;
      for (const auto& grant : bench.commit_log[slot - 2 - model.delay(port)])
        if (grant.in_port == port) expected = {true, grant.out_port, grant.tclass};
      grants_ok &= fields.a.valid == expected.valid &&
                   (!expected.valid || (fields.a.out_port == expected.out_port &&
                                        fields.a.tclass == expected.tclass));

      if (fields.a.valid) {
        const Xbar& entry = bench.xbar_log[slot + rtt[port]][0][fields.a.out_port];
        aligned &= entry.valid && entry.in_port == port;
      }
    }
  }
  check(words_ok, "loaded run: grant words sealed and numbered");
  check(grants_ok, "loaded run: grant words carry the commits at each delay");
  check(xbar_ok, "loaded run: crossbar carries the commits R + L later");
  check(aligned, "loaded run: cells meet their crossbar configuration");

  int sent = 0;
  int phantoms = 0;
  bool drained = true;
  bool counters_clear = true;
  for (int port = 0; port < 64; ++port) {
    LineCard& card = *bench.cards[port];
    sent += card.cells_sent;
    phantoms += card.phantoms;
    drained &= card.idle() && model.link_state(port) == kUp;
    for (int out = 0; out < 64; ++out)
      for (int tclass = 0; tclass < 4; ++tclass)
        drained &= card.cells(out, tclass) == 0 && model.image(port, out, tclass) == 0 &&
                   model.inflight(port, out, tclass) == 0;
    for (int event = 0; event < EVENT_COUNT; ++event)
      counters_clear &= model.counter(port, Event(event)) == 0;
  }
  check(phantoms == 0, "loaded run: no phantom grant");
  check(sent == arrivals, "loaded run: every cell granted");
  check(drained, "loaded run: VOQs and image drained");
  check(counters_clear, "loaded run: no error events");
}

// =============================================================================
// Register file
// =============================================================================

void test_registers() {
  check(Registers(64, 1).build_id() == 0x4C100164 && Registers(64, 2).build_id() == 0x4C100264 &&
            Registers(8, 1).build_id() == 0x4C100108 && Registers(8, 2).build_id() == 0x4C100208,
        "BUILD_ID of release 1.0 for every build");

  Registers regs(8, 2);
  ModelConfig cfg = config(8, 2);
  Model model(cfg);

  // address map
  check(regs.type(0x0002) == REG_UNMAPPED && regs.type(0x0024) == REG_UNMAPPED &&
            regs.type(0x1034) == REG_UNMAPPED && regs.type(0x1200) == REG_UNMAPPED &&
            regs.type(0x11C0) == REG_RW && regs.type(0x11CC) == REG_RO && regs.type(0x11F0) == REG_RC,
        "map of an 8-port build");

  // every lane low
  bool quiet = true;
  for (uint32_t address : {0x00u, 0x04u, 0x08u, 0x0Cu, 0x10u, 0x14u, 0x18u, 0x1Cu, 0x20u, 0x1000u, 0x1004u,
                           0x1008u, 0x100Cu, 0x1010u, 0x1030u, 0x11F0u}) {
    const RegisterWrite write = regs.decode(address, 0xFFFFFFFFu, 0, cfg);
    quiet &= !write.error && !write.control && !write.irq_enable && write.irq_clear == 0 &&
             write.counter_port < 0 && !write.image_select && !write.image_read;
  }
  check(quiet, "write with every strobe low has no effect at a mapped address");
  check(regs.decode(0x0024, 0, 0, cfg).error && regs.decode(0x1200, 0, 0, cfg).error,
        "write with every strobe low at an unmapped address answers pslverr");

  // lanes by register type
  const RegisterWrite ctrl_low = regs.decode(REG_CTRL, 0x00000000, 0x1, cfg);
  check(!ctrl_low.error && ctrl_low.control && !ctrl_low.cfg.enable && ctrl_low.cfg.rtt_max == 64,
        "CTRL lane 0 alone writes enable and keeps R");
  check(regs.decode(REG_CTRL, 0x00000001, 0x2, cfg).error, "CTRL lane 1 with R of 0 answers pslverr");
  check(regs.decode(REG_IRQ_STATUS, 0x7, 0xE, cfg).irq_clear == 0 &&
            regs.decode(REG_IRQ_STATUS, 0x7, 0x1, cfg).irq_clear == 0x7,
        "IRQ_STATUS clears with lane 0 only");
  const uint32_t counter = REG_PORT_BASE + 3 * REG_PORT_SIZE + PORT_REG_COUNT + 4;
  check(regs.decode(counter, 0, 0xC, cfg).counter_port < 0 && regs.decode(counter, 0, 0x2, cfg).counter_port == 3 &&
            regs.decode(counter, 0, 0x2, cfg).counter_event == EVENT_RANGE,
        "counter clears with lane 0 or 1");
  const RegisterWrite quantum = regs.decode(REG_PORT_BASE + PORT_REG_QUANTUM, 0x00000F00, 0x2, cfg);
  check(quantum.control && quantum.cfg.quantum[0][3] == 15 && quantum.cfg.quantum[0][1] == 1,
        "QUANTUM lane 1 writes class 3 only");

  // image selection by lanes
  RegisterWrite select = regs.decode(REG_IMG_SEL, 0x00001D05, 0xF, cfg);
  regs.apply(select);
  select = regs.decode(REG_IMG_SEL, 0x0000FF2A, 0x1, cfg);
  check(select.image_read && select.image_select_bits == 0x00001D2A, "IMG_SEL lane 0 writes the input and starts a read");
  select = regs.decode(REG_IMG_SEL, 0x00002A00, 0xC, cfg);
  check(!select.image_read && select.image_select_bits == 0x00001D05, "IMG_SEL lanes 2 and 3 start no read");
  check(regs.image_in_range(0x00001D05) && !regs.image_in_range(0x00001D08) && !regs.image_in_range(0x00002A01),
        "selection out of range by input and by output");

  // image read of an out-of-range selection
  regs.apply(regs.decode(REG_IMG_SEL, 0x00002A01, 0xF, cfg));
  regs.image_observe(model);
  check(regs.image_check(0x00000000) == Registers::IMAGE_WAITING &&
            regs.image_check(0x80000000) == Registers::IMAGE_RIGHT &&
            regs.image_check(0x80000000) == Registers::IMAGE_RIGHT,
        "out-of-range read completes with valid and zero counts");
  regs.apply(regs.decode(REG_IMG_SEL, 0x00000005, 0, cfg));
  check(regs.image_check(0x80000000) == Registers::IMAGE_RIGHT && regs.image_select() == 0x00002A01,
        "IMG_SEL with no strobe leaves the selection and IMG_DATA");

  // IQ64 has no credits or audits
  Bench bench(config(8, 1));
  bench.attach(1, 8);
  bench.run_until(200);
  check(bench.model.link_state(1) == kUp && bench.model.credit_read(1) == 0 &&
            (bench.model.port_status_read(1) & 0xF00) == 0 && (bench.model.port_status_read(1) & 7) == kUp,
        "IQ64 reads CREDIT and the audit field as zero");

  // r and delay outside LINK_UP: 0 before the first echo, the r of an echo
  // out of range with no delay
  Registers iq_regs(8, 1);
  ModelConfig short_r = config(8, 1);
  short_r.rtt_max = 16;
  Bench rtt_bench(short_r);
  rtt_bench.attach(1, 8);
  rtt_bench.attach(2, 20);
  rtt_bench.run_until(200);
  const RegisterValue silent = iq_regs.value(REG_PORT_BASE + 3 * REG_PORT_SIZE + PORT_REG_STATUS, short_r, rtt_bench.model);
  const RegisterValue above = iq_regs.value(REG_PORT_BASE + 2 * REG_PORT_SIZE + PORT_REG_STATUS, short_r, rtt_bench.model);
  check(silent.mask == 0xFFFFFFFFu && (silent.value & 0x3F7F0000u) == 0 && (silent.value & 7) != kUp,
        "PORT_STATUS of a port that never echoed reads r 0 and delay 0 under a full mask");
  check(above.mask == 0xFFFFFFFFu && (above.value & 7) == kRttErr && ((above.value >> 16) & 0x7F) == 20 &&
            ((above.value >> 24) & 0x3F) == 0,
        "PORT_STATUS after an echo above R reads that r with delay 0 under a full mask");
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main() {
  test_crc();
  test_bring_up();
  test_latency();
  test_contention();
  test_resolution();
  test_rtt_change();
  test_cioq2();
  test_credit();
  test_credit_cancel();
  test_engine_deficits();
  test_sweep();
  test_loaded();
  test_registers();
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
