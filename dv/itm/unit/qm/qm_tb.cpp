// =============================================================================
// qm_tb.cpp : lps_itm_qm unit testbench with its own queue model
// =============================================================================
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <type_traits>
#include <vector>

#include "Vqm_dut.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kVoqs         = QM_VOQS;
constexpr int kPages        = QM_PAGES;
constexpr int kRecords      = QM_RECORDS;
constexpr int kGrants       = QM_GRANTS;
constexpr int kWriteCells   = 8;      // write buffer cells of the test configuration
constexpr int kPageCells    = 16;
constexpr int kSegDataMax   = 236;
constexpr int kSlotCycles   = 8;
constexpr int kCellsW       = 19;
constexpr int kAlphaW       = 4;
constexpr int kAlphaMax     = 8;
constexpr int kOrderFree    = 16;     // cycles in which a release may or may not be seen
constexpr int kHistory      = 17;     // cycles of page counts a window read may show
constexpr int kDeltaCycles  = 4;      // cycles whose changes a status output may show in any order
constexpr int kFreeKey      = -1;     // key of the free count in the change log
constexpr int kFlocLatency  = 4;
constexpr int kFlocStuck    = 16;
constexpr int kWdescStuck   = 64;
constexpr int kPageWait     = 32;     // ready cycles a close that needs a new page may wait
constexpr int kBuildSlack   = 16;
constexpr int kQuiet        = 4;      // cycles without a request after a settings change
constexpr int kReleasePhase = 0;
constexpr int kPopPhase     = 5;
constexpr int kReports      = 3;      // printed findings of each check
constexpr int kDrainCycles  = 4000;   // closing cycles without requests, every queue emptied
constexpr int kDrainLimit   = 40000;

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

 private:
  uint64_t state_;
};

uint64_t name_hash(const std::string& text) {
  uint64_t hash = 1469598103934665603ull;
  for (unsigned char c : text) hash = (hash ^ c) * 1099511628211ull;
  return hash;
}

template <class Signal>
void put_bits(Signal& signal, int low, int width, uint64_t value) {
  for (int n = 0; n < width; ++n) {
    const int bit = low + n;
    const bool one = (value >> n) & 1u;
    if constexpr (std::is_integral_v<Signal>) {
      const Signal mask = Signal(1) << bit;
      signal = one ? (signal | mask) : (signal & ~mask);
    } else {
      const uint32_t mask = 1u << (bit % 32);
      signal[bit / 32] = one ? (signal[bit / 32] | mask) : (signal[bit / 32] & ~mask);
    }
  }
}

int packet_cells(int length) { return (length + kSegDataMax - 1) / kSegDataMax; }
int packet_pages(int cells) { return (cells > 0) + (cells > 16) + (cells > 32); }

// =============================================================================
// Sequences
// =============================================================================

struct Sequence {
  std::string name;
  std::string situation;
  int cycles = 60000;
  std::vector<int> dram_pages = {kPages};
  int reset_every = 0;
  double request_share = 0.3;    // chance of a request in an idle cycle
  bool burst = false;            // a request may follow a predicted refusal at once
  int length_low = 64;
  int length_high = 9216;
  double small_share = 0.5;
  std::vector<int> voqs;         // empty for all
  double sweep_share = 0.02;     // sweep close of an idle open cell per cycle
  double early_share = 0.4;      // early close after an end
  double release_share = 0.7;    // release per slot
  int hold_period = 0;           // slots with and without releases, 0 for none
  double pop_share = 0.9;        // pops per slot
  int pop_hold_period = 0;
  double fetch_share = 0.5;
  double wdesc_ready_share = 0.9;
  int response_low = 2;
  int response_high = 40;
  double error_share = 0.05;
  int settings_every = 0;        // cycles between settings changes, 0 for fixed
  int alpha = 4;
  int cap = (1 << kCellsW) - 1;
  int reserve = 0;
  bool alpha_sweep = false;
  bool keep_tails = false;       // every VOQ keeps a partly used tail page
  std::vector<std::string> targets;
};

std::vector<Sequence> make_sequences() {
  std::vector<Sequence> list;
  Sequence s;

  s = Sequence{};
  s.name = "build-sizes-amber";
  s.situation = "Core reset every 4,000 to 12,000 cycles with 1 to 64 pages";
  s.cycles = 80000;
  s.dram_pages = {1, 64, 2, 17, 63, 16, 5};
  s.reset_every = 8000;
  s.targets = {"BUILDS", "ADMIT", "REFUSE", "PAGE_REUSE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "random-traffic-basalt";
  s.situation = "Random packets of every size over all VOQs with default settings";
  s.targets = {"ADMIT", "REFUSE", "PAGE_REUSE", "PAGE_FOLLOW", "POP_TWO", "WRITE_ERROR", "RELEASE_TWO",
               "RELEASE_SAME_VOQ"};
  list.push_back(s);

  s = Sequence{};
  s.name = "admission-pressure-cedar";
  s.situation = "Releases held for long periods, settings changed every 600 cycles";
  s.cycles = 80000;
  s.hold_period = 150;
  s.settings_every = 600;
  s.targets = {"ADMIT", "REFUSE_RESERVE", "REFUSE_CAP", "REFUSE_ALPHA", "PAGE_REUSE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "page-churn-dune";
  s.situation = "Eight pages cycled through many short packets and fast releases";
  s.dram_pages = {8};
  s.voqs = {1, 2, 6};
  s.small_share = 0.2;
  s.length_high = 3000;
  s.release_share = 1.0;
  s.fetch_share = 0.9;
  s.targets = {"ADMIT", "REFUSE", "PAGE_REUSE", "PAGE_FOLLOW", "RELEASE_TWO", "RELEASE_SAME_VOQ"};
  list.push_back(s);

  s = Sequence{};
  s.name = "record-full-ibis";
  s.situation = "Records left in the queue for long periods, so record_room drops";
  s.pop_hold_period = 120;
  s.request_share = 0.6;
  s.small_share = 0.9;
  s.length_high = 600;
  s.response_high = 10;
  s.targets = {"RECORD_FULL", "POP_TWO", "ADMIT"};
  list.push_back(s);

  s = Sequence{};
  s.name = "fetch-follow-kestrel";
  s.situation = "Three VOQs with long lists, fetches in every cycle";
  s.voqs = {0, 13, 31};
  s.small_share = 0.1;
  s.fetch_share = 1.0;
  s.hold_period = 60;
  s.targets = {"PAGE_FOLLOW", "FLOC_BACK_TO_BACK", "ADMIT"};
  list.push_back(s);

  s = Sequence{};
  s.name = "wdesc-backpressure-heron";
  s.situation = "wdesc_ready high in 30 % of cycles, long write responses";
  s.wdesc_ready_share = 0.3;
  s.response_high = 150;
  s.request_share = 0.6;
  s.targets = {"WDESC_WAIT", "ADMIT", "PAGE_REUSE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "alpha-sweep-plover";
  s.situation = "Alpha codes 0 to 8 in turn with few free pages";
  s.cycles = 90000;
  s.alpha_sweep = true;
  s.settings_every = 2000;
  s.hold_period = 200;
  s.dram_pages = {24};
  s.voqs = {0, 1, 2, 3, 9, 14, 19, 28};
  s.targets = {"REFUSE_ALPHA", "ADMIT", "ALPHA_ALL"};
  list.push_back(s);

  s = Sequence{};
  s.name = "admission-burst-tern";
  s.situation = "Requests in consecutive cycles after refusals, small reserve margins";
  s.burst = true;
  s.request_share = 0.9;
  s.hold_period = 100;
  s.dram_pages = {12};
  s.voqs = {4, 5, 22};
  s.reserve = 2;
  s.targets = {"REFUSE", "BACK_TO_BACK_REQUEST", "ADMIT"};
  list.push_back(s);

  s = Sequence{};
  s.name = "tail-pages-falcon";
  s.situation = "Every VOQ on a partly used tail page, DRAM_PAGES at V + ADM_RESERVE + 3";
  s.cycles = 80000;
  s.dram_pages = {kVoqs + 2 + 3};
  s.reserve = 2;
  s.keep_tails = true;
  s.length_low = kSegDataMax + 1;
  s.small_share = 0.3;
  s.hold_period = 100;
  s.release_share = 1.0;
  s.request_share = 0.6;
  s.targets = {"ALL_TAILS_ADMIT", "ALL_TAILS_REFUSE_RESERVE", "ALL_TAILS_NEW_PAGE", "TAILS_ONLY_ADMIT",
               "PAGE_REUSE"};
  list.push_back(s);

  s = Sequence{};
  s.name = "reset-midflight-wren";
  s.situation = "Core reset every 1,000 to 3,000 cycles in the middle of traffic";
  s.reset_every = 2000;
  s.request_share = 0.6;
  s.targets = {"BUILDS", "ADMIT"};
  list.push_back(s);

  return list;
}

// =============================================================================
// Model state
// =============================================================================

struct Loc {
  int page = 0;
  int index = 0;
};

struct Voq {
  int claim = 0;               // C_v
  int opens = 0;               // cells ever opened, the open cursor
  int pages_open = 0;          // pages taken by opens minus pages returned
  int pages_written = 0;       // pages popped by descriptors minus pages returned
  bool open = false;           // a cell is open in the emulated packer
  int closed = 0;
  int released = 0;
  int tail_page = -1;
  std::deque<Loc> cells;       // locations of written cells not yet released, in order
  int written = 0;             // descriptors taken
  int announced = 0;           // cells popped from the record queue and not released
  int requested = 0;           // fetch requests issued and not released
  int fetched = 0;             // fetch answers and not released
};

struct Release {
  int64_t cycle;
  int voq;
  bool page_free;
  int page;
};

struct Step {
  int64_t cycle;
  bool close = false;
  bool open = false;
  bool end = false;
};

struct Packet {
  bool active = false;
  bool ended = false;
  int voq = 0;
  int cells = 0;
  int pages = 0;
  int opened = 0;
  int taken = 0;
  std::deque<Step> steps;
};

struct Snapshot {
  std::array<int, QM_VOQS> pages_open;
  std::array<int, QM_VOQS> pages_written;
};

// =============================================================================
// Bench
// =============================================================================

class Bench {
 public:
  Bench(const Sequence& sequence, VerilatedContext& context)
      : seq_(sequence), random_(name_hash(sequence.name)), context_(context), dut_(new Vqm_dut(&context)) {}
  bool run();

 private:
  void drive();
  void drive_late();
  void check();
  void trace() const;
  void update();
  void plan_packet(int voq, int cells, int pages);
  bool admit_rule(int voq, int cells, int pages, int free, int claim) const;
  int predict(int voq, int cells, int pages, bool& ambiguous) const;
  void set_settings();
  void core_reset();
  void check_drained();
  bool drained() const;
  bool all_tails() const;
  bool tails_only() const;
  bool recent_value(int key, int current, int value) const;
  void log_change(int key, int delta) {
    if (delta) change_log_.push_back({cycle_, key, delta});
  }
  void clock();
  void fail(const char* check, const std::string& detail);
  void violation(const char* check, const std::string& detail);
  int phase() const { return int((cycle_ - reset_cycle_) % kSlotCycles); }
  int slot() const { return int((cycle_ - reset_cycle_) / kSlotCycles); }
  bool can_close() const { return closes_in_flight_ < kWriteCells; }
  std::string voq_text(int voq) const { return "VOQ " + std::to_string(voq); }

  const Sequence& seq_;

 public:
  bool trace_ = false;

 private:
  Random random_;
  VerilatedContext& context_;
  std::unique_ptr<Vqm_dut> dut_;
  int64_t cycle_ = 0;
  int64_t reset_cycle_ = 0;
  bool failed_ = false;

  // settings
  int dram_pages_ = kPages;
  int build_index_ = 0;
  int alpha_[4] = {4, 4, 4, 4};
  int cap_[4] = {0, 0, 0, 0};
  int reserve_ = 0;
  int64_t settings_cycle_ = -100;
  int64_t enable_cycle_ = -1;
  bool enabled_ = false;
  bool ready_seen_ = false;
  int alpha_step_ = 0;

  // model
  std::vector<Voq> voqs_;
  int free_ = 0;
  int reserved_ = 0;
  std::vector<int> page_owner_;
  std::vector<bool> page_used_;
  bool draining_ = false;
  std::deque<int> records_;
  std::deque<int> close_order_;        // VOQs of closes without a descriptor
  int closes_in_flight_ = 0;           // closes without a write response
  std::deque<std::pair<int64_t, int>> responses_;  // due cycle and VOQ of accepted descriptors
  std::deque<std::pair<int64_t, int>> floc_wait_;  // request cycle and VOQ
  std::deque<Release> recent_releases_;
  std::deque<Snapshot> history_;
  std::deque<std::tuple<int64_t, int, int>> change_log_;
  Packet packet_;

  // requests
  bool request_now_ = false;
  int req_voq_ = 0, req_cells_ = 0, req_pages_ = 0;
  bool expect_rsp_ = false;
  int expect_admit_ = 0;  // 0 refuse, 1 admit, 2 either
  int rsp_voq_ = 0, rsp_cells_ = 0, rsp_pages_ = 0;
  bool rsp_tails_only_ = false;
  int64_t next_request_ = 0;

  // this cycle's inputs
  bool in_open_ = false, in_end_ = false, in_close_ = false;
  int open_voq_ = 0, end_voq_ = 0, close_voq_ = 0, end_cells_ = 0, end_pages_ = 0;
  std::vector<Release> releases_;  // this cycle's releases, one per grant at most
  int pops_ = 0;
  bool wdone_ = false;
  int wdone_voq_ = 0;
  bool floc_req_ = false;
  int floc_voq_ = 0;
  int voq_rd_ = 0;
  int64_t voq_rd_since_ = 0;

  // previous outputs
  bool wdesc_wait_ = false;
  int wdesc_prev_[3] = {0, 0, 0};
  int64_t floc_low_run_ = 0;
  int64_t wdesc_idle_run_ = 0;
  int64_t page_wait_run_ = 0;
  int64_t last_floc_req_ = -10;

  std::map<std::string, int64_t> tally_;
  std::map<std::string, int64_t> violations_;
};

void Bench::fail(const char* check, const std::string& detail) {
  if (failed_) return;
  failed_ = true;
  std::printf("MISMATCH seed %s cycle %" PRId64 " slot %d phase %d %s: %s\n", seq_.name.c_str(), cycle_, slot(),
              phase(), check, detail.c_str());
}

// A wrong output that the model does not depend on is counted and the run
// goes on, so that one finding does not hide the others. The run still fails.
void Bench::violation(const char* check, const std::string& detail) {
  if (++violations_[check] <= kReports)
    std::printf("MISMATCH seed %s cycle %" PRId64 " slot %d phase %d %s: %s\n", seq_.name.c_str(), cycle_, slot(),
                phase(), check, detail.c_str());
}

// -----------------------------------------------------------------------------
// Admission model
// -----------------------------------------------------------------------------

bool Bench::admit_rule(int voq, int cells, int pages, int free, int claim) const {
  const int tclass = voq & 3;
  const int64_t room = int64_t(free) - reserved_;
  if (room - pages < reserve_) return false;
  if (int64_t(claim) + cells > cap_[tclass]) return false;
  if (int64_t(claim) + cells > (room << alpha_[tclass])) return false;
  return true;
}

// Releases of the last kOrderFree cycles may or may not be seen, in their
// order. The answer is 2 when they change it.
int Bench::predict(int voq, int cells, int pages, bool& ambiguous) const {
  int free = free_;
  int claim = voqs_[voq].claim;
  const bool first = admit_rule(voq, cells, pages, free, claim);
  ambiguous = false;
  for (auto it = recent_releases_.rbegin(); it != recent_releases_.rend(); ++it) {
    if (it->voq == voq) ++claim;
    if (it->page_free) --free;
    if (admit_rule(voq, cells, pages, free, claim) != first) ambiguous = true;
  }
  return ambiguous ? 2 : (first ? 1 : 0);
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

void Bench::set_settings() {
  if (seq_.alpha_sweep) {
    for (int c = 0; c < 4; ++c) alpha_[c] = (alpha_step_ + c) % (kAlphaMax + 1);
    ++alpha_step_;
    if (alpha_step_ > kAlphaMax) ++tally_["ALPHA_ALL"];
    for (int c = 0; c < 4; ++c) cap_[c] = (1 << kCellsW) - 1;
    reserve_ = random_.range(0, 3);
  } else if (seq_.settings_every) {
    for (int c = 0; c < 4; ++c) {
      alpha_[c] = random_.range(0, kAlphaMax);
      cap_[c] = random_.chance(0.4) ? (1 << kCellsW) - 1 : random_.range(1, 300);
    }
    reserve_ = random_.chance(0.4) ? 0 : random_.range(0, dram_pages_);
  } else {
    for (int c = 0; c < 4; ++c) {
      alpha_[c] = seq_.alpha;
      cap_[c] = seq_.cap;
    }
    reserve_ = seq_.reserve;
  }
  for (int c = 0; c < 4; ++c) {
    put_bits(dut_->adm_cap, c * kCellsW, kCellsW, cap_[c]);
    put_bits(dut_->adm_alpha, c * kAlphaW, kAlphaW, alpha_[c]);
  }
  dut_->adm_reserve = reserve_;
  settings_cycle_ = cycle_;
}

void Bench::plan_packet(int voq, int cells, int pages) {
  packet_ = Packet{};
  packet_.active = true;
  packet_.voq = voq;
  packet_.cells = cells;
  packet_.pages = pages;
  Voq& state = voqs_[voq];

  // The packet starts in the open cell, or a sweep closes that cell as it starts.
  const bool open = state.open && !(in_close_ && close_voq_ == voq);
  const bool in_open = open && random_.chance(0.7);
  const int low = in_open ? 0 : 1;
  int opens = random_.chance(0.1) ? low : random_.range(low, cells);
  if (seq_.keep_tails && (state.opens + opens) % kPageCells == 0) opens += opens < cells ? 1 : -1;
  int64_t at = cycle_ + 1 + random_.range(0, 2);
  if (open && !in_open) packet_.steps.push_back({at, true, false, false});
  for (int n = 0; n < opens; ++n) {
    if (n > 0 || in_open) {
      packet_.steps.push_back({at, true, false, false});
      if (random_.chance(0.5)) at += random_.range(1, 3);
    }
    packet_.steps.push_back({at, false, true, false});
    at += random_.range(3, 6);
  }
  packet_.steps.push_back({at + random_.range(0, 2), false, false, true});
  if (random_.chance(seq_.early_share)) packet_.steps.push_back({at + random_.range(2, 5), true, false, false});
}

void Bench::drive() {
  const bool ready = dut_->ready;

  // settings
  if (seq_.settings_every && cycle_ - settings_cycle_ >= seq_.settings_every && !request_now_) set_settings();

  // packet events, one of each kind per cycle
  in_open_ = in_end_ = in_close_ = false;
  while (packet_.active && !packet_.steps.empty() && packet_.steps.front().cycle <= cycle_) {
    const Step& step = packet_.steps.front();
    if (step.close) {
      // a close waits for room in the write buffer, and every later step with it
      if (in_close_ || !can_close()) break;
      in_close_ = true;
      close_voq_ = packet_.voq;
    } else if (step.open) {
      if (in_open_) break;
      in_open_ = true;
      open_voq_ = packet_.voq;
    } else {
      in_end_ = true;
      end_voq_ = packet_.voq;
      end_cells_ = packet_.cells - packet_.opened - (in_open_ ? 1 : 0);
      end_pages_ = packet_.pages;
    }
    packet_.steps.pop_front();
  }

  // sweep closes of other VOQs
  if (!in_close_ && can_close() && random_.chance(draining_ ? 0.3 : seq_.sweep_share)) {
    const int voq = random_.range(0, kVoqs - 1);
    const bool busy = packet_.active && packet_.voq == voq;
    if (voqs_[voq].open && !busy && !(in_open_ && open_voq_ == voq)) {
      in_close_ = true;
      close_voq_ = voq;
    }
  }

  // admission request
  request_now_ = false;
  const bool quiet = cycle_ - settings_cycle_ > kQuiet;
  const bool answered = !expect_rsp_ || (seq_.burst && expect_admit_ == 0);
  // a quarter without requests lets the full pages drain back to the tail pages
  const bool pause = seq_.keep_tails && (slot() / seq_.hold_period) % 4 == 2;
  if (ready && !packet_.active && answered && quiet && !draining_ && !pause && cycle_ >= next_request_ &&
      random_.chance(seq_.request_share)) {
    request_now_ = true;
    req_voq_ = seq_.voqs.empty() ? random_.range(0, kVoqs - 1)
                                 : seq_.voqs[random_.range(0, int(seq_.voqs.size()) - 1)];
    if (seq_.keep_tails && random_.chance(0.7)) {
      std::vector<int> bare;
      for (int v = 0; v < kVoqs; ++v)
        if (voqs_[v].opens % kPageCells == 0) bare.push_back(v);
      if (!bare.empty()) req_voq_ = bare[random_.range(0, int(bare.size()) - 1)];
    }
    const int length = random_.chance(seq_.small_share) ? random_.range(seq_.length_low, 400)
                                                        : random_.range(seq_.length_low, seq_.length_high);
    req_cells_ = packet_cells(length);
    req_pages_ = packet_pages(req_cells_);
  }

  // releases in phase 0, one per grant, two of one VOQ in fetch order
  releases_.clear();
  const bool holding = seq_.hold_period && (slot() / seq_.hold_period) % 2 == 1 && !draining_;
  for (int g = 0; g < kGrants && phase() == kReleasePhase && !holding; ++g) {
    // the same release rate in both builds, with two in one slot at times
    if (!random_.chance(draining_ ? 1.0 : seq_.release_share / kGrants)) continue;
    std::vector<int> ready_voqs;
    for (int v = 0; v < kVoqs; ++v) {
      int taken = 0;
      for (const Release& release : releases_) taken += release.voq == v;
      if (voqs_[v].fetched > taken) ready_voqs.push_back(v);
    }
    if (ready_voqs.empty()) break;
    const int voq = ready_voqs[random_.range(0, int(ready_voqs.size()) - 1)];
    int taken = 0;
    for (const Release& release : releases_) taken += release.voq == voq;
    const Loc loc = voqs_[voq].cells[taken];
    releases_.push_back({cycle_, voq, loc.index == kPageCells - 1, loc.page});
    if (taken) ++tally_["RELEASE_SAME_VOQ"];
  }

  // pops in phase 5
  pops_ = 0;
  const bool pop_holding = seq_.pop_hold_period && (slot() / seq_.pop_hold_period) % 2 == 1 && !draining_;
  if (phase() == kPopPhase && !pop_holding && random_.chance(seq_.pop_share)) {
    const int available = std::min<int>(2, records_.size());
    pops_ = available == 0 ? 0 : random_.range(std::min(1, available), available);
  }

  dut_->adm_req_valid = request_now_;
  dut_->adm_req_voq = request_now_ ? req_voq_ : random_.range(0, 255);
  dut_->adm_req_cells = request_now_ ? req_cells_ : random_.range(0, 63);
  dut_->adm_req_pages = request_now_ ? req_pages_ : random_.range(0, 3);
  dut_->open_valid = in_open_;
  dut_->open_voq = in_open_ ? open_voq_ : random_.range(0, 255);
  dut_->end_valid = in_end_;
  dut_->end_voq = in_end_ ? end_voq_ : random_.range(0, 255);
  dut_->end_cells = in_end_ ? end_cells_ : random_.range(0, 63);
  dut_->end_pages = in_end_ ? end_pages_ : random_.range(0, 3);
  dut_->close_valid = in_close_;
  dut_->close_voq = in_close_ ? close_voq_ : random_.range(0, 255);
  dut_->wdesc_ready = random_.chance(seq_.wdesc_ready_share);
  dut_->release_valid = 0;
  dut_->release_voq = 0;
  dut_->release_page_free = 0;
  dut_->release_page = 0;
  for (int g = 0; g < kGrants; ++g) {
    const bool valid = g < int(releases_.size());
    put_bits(dut_->release_valid, g, 1, valid);
    put_bits(dut_->release_voq, 8 * g, 8, valid ? releases_[g].voq : random_.range(0, 255));
    put_bits(dut_->release_page_free, g, 1, valid ? releases_[g].page_free : random_.range(0, 1));
    put_bits(dut_->release_page, 14 * g, 14, valid ? releases_[g].page : random_.range(0, 16383));
  }
  if (releases_.size() == 2) ++tally_["RELEASE_TWO"];
  dut_->record_pop = pops_ == 0 ? 0 : (pops_ == 1 ? 1 : 3);
  if (cycle_ - voq_rd_since_ > 20 && random_.chance(0.05)) {
    voq_rd_ = random_.range(0, kVoqs - 1);
    voq_rd_since_ = cycle_;
  }
  dut_->voq_rd_valid = 1;
  dut_->voq_rd_voq = voq_rd_;
  dut_->wdone_valid = 0;
  dut_->wdone_voq = random_.range(0, 255);
  dut_->wdone_err = random_.range(0, 1);
  dut_->floc_req_valid = 0;
  dut_->floc_req_voq = random_.range(0, 255);
}

// wdone and floc_req depend on record_room and floc_ready of the same cycle
void Bench::drive_late() {
  wdone_ = false;
  if (!responses_.empty() && responses_.front().first <= cycle_ && dut_->record_room) {
    wdone_ = true;
    wdone_voq_ = responses_.front().second;
    dut_->wdone_valid = 1;
    dut_->wdone_voq = wdone_voq_;
    dut_->wdone_err = random_.chance(seq_.error_share);
    if (dut_->wdone_err) ++tally_["WRITE_ERROR"];
  }
  floc_req_ = false;
  if (dut_->floc_ready && random_.chance(draining_ ? 1.0 : seq_.fetch_share)) {
    std::vector<int> wanting;
    for (int v = 0; v < kVoqs; ++v)
      if (voqs_[v].requested < voqs_[v].announced) wanting.push_back(v);
    if (!wanting.empty()) {
      floc_req_ = true;
      floc_voq_ = wanting[random_.range(0, int(wanting.size()) - 1)];
      dut_->floc_req_valid = 1;
      dut_->floc_req_voq = floc_voq_;
      if (last_floc_req_ == cycle_ - 1) ++tally_["FLOC_BACK_TO_BACK"];
      last_floc_req_ = cycle_;
    }
  }
}

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------

void Bench::trace() const {
  const int v = voq_rd_;
  std::printf("%8" PRId64 " %d.%d rd %2d cells %3d/%3d pages %d/%d | req %d/%2d n %2d | rsp %d/%d | open %d/%2d end %d/%2d/%2d "
              "close %d/%2d | rel %d/%2d/%d | wdone %d/%2d | pop %d | free %d/%d\n",
              cycle_, slot(), phase(), v, int(dut_->voq_rd_rsp_cells), voqs_[v].claim, int(dut_->voq_rd_rsp_pages),
              voqs_[v].pages_open, int(request_now_), req_voq_, req_cells_, int(dut_->adm_rsp_valid),
              int(dut_->adm_rsp_admit), int(in_open_), open_voq_, int(in_end_), end_voq_, end_cells_, int(in_close_),
              close_voq_, int(releases_.size()), releases_.empty() ? 0 : releases_[0].voq,
              int(!releases_.empty() && releases_[0].page_free), int(wdone_), wdone_voq_, pops_,
              int(dut_->free_pages), free_);
}

void Bench::check() {
  if (trace_) trace();
  // admission answer
  const bool rsp_valid = dut_->adm_rsp_valid;
  if (rsp_valid != expect_rsp_) {
    fail("ADM_RSP_VALID", std::string("adm_rsp.valid ") + (rsp_valid ? "1" : "0") + ", expected " +
                              (expect_rsp_ ? "1" : "0"));
    return;
  }
  if (expect_rsp_) {
    const int admit = dut_->adm_rsp_admit;
    if (expect_admit_ != 2 && admit != expect_admit_) {
      char text[300];
      const int tclass = rsp_voq_ & 3;
      std::snprintf(text, sizeof text,
                    "VOQ %d n %d p %d: expected %s, seen %s (C_v %d, free %d, reserved %d, reserve %d, "
                    "cap %d, alpha %d)",
                    rsp_voq_, rsp_cells_, rsp_pages_, expect_admit_ ? "admit" : "refuse", admit ? "admit" : "refuse",
                    voqs_[rsp_voq_].claim, free_, reserved_, reserve_, cap_[tclass], alpha_[tclass]);
      fail("ADMISSION", text);
      return;
    }
  }

  // voq_held, either before or after this cycle's close and release
  for (int v = 0; v < kVoqs; ++v) {
    const Voq& voq = voqs_[v];
    const bool before = voq.closed > voq.released;
    const int closed = voq.closed + (in_close_ && close_voq_ == v);
    int released = voq.released;
    for (const Release& release : releases_) released += release.voq == v;
    const bool after = closed > released;
    const bool seen = (dut_->voq_held >> v) & 1u;
    if (seen != before && seen != after) {
      fail("VOQ_HELD", voq_text(v) + " voq_held " + std::to_string(seen) + " with " +
                           std::to_string(voq.closed) + " closed and " + std::to_string(voq.released) + " released");
      return;
    }
  }

  // write descriptors
  const bool wdesc_valid = dut_->wdesc_valid;
  if (wdesc_wait_) {
    if (!wdesc_valid || int(dut_->wdesc_voq) != wdesc_prev_[0] || int(dut_->wdesc_page) != wdesc_prev_[1] ||
        int(dut_->wdesc_index) != wdesc_prev_[2]) {
      fail("WDESC_HOLD", "wdesc dropped or changed before wdesc_ready");
      return;
    }
  }
  wdesc_wait_ = wdesc_valid && !dut_->wdesc_ready;
  if (wdesc_wait_) {
    ++tally_["WDESC_WAIT"];
    wdesc_prev_[0] = dut_->wdesc_voq;
    wdesc_prev_[1] = dut_->wdesc_page;
    wdesc_prev_[2] = dut_->wdesc_index;
  }
  if (wdesc_valid && dut_->wdesc_ready) {
    if (close_order_.empty()) {
      fail("WDESC_UNEXPECTED", "descriptor for VOQ " + std::to_string(dut_->wdesc_voq) + " with no close waiting");
      return;
    }
    const int voq_index = close_order_.front();
    Voq& voq = voqs_[voq_index];
    const int page = dut_->wdesc_page;
    const int index = dut_->wdesc_index;
    const int expect_index = voq.written % kPageCells;
    if (int(dut_->wdesc_voq) != voq_index || index != expect_index) {
      fail("WDESC_ORDER", "expected VOQ " + std::to_string(voq_index) + " index " + std::to_string(expect_index) +
                              ", seen VOQ " + std::to_string(dut_->wdesc_voq) + " index " + std::to_string(index));
      return;
    }
    if (index == 0) {
      if (page >= dram_pages_ || page_owner_[page] >= 0) {
        fail("PAGE_TWICE", voq_text(voq_index) + " got page " + std::to_string(page) + ", " +
                               (page >= dram_pages_ ? "outside DRAM_PAGES " + std::to_string(dram_pages_)
                                                    : "held by VOQ " + std::to_string(page_owner_[page])));
        return;
      }
    } else if (page != voq.tail_page) {
      fail("WDESC_PAGE", voq_text(voq_index) + " index " + std::to_string(index) + " on page " +
                             std::to_string(page) + ", tail page " + std::to_string(voq.tail_page));
      return;
    }
  }
  // A close at index 0 took its page at the open, so a free page exists and
  // the close must not wait for one to come back.
  if (wdesc_valid && dut_->wdesc_ready) {
    page_wait_run_ = 0;
  } else if (!close_order_.empty() && voqs_[close_order_.front()].written % kPageCells == 0 && dut_->wdesc_ready) {
    if (++page_wait_run_ > kPageWait) {
      int unowned = 0;
      for (int page = 0; page < dram_pages_; ++page) unowned += page_owner_[page] < 0;
      fail("PAGE_EMPTY", voq_text(close_order_.front()) + " close at index 0 without a descriptor for " +
                             std::to_string(page_wait_run_) + " cycles, " + std::to_string(unowned) +
                             " pages owned by no VOQ, free " + std::to_string(free_) + " reserved " +
                             std::to_string(reserved_));
      return;
    }
  }
  if (!close_order_.empty() && !wdesc_valid && dut_->wdesc_ready) {
    if (++wdesc_idle_run_ > kWdescStuck) {
      fail("WDESC_STUCK", "no descriptor for " + std::to_string(close_order_.size()) + " closes");
      return;
    }
  } else {
    wdesc_idle_run_ = 0;
  }

  // record queue head, the push of this cycle's wdone may show at once
  for (int bypass = 0; bypass < 2; ++bypass) {
    std::deque<int> queue = records_;
    if (bypass && wdone_) queue.push_back(wdone_voq_);
    bool same = true;
    for (int k = 0; k < 2; ++k) {
      const bool valid = (dut_->head_valid >> k) & 1u;
      const int voq = (dut_->head_voq >> (8 * k)) & 0xFF;
      const bool expect = int(queue.size()) > k;
      same = same && valid == expect && (!valid || voq == queue[k]);
    }
    if (same) break;
    if (bypass == 1) {
      std::string text = "record_head " + std::to_string(dut_->head_valid & 1) + "/" + std::to_string(dut_->head_voq & 0xFF) +
                         " " + std::to_string((dut_->head_valid >> 1) & 1) + "/" + std::to_string(dut_->head_voq >> 8) +
                         ", model queue";
      for (size_t k = 0; k < std::min<size_t>(records_.size(), 3); ++k) text += " " + std::to_string(records_[k]);
      text += " (" + std::to_string(records_.size()) + " entries)";
      fail("RECORD_HEAD", text);
      return;
    }
  }
  const bool room = dut_->record_room;
  const int count = int(records_.size());
  if (count >= kRecords && pops_ == 0 && room) {
    fail("RECORD_ROOM", "record_room high with " + std::to_string(count) + " records queued");
    return;
  }
  if (count <= kRecords - 1 && !room) {
    fail("RECORD_ROOM", "record_room low with " + std::to_string(count) + " records queued");
    return;
  }
  if (!room) ++tally_["RECORD_FULL"];

  // fetch locations
  if (dut_->floc_rsp_valid) {
    if (floc_wait_.empty()) {
      fail("FLOC_UNEXPECTED", "floc_rsp with no request waiting");
      return;
    }
    const int voq_index = floc_wait_.front().second;
    Voq& voq = voqs_[voq_index];
    const Loc& expect = voq.cells[voq.fetched];
    if (int(dut_->floc_rsp_voq) != voq_index || int(dut_->floc_rsp_page) != expect.page ||
        int(dut_->floc_rsp_index) != expect.index) {
      fail("FLOC_LOC", "expected VOQ " + std::to_string(voq_index) + " page " + std::to_string(expect.page) +
                           " index " + std::to_string(expect.index) + ", seen VOQ " + std::to_string(dut_->floc_rsp_voq) +
                           " page " + std::to_string(dut_->floc_rsp_page) + " index " +
                           std::to_string(dut_->floc_rsp_index));
      return;
    }
    if (expect.index == 0 && voq.fetched > 0) ++tally_["PAGE_FOLLOW"];
  }
  if (!floc_wait_.empty() && floc_wait_.front().first + kFlocLatency < cycle_ && !dut_->floc_rsp_valid) {
    fail("FLOC_LATE", "request of cycle " + std::to_string(floc_wait_.front().first) + " not answered in " +
                          std::to_string(kFlocLatency) + " cycles");
    return;
  }
  if (ready_seen_ && !dut_->floc_ready) {
    if (++floc_low_run_ > kFlocStuck) {
      fail("FLOC_STUCK", "floc_ready low for " + std::to_string(floc_low_run_) + " cycles");
      return;
    }
  } else {
    floc_low_run_ = 0;
  }

  // window read and status
  if (ready_seen_ && cycle_ - voq_rd_since_ >= 2 && !history_.empty()) {
    if (!dut_->voq_rd_rsp_valid) {
      fail("VOQ_RD_VALID", "voq_rd_rsp.valid low");
      return;
    }
    const int cells = dut_->voq_rd_rsp_cells;
    const int pages = dut_->voq_rd_rsp_pages;
    const bool cells_ok = recent_value(voq_rd_, voqs_[voq_rd_].claim, cells);
    bool pages_ok = false;
    for (const Snapshot& snap : history_) {
      pages_ok = pages_ok || snap.pages_open[voq_rd_] == pages || snap.pages_written[voq_rd_] == pages;
    }
    if (!cells_ok || !pages_ok) {
      violation("VOQ_WINDOW", voq_text(voq_rd_) + " cells " + std::to_string(cells) + " pages " + std::to_string(pages) +
                             ", model cells " + std::to_string(voqs_[voq_rd_].claim) + " pages " +
                             std::to_string(voqs_[voq_rd_].pages_open) + " (taken at open) or " +
                             std::to_string(voqs_[voq_rd_].pages_written) + " (taken at write), opened " +
                             std::to_string(voqs_[voq_rd_].opens) + " closed " + std::to_string(voqs_[voq_rd_].closed) +
                             " released " + std::to_string(voqs_[voq_rd_].released) + ", packet in progress " +
                             (packet_.active && packet_.voq == voq_rd_ ? "yes" : "no"));
    }
  }

  // build and free count
  const bool ready = dut_->ready;
  const bool building = dut_->building;
  if (!enabled_ && (ready || building)) {
    fail("BUILD", "ready or building before enable");
    return;
  }
  if (ready_seen_ && (!ready || building)) {
    fail("BUILD", "ready dropped or building rose after the build");
    return;
  }
  if (enabled_ && !ready_seen_) {
    if (ready) {
      ready_seen_ = true;
      ++tally_["BUILDS"];
      if (building) {
        fail("BUILD", "ready and building both high");
        return;
      }
    } else if (cycle_ - enable_cycle_ > dram_pages_ + kBuildSlack) {
      fail("BUILD", "no ready " + std::to_string(cycle_ - enable_cycle_) + " cycles after enable with " +
                        std::to_string(dram_pages_) + " pages");
      return;
    } else if (!building && cycle_ - enable_cycle_ > 2) {
      fail("BUILD", "building low during the build");
      return;
    }
  }
  if (ready_seen_ && !history_.empty()) {
    const int seen = dut_->free_pages;
    if (!recent_value(kFreeKey, free_, seen)) {
      fail("FREE_PAGES", "free_pages " + std::to_string(seen) + ", model free " + std::to_string(free_) +
                             " (reserved " + std::to_string(reserved_) + ")");
      return;
    }
  }
}

// -----------------------------------------------------------------------------
// Model update, in the order of the unit: packer events, admission, the rest
// -----------------------------------------------------------------------------

void Bench::update() {
  // packer events, the open before the end of the same cycle
  if (in_open_) {
    Voq& voq = voqs_[open_voq_];
    if (voq.opens % kPageCells == 0) {
      --free_;
      log_change(kFreeKey, -1);
      --reserved_;
      ++packet_.taken;
      ++voq.pages_open;
    }
    ++voq.opens;
    ++packet_.opened;
    voq.open = true;
    if (packet_.taken > packet_.pages || free_ < 0 || reserved_ < 0) {
      fail("MODEL", "page accounting of the testbench went negative");
      return;
    }
  }
  if (in_end_) {
    Voq& voq = voqs_[end_voq_];
    voq.claim -= end_cells_;
    log_change(end_voq_, -end_cells_);
    reserved_ -= packet_.pages - packet_.taken;
    packet_.ended = true;
    next_request_ = cycle_ + 1;
  }

  // releases, which a request of the same cycle may or may not see
  for (const Release& release : releases_) {
    Voq& voq = voqs_[release.voq];
    voq.claim -= 1;
    log_change(release.voq, -1);
    ++voq.released;
    voq.cells.pop_front();
    --voq.fetched;
    --voq.requested;
    --voq.announced;
    if (release.page_free) {
      ++free_;
      log_change(kFreeKey, 1);
      --voq.pages_open;
      --voq.pages_written;
      page_owner_[release.page] = -1;
    }
    recent_releases_.push_back(release);
  }
  while (!recent_releases_.empty() && recent_releases_.front().cycle + kOrderFree < cycle_)
    recent_releases_.pop_front();

  // admission, answered in the next cycle
  expect_rsp_ = request_now_;
  rsp_tails_only_ = request_now_ && tails_only();
  if (rsp_tails_only_) ++tally_["TAILS_ONLY_REQUEST"];
  if (request_now_) {
    bool ambiguous = false;
    expect_admit_ = predict(req_voq_, req_cells_, req_pages_, ambiguous);
    if (ambiguous) ++tally_["ORDER_FREE_ADMISSION"];
    rsp_voq_ = req_voq_;
    rsp_cells_ = req_cells_;
    rsp_pages_ = req_pages_;
  }

  // closes
  if (in_close_) {
    Voq& voq = voqs_[close_voq_];
    voq.open = false;
    ++voq.closed;
    close_order_.push_back(close_voq_);
    ++closes_in_flight_;
  }

  // descriptors
  if (dut_->wdesc_valid && dut_->wdesc_ready) {
    const int voq_index = close_order_.front();
    close_order_.pop_front();
    Voq& voq = voqs_[voq_index];
    const int page = dut_->wdesc_page;
    if (voq.written % kPageCells == 0) {
      if (page_used_[page]) ++tally_["PAGE_REUSE"];
      if (all_tails()) ++tally_["ALL_TAILS_NEW_PAGE"];
      page_used_[page] = true;
      page_owner_[page] = voq_index;
      voq.tail_page = page;
      ++voq.pages_written;
      ++tally_["PAGE_POP"];
    }
    voq.cells.push_back({page, voq.written % kPageCells});
    ++voq.written;
    responses_.push_back({cycle_ + random_.range(seq_.response_low, seq_.response_high), voq_index});
  }

  // write responses and records
  if (pops_ == 2) ++tally_["POP_TWO"];
  for (int n = 0; n < pops_; ++n) {
    voqs_[records_.front()].announced++;
    records_.pop_front();
  }
  if (wdone_) {
    responses_.pop_front();
    records_.push_back(wdone_voq_);
    --closes_in_flight_;
  }

  // fetches
  if (dut_->floc_rsp_valid) {
    voqs_[floc_wait_.front().second].fetched++;
    floc_wait_.pop_front();
  }
  if (floc_req_) {
    floc_wait_.push_back({cycle_, floc_voq_});
    voqs_[floc_voq_].requested++;
  }

  if (packet_.active && packet_.ended && packet_.steps.empty()) packet_.active = false;

  Snapshot snap;
  for (int v = 0; v < kVoqs; ++v) {
    snap.pages_open[v] = voqs_[v].pages_open;
    snap.pages_written[v] = voqs_[v].pages_written;
  }
  history_.push_back(snap);
  while (int(history_.size()) > kHistory) history_.pop_front();
  while (!change_log_.empty() && std::get<0>(change_log_.front()) < cycle_ - kHistory) change_log_.pop_front();
}

// -----------------------------------------------------------------------------
// Run control
// -----------------------------------------------------------------------------

void Bench::clock() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  ++cycle_;
  context_.time(cycle_);  // assertion messages give the cycle
}

void Bench::core_reset() {
  dut_->rst_n = 0;
  dut_->enable = 0;
  dut_->adm_req_valid = 0;
  dut_->open_valid = dut_->end_valid = dut_->close_valid = 0;
  dut_->wdone_valid = 0;
  dut_->release_valid = 0;
  dut_->record_pop = 0;
  dut_->floc_req_valid = 0;
  for (int n = random_.range(1, 3); n > 0; --n) {
    dut_->eval();
    clock();
  }
  dut_->rst_n = 1;
  reset_cycle_ = cycle_;

  dram_pages_ = seq_.dram_pages[build_index_ % seq_.dram_pages.size()];
  ++build_index_;
  dut_->dram_pages = dram_pages_;
  voqs_.assign(kVoqs, Voq{});
  free_ = dram_pages_;
  reserved_ = 0;
  page_owner_.assign(kPages, -1);
  page_used_.assign(kPages, false);
  records_.clear();
  close_order_.clear();
  closes_in_flight_ = 0;
  responses_.clear();
  floc_wait_.clear();
  recent_releases_.clear();
  history_.clear();
  change_log_.clear();
  packet_ = Packet{};
  expect_rsp_ = false;
  request_now_ = false;
  wdesc_wait_ = false;
  page_wait_run_ = 0;
  enabled_ = false;
  ready_seen_ = false;
  enable_cycle_ = cycle_ + random_.range(0, 40);
  set_settings();
}

// Changes of one cycle, or of a few, can reach a status output in any order,
// so it may show any subset of the recent changes.
bool Bench::recent_value(int key, int current, int value) const {
  std::vector<int> deltas;
  int base = current;
  for (const auto& [cycle, who, delta] : change_log_) {
    if (who != key || cycle < cycle_ - kDeltaCycles) continue;
    deltas.push_back(delta);
    base -= delta;
  }
  if (deltas.size() > 12) deltas.resize(12);
  for (uint32_t mask = 0; mask < (1u << deltas.size()); ++mask) {
    int sum = base;
    for (size_t k = 0; k < deltas.size(); ++k)
      if (mask >> k & 1u) sum += deltas[k];
    if (sum == value) return true;
  }
  return false;
}

// Every VOQ has opened a cell in its current page and not yet its last one,
// so each holds a partly used tail page.
bool Bench::all_tails() const {
  for (const Voq& voq : voqs_)
    if (voq.opens % kPageCells == 0) return false;
  return true;
}

// Every page taken is a partly used tail page, so F is DRAM_PAGES - V.
bool Bench::tails_only() const {
  if (!all_tails() || packet_.active) return false;
  for (const Voq& voq : voqs_)
    if (voq.pages_open != 1) return false;
  return true;
}

bool Bench::drained() const {
  if (packet_.active || !records_.empty() || !close_order_.empty() || !floc_wait_.empty()) return false;
  for (const Voq& voq : voqs_)
    if (voq.open || !voq.cells.empty() || voq.closed != voq.written) return false;
  return true;
}

void Bench::check_drained() {
  int cells = 0;
  int open = 0;
  for (const Voq& voq : voqs_) {
    cells += int(voq.cells.size()) + (voq.closed - voq.written);
    open += voq.open;
  }
  if (packet_.active || cells || !records_.empty() || !close_order_.empty() || !floc_wait_.empty()) {
    fail("DRAIN", std::to_string(cells) + " cells, " + std::to_string(records_.size()) + " records and " +
                      std::to_string(close_order_.size()) + " descriptors left after the drain");
    return;
  }
  if (int(dut_->free_pages) != free_) {
    fail("FREE_PAGES", "free_pages " + std::to_string(dut_->free_pages) + " after the drain, model " +
                           std::to_string(free_) + " with " + std::to_string(open) + " cells open");
    return;
  }
  for (int v = 0; v < kVoqs; ++v) {
    if ((dut_->voq_held >> v) & 1u) {
      fail("VOQ_HELD", voq_text(v) + " held after the drain");
      return;
    }
  }
  ++tally_["DRAINED"];
}

bool Bench::run() {
  std::printf("sequence %s: %s\n", seq_.name.c_str(), seq_.situation.c_str());
  dut_->clk = 0;
  dut_->eval();
  core_reset();
  int64_t next_reset = seq_.reset_every ? random_.range(seq_.reset_every / 2, seq_.reset_every * 3 / 2) : -1;

  while (!failed_ && (cycle_ < seq_.cycles || (!drained() && cycle_ < seq_.cycles + kDrainLimit))) {
    draining_ = cycle_ >= seq_.cycles - kDrainCycles;
    if (next_reset >= 0 && cycle_ - reset_cycle_ >= next_reset && !draining_) {
      ++tally_["RESETS"];
      core_reset();
      next_reset = random_.range(seq_.reset_every / 2, seq_.reset_every * 3 / 2);
      continue;
    }
    if (!enabled_ && cycle_ >= enable_cycle_) {
      enabled_ = true;
      enable_cycle_ = cycle_;
    }
    dut_->enable = enabled_;

    drive();
    dut_->eval();
    drive_late();
    dut_->eval();
    check();
    if (failed_) break;

    // an admitted packet is planned from the answer seen, which the check has
    // already compared with the model
    const bool admitted = expect_rsp_ && dut_->adm_rsp_admit;
    if (expect_rsp_) {
      if (expect_admit_ == 2) ++tally_["ADMISSION_EITHER"];
      if (all_tails()) ++tally_[admitted ? "ALL_TAILS_ADMIT" : "ALL_TAILS_REFUSE"];
      if (admitted) {
        ++tally_["ADMIT"];
        if (rsp_tails_only_) ++tally_["TAILS_ONLY_ADMIT"];
        voqs_[rsp_voq_].claim += rsp_cells_;
        log_change(rsp_voq_, rsp_cells_);
        reserved_ += rsp_pages_;
        plan_packet(rsp_voq_, rsp_cells_, rsp_pages_);
      } else {
        ++tally_["REFUSE"];
        const int tclass = rsp_voq_ & 3;
        const int room = free_ - reserved_;
        if (room - rsp_pages_ < reserve_) {
          ++tally_["REFUSE_RESERVE"];
          if (all_tails()) ++tally_["ALL_TAILS_REFUSE_RESERVE"];
          // With only tail pages taken, DRAM_PAGES >= V + ADM_RESERVE + 3
          // leaves room for any packet.
          if (rsp_tails_only_ && dram_pages_ >= kVoqs + reserve_ + 3) {
            fail("DRAM_PAGES_RULE", voq_text(rsp_voq_) + " refused for the reserve with only tail pages taken, " +
                                        std::to_string(dram_pages_) + " pages, reserve " + std::to_string(reserve_));
          }
        } else if (voqs_[rsp_voq_].claim + rsp_cells_ > cap_[tclass]) {
          ++tally_["REFUSE_CAP"];
        } else {
          ++tally_["REFUSE_ALPHA"];
        }
        if (request_now_) ++tally_["BACK_TO_BACK_REQUEST"];
      }
    }
    update();
    if (request_now_ && !seq_.burst) next_request_ = cycle_ + 2;
    clock();
  }

  if (!failed_) check_drained();

  bool targets = true;
  for (const std::string& target : seq_.targets) {
    if (kGrants == 1 && target.rfind("RELEASE_", 0) == 0) continue;  // two releases need two grants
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
  std::printf("%s qm %s: %" PRId64 " cycles,%s\n", pass ? "PASS" : "FAIL", seq_.name.c_str(), cycle_, tallies.c_str());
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
