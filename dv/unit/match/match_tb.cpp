// =============================================================================
// match_tb.cpp : lps_match unit testbench with its own iSLIP model
// =============================================================================
#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vmatch_dut.h"
#include "verilated.h"

namespace {

// =============================================================================
// Build constants
// =============================================================================

constexpr int kPorts       = MATCH_PORTS;
constexpr int kEngine      = MATCH_ENGINE;
constexpr bool kCredits    = MATCH_CREDITS != 0;
constexpr int kClasses     = 4;
constexpr int kIterations  = 3;
constexpr int kSlotCycles  = 8;
constexpr int kSamplePhase = kEngine == 0 ? 4 : 0;
constexpr int kCommitPhase = kEngine == 0 ? 3 : 7;
constexpr int kCommitAfter = 7;  // cycles from sampling to the commit cycle
constexpr int kHalf        = kPorts / 2;
constexpr int kGrantBits   = 9;
constexpr int kXbarBits    = 7;
constexpr int kMaxReports  = 12;

// =============================================================================
// Port access
// =============================================================================

// Verilator gives an integer for ports of up to 64 bits and a word array above
// that, so every access goes through these helpers.
template <class Signal>
void put_bit(Signal& signal, int bit, bool value) {
  if constexpr (std::is_integral_v<Signal>) {
    const Signal mask = Signal(1) << bit;
    signal = value ? (signal | mask) : (signal & ~mask);
  } else {
    const uint32_t mask = 1u << (bit % 32);
    signal[bit / 32] = value ? (signal[bit / 32] | mask) : (signal[bit / 32] & ~mask);
  }
}

template <class Signal>
unsigned get_field(const Signal& signal, int low, int width) {
  unsigned value = 0;
  for (int n = 0; n < width; ++n) {
    const int bit = low + n;
    unsigned one;
    if constexpr (std::is_integral_v<Signal>)
      one = static_cast<unsigned>(signal >> bit) & 1u;
    else
      one = (signal[bit / 32] >> (bit % 32)) & 1u;
    value |= one << n;
  }
  return value;
}

template <class Signal, class Source>
void fill(Signal& signal, Source&& next) {
  if constexpr (std::is_integral_v<Signal>) {
    signal = static_cast<Signal>((static_cast<uint64_t>(next()) << 32) | next());
  } else {
    for (size_t word = 0; word < sizeof(signal) / sizeof(uint32_t); ++word) signal[word] = next();
  }
}

// =============================================================================
// Random numbers
// =============================================================================

uint64_t name_hash(const std::string& text) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (unsigned char ch : text) {
    hash ^= ch;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}

  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }

  uint32_t word() { return static_cast<uint32_t>(next() >> 32); }
  int below(int limit) { return static_cast<int>(next() % static_cast<uint64_t>(limit)); }
  double unit() { return static_cast<double>(next() >> 11) / 9007199254740992.0; }
  bool chance(double probability) { return unit() < probability; }
  double between(double low, double high) { return low + (high - low) * unit(); }

 private:
  uint64_t state_;
};

// =============================================================================
// Requests and the reference engine
// =============================================================================

struct Request {
  bool full  = false;
  bool first = false;
  int tclass = 0;
};

struct Matrix {
  std::vector<Request> cell = std::vector<Request>(kPorts * kPorts);

  Request& at(int in, int out) { return cell[in * kPorts + out]; }
  const Request& at(int in, int out) const { return cell[in * kPorts + out]; }
};

struct Pair {
  int in        = -1;
  int out       = -1;
  int tclass    = 0;
  int iteration = 0;
};

struct Diagonal {
  bool active = false;
  int shift   = 0;
};

int wrap(int value) { return ((value % kPorts) + kPorts) % kPorts; }

Diagonal diagonal_of(int64_t matching_slot) {
  Diagonal diagonal;
  if (matching_slot < 0) return diagonal;
  diagonal.active = matching_slot % kHalf == 0;
  diagonal.shift  = static_cast<int>((matching_slot / kHalf) % kPorts);
  return diagonal;
}

class ReferenceEngine {
 public:
  ReferenceEngine() { reset(); }

  void reset() {
    grant_pointer.assign(kPorts, 0);
    accept_pointer.assign(kPorts, 0);
  }

  std::vector<Pair> match(const Matrix& requests, const Diagonal& diagonal) const {
    std::vector<Pair> pairs;
    std::vector<int> input_match(kPorts, -1);
    std::vector<int> output_match(kPorts, -1);

    for (int iteration = 1; iteration <= kIterations; ++iteration) {
      const bool reduced  = iteration == 1;
      const bool rotated  = diagonal.active && iteration == 1;
      const auto requests_of = [&](int in, int out) {
        const Request& request = requests.at(in, out);
        return reduced ? request.first : request.full;
      };

      // grant step
      std::vector<int> granted(kPorts, -1);
      for (int out = 0; out < kPorts; ++out) {
        if (output_match[out] >= 0) continue;
        bool tier0 = false;
        for (int in = 0; in < kPorts; ++in)
          if (input_match[in] < 0 && requests_of(in, out) && requests.at(in, out).tclass == 0) tier0 = true;
        const int start = rotated ? wrap(out - diagonal.shift) : grant_pointer[out];
        for (int step = 0; step < kPorts; ++step) {
          const int in = wrap(start + step);
          if (input_match[in] >= 0 || !requests_of(in, out)) continue;
          if (tier0 && requests.at(in, out).tclass != 0) continue;
          granted[out] = in;
          break;
        }
      }

      // accept step
      for (int in = 0; in < kPorts; ++in) {
        if (input_match[in] >= 0) continue;
        bool tier0 = false;
        for (int out = 0; out < kPorts; ++out)
          if (granted[out] == in && requests.at(in, out).tclass == 0) tier0 = true;
        const int start = rotated ? wrap(in + diagonal.shift) : accept_pointer[in];
        for (int step = 0; step < kPorts; ++step) {
          const int out = wrap(start + step);
          if (granted[out] != in) continue;
          if (tier0 && requests.at(in, out).tclass != 0) continue;
          pairs.push_back({in, out, requests.at(in, out).tclass, iteration});
          input_match[in]   = out;
          output_match[out] = in;
          break;
        }
      }
    }
    return pairs;
  }

  void commit(const std::vector<Pair>& committed, const Diagonal& diagonal) {
    if (diagonal.active) return;
    for (const Pair& pair : committed) {
      if (pair.iteration != 1) continue;
      grant_pointer[pair.out] = wrap(pair.in + 1);
      accept_pointer[pair.in] = wrap(pair.out + 1);
    }
  }

  std::vector<int> grant_pointer;
  std::vector<int> accept_pointer;
};

// =============================================================================
// Sequences
// =============================================================================

struct Traffic {
  double density_low    = 0.0;
  double density_high   = 0.0;
  double class0_low     = 0.0;  // share of class-0 requests, drawn per input
  double class0_high    = 0.0;
  double deficit        = 0.5;  // share of weighted requests with D > 0
  double drop           = 0.0;  // accepted pairs whose nonempty bit is cleared
  double no_credit      = 0.0;  // (output, class) without a credit, CIOQ only
  int reset_low         = 0;    // slots between core resets, 0 for none
  int reset_high        = 0;
};

enum class Script { kRandom, kFrozenPointer, kLateAccept, kDropProbe, kDiagonal };

struct Sequence {
  std::string name;
  std::string situation;
  int64_t matchings = 0;
  Traffic traffic;
  Script script = Script::kRandom;
  std::vector<std::string> targets;
};

// The D > 0 flag is drawn per pair, which is finer than the per-output deficit
// of lps_req, so more first matrices are reached than at the top level.
void derive_first(Matrix& requests, const std::vector<bool>& positive) {
  std::vector<bool> has_class0(kPorts, false);
  for (int in = 0; in < kPorts; ++in)
    for (int out = 0; out < kPorts; ++out)
      if (requests.at(in, out).full && requests.at(in, out).tclass == 0) has_class0[in] = true;

  for (int out = 0; out < kPorts; ++out) {
    bool weighted_with_deficit = false;
    for (int in = 0; in < kPorts; ++in) {
      const Request& request = requests.at(in, out);
      if (request.full && request.tclass != 0 && !has_class0[in] && positive[in * kPorts + out])
        weighted_with_deficit = true;
    }
    for (int in = 0; in < kPorts; ++in) {
      Request& request = requests.at(in, out);
      if (!request.full) {
        request.first = false;
      } else if (request.tclass == 0) {
        request.first = true;
      } else {
        request.first = !has_class0[in] && (positive[in * kPorts + out] || !weighted_with_deficit);
      }
    }
  }
}

void random_requests(Random& random, const Traffic& traffic, Matrix& requests) {
  const double density = random.between(traffic.density_low, traffic.density_high);
  std::vector<bool> positive(kPorts * kPorts, false);
  for (int in = 0; in < kPorts; ++in) {
    const double class0 = random.between(traffic.class0_low, traffic.class0_high);
    for (int out = 0; out < kPorts; ++out) {
      Request& request = requests.at(in, out);
      request.full     = random.chance(density);
      request.tclass   = random.chance(class0) ? 0 : 1 + random.below(kClasses - 1);
      positive[in * kPorts + out] = random.chance(traffic.deficit);
    }
  }
  derive_first(requests, positive);
}

struct Ask {
  int in;
  int out;
  int tclass;
  bool positive;
};

void scripted_requests(const std::vector<Ask>& asks, Matrix& requests) {
  std::vector<bool> positive(kPorts * kPorts, false);
  requests = Matrix();
  for (const Ask& ask : asks) {
    Request& request = requests.at(ask.in, ask.out);
    request.full     = true;
    request.tclass   = ask.tclass;
    positive[ask.in * kPorts + ask.out] = ask.positive;
  }
  derive_first(requests, positive);
}

// Every input requests every output in one class, so that iteration 1 shows
// every grant pointer that a later matching depends on.
void dense_probe(int tclass, Matrix& requests) {
  std::vector<Ask> asks;
  for (int in = 0; in < kPorts; ++in)
    for (int out = 0; out < kPorts; ++out) asks.push_back({in, out, tclass, true});
  scripted_requests(asks, requests);
}

// Output 0 has its grant pointer at input 1. Input 1 presents class 0 at
// output 1 and a weighted class at output 0, and input 2 a weighted class at
// output 0.
bool frozen_pointer_script(Random& random, int64_t number, Matrix& requests) {
  if (number % 64 == 0) {
    scripted_requests({{0, 0, 1, true}}, requests);
    return true;
  }
  if (number % 64 == 63) {
    dense_probe(2, requests);
    return true;
  }
  std::vector<Ask> asks = {{1, 1, 0, true},
                           {1, 0, 1, random.chance(0.5)},
                           {2, 0, 2, random.chance(0.5)}};
  for (int in = 3; in < kPorts; ++in)
    for (int out = 2; out < kPorts; ++out)
      if (random.chance(0.2)) asks.push_back({in, out, random.below(kClasses), random.chance(0.5)});
  scripted_requests(asks, requests);
  return true;
}

// Only input b asks outputs b, b+1 and b+2 in iteration 1. Inputs b+1 and
// b+2 ask the same outputs with no deficit left, so they reach the full matrix
// only and are accepted in iteration 2 or 3. A dense probe follows.
bool late_accept_script(Random& random, int64_t number, Matrix& requests) {
  if (number % 2 == 1) {
    dense_probe(1 + static_cast<int>(number / 2) % (kClasses - 1), requests);
    return true;
  }
  const int base = static_cast<int>((number / 2 * 3) % kPorts);
  std::vector<Ask> asks;
  for (int n = 0; n < 3; ++n) {
    asks.push_back({base, wrap(base + n), 1, true});
    asks.push_back({wrap(base + 1), wrap(base + n), 2, false});
    if (n > 0 || random.chance(0.5)) asks.push_back({wrap(base + 2), wrap(base + n), 3, false});
  }
  scripted_requests(asks, requests);
  return true;
}

// dropped pairs, then a probe
bool drop_probe_script(Random& random, int64_t number, Matrix& requests) {
  if (number % 2 == 0) return false;
  dense_probe(random.chance(0.2) ? 0 : 1 + random.below(kClasses - 1), requests);
  return true;
}

// Dense matchings around diagonal slots. The sequence has no resets, so the
// matching number is also its slot.
bool diagonal_script(Random& random, int64_t number, Matrix& requests) {
  const int64_t place = number % kHalf;
  const bool near     = place == 0 || place == 1 || place == kHalf - 1;
  if (near && random.chance(0.8)) {
    dense_probe(random.chance(0.3) ? 0 : 1 + random.below(kClasses - 1), requests);
    return true;
  }
  return false;
}

// Fills the requests of one matching. Returns false to fall back to the
// random traffic of the sequence.
bool scripted(Script script, Random& random, int64_t number, Matrix& requests) {
  switch (script) {
    case Script::kFrozenPointer:
      return frozen_pointer_script(random, number, requests);
    case Script::kLateAccept:
      return late_accept_script(random, number, requests);
    case Script::kDropProbe:
      return drop_probe_script(random, number, requests);
    case Script::kDiagonal:
      return diagonal_script(random, number, requests);
    case Script::kRandom:
      break;
  }
  return false;
}

std::vector<Sequence> make_sequences() {
  std::vector<Sequence> sequences;
  const int64_t length = kPorts > 8 ? 1500 : 20000;

  {
    Sequence sequence;
    sequence.name      = "random-sparse-amber";
    sequence.situation = "Light random requests";
    sequence.matchings = length;
    sequence.traffic   = {0.02, 0.25, 0.0, 0.6, 0.5, 0.05, 0.05, 0, 0};
    sequence.targets   = {"ACCEPT_IT1", "ACCEPT_IT2"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "random-dense-basalt";
    sequence.situation = "Dense random requests of both tiers";
    sequence.matchings = length;
    sequence.traffic   = {0.5, 1.0, 0.0, 0.7, 0.5, 0.05, 0.05, 0, 0};
    sequence.targets   = {"ACCEPT_IT1", "ACCEPT_IT2", "ACCEPT_IT3", "TIER0_OVER_TIER1", "POINTER_WRAP"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "random-weighted-cedar";
    sequence.situation = "Weighted classes only, half of them without deficit";
    sequence.matchings = length;
    sequence.traffic   = {0.1, 0.9, 0.0, 0.0, 0.5, 0.05, 0.05, 0, 0};
    sequence.targets   = {"ACCEPT_IT2", "ACCEPT_IT3", "FIRST_REDUCED"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "random-class0-dune";
    sequence.situation = "Class 0 only";
    sequence.matchings = length;
    sequence.traffic   = {0.1, 0.9, 1.0, 1.0, 0.5, 0.05, 0.05, 0, 0};
    sequence.targets   = {"ACCEPT_IT1", "ACCEPT_IT2"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "validation-drop-ibis";
    sequence.situation = "Nonempty bits and credits cleared before validation";
    sequence.matchings = length;
    sequence.traffic   = {0.1, 0.9, 0.0, 0.6, 0.5, 0.4, 0.3, 0, 0};
    sequence.targets   = {"DROP_NONEMPTY", "DROP_FIRST_ITERATION"};
    if (kCredits) sequence.targets.push_back("DROP_CREDIT");
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "reset-midflight-wren";
    sequence.situation = "Core reset every 10 to 60 slots in a random cycle";
    sequence.matchings = length;
    sequence.traffic   = {0.1, 0.9, 0.0, 0.6, 0.5, 0.1, 0.1, 10, 60};
    sequence.targets   = {"RESET_INFLIGHT", "RESET_BEFORE_COMMIT"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "frozen-pointer-kestrel";
    sequence.situation = "Weighted request behind a class-0 input at the grant pointer";
    sequence.matchings = kPorts > 8 ? 640 : 2560;
    sequence.traffic   = {0.0, 0.0, 0.0, 0.0, 0.5, 0.0, 0.0, 0, 0};
    sequence.script    = Script::kFrozenPointer;
    sequence.targets   = {"FROZEN_SERVED"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "late-accept-plover";
    sequence.situation = "Pairs accepted in iterations 2 and 3, each followed by a dense probe";
    sequence.matchings = kPorts > 8 ? 600 : 2400;
    sequence.traffic   = {0.0, 0.0, 0.0, 0.0, 0.5, 0.0, 0.0, 0, 0};
    sequence.script    = Script::kLateAccept;
    sequence.targets   = {"LATE_PROBED_IT2", "LATE_PROBED_IT3"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "dropped-first-tern";
    sequence.situation = "First-iteration pairs dropped at validation, each followed by a dense probe";
    sequence.matchings = kPorts > 8 ? 600 : 2400;
    sequence.traffic   = {0.05, 0.5, 0.0, 0.5, 0.5, 0.5, 0.3, 0, 0};
    sequence.script    = Script::kDropProbe;
    sequence.targets   = {"DROP_PROBED"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "diagonal-osprey";
    sequence.situation = "Dense matchings at every diagonal slot over all shifts";
    sequence.matchings = kPorts > 8 ? 2LL * kPorts * kHalf + 40 : 20000;
    sequence.traffic   = {0.05, 0.6, 0.0, 0.5, 0.5, 0.05, 0.05, 0, 0};
    sequence.script    = Script::kDiagonal;
    sequence.targets   = {"DIAGONAL_COMMITS", "DIAGONAL_ALL_SHIFTS"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "random-mixed-garnet";
    sequence.situation = "Every knob varied per matching, with resets";
    sequence.matchings = length;
    sequence.traffic   = {0.0, 1.0, 0.0, 1.0, 0.5, 0.15, 0.15, 150, 400};
    sequence.targets   = {"ACCEPT_IT3", "DROP_NONEMPTY", "RESET_INFLIGHT"};
    sequences.push_back(sequence);
  }
  {
    Sequence sequence;
    sequence.name      = "slot-wrap-heron";
    sequence.situation = "Past the wrap of the 16-bit slot number";
    sequence.matchings = 66000;
    sequence.traffic   = {0.05, 0.8, 0.0, 0.6, 0.5, 0.05, 0.05, 0, 0};
    sequence.targets   = {"SLOT_WRAP", "DIAGONAL_ALL_SHIFTS"};
    sequences.push_back(sequence);
  }
  return sequences;
}

// =============================================================================
// Testbench
// =============================================================================

struct Matching {
  int64_t number        = 0;
  int64_t matching_slot = 0;
  int64_t sample_cycle  = 0;
  Diagonal diagonal;
  Matrix requests;
  std::vector<Pair> pairs;
  std::vector<bool> nonempty = std::vector<bool>(kPorts * kPorts * kClasses, false);
  std::vector<bool> credit   = std::vector<bool>(kPorts * kClasses, true);
  std::vector<int> grant_pointer;
  std::vector<int> accept_pointer;

  bool valid_pair(const Pair& pair) const {
    const bool nonempty_ok = nonempty[(pair.in * kPorts + pair.out) * kClasses + pair.tclass];
    const bool credit_ok   = !kCredits || credit[pair.out * kClasses + pair.tclass];
    return nonempty_ok && credit_ok;
  }
};

class Bench {
 public:
  Bench(const Sequence& sequence, VerilatedContext& verilated)
      : sequence_(sequence),
        random_(name_hash(sequence.name)),
        noise_(name_hash(sequence.name + "/noise")),
        dut_(std::make_unique<Vmatch_dut>(&verilated)) {}

  bool run();

 private:
  void drive_noise();
  void drive_requests(const Matching& matching);
  void drive_validation(const Matching& matching);
  void sample();
  void check_outputs();
  void commit(const Matching& matching);
  void enter_reset(int cycles);
  void clock();
  void report(const std::string& check, const std::string& where, const std::string& expected, const std::string& seen);
  void dump(const Matching& matching);
  std::string grant_text(bool valid, int out, int tclass, int iteration) const;

  const Sequence& sequence_;
  ReferenceEngine engine_;
  std::map<std::string, int64_t> tally_;
  Random random_;
  Random noise_;
  std::unique_ptr<Vmatch_dut> dut_;

  int64_t cycle_       = 0;
  int phase_           = 0;
  int64_t slot_        = 0;
  int64_t matchings_   = 0;
  int64_t next_reset_  = -1;
  bool in_reset_       = false;
  int reports_         = 0;
  int64_t failed_at_   = -1;
  std::unique_ptr<Matching> current_;
  std::unique_ptr<Matching> previous_;
  std::set<int> shifts_;
};

std::string Bench::grant_text(bool valid, int out, int tclass, int iteration) const {
  if (!valid) return "none";
  char text[64];
  if (iteration > 0)
    std::snprintf(text, sizeof text, "output %d class %d (iteration %d)", out, tclass, iteration);
  else
    std::snprintf(text, sizeof text, "output %d class %d", out, tclass);
  return text;
}

void Bench::report(const std::string& check, const std::string& where, const std::string& expected,
                   const std::string& seen) {
  const Matching* matching = current_ ? current_.get() : nullptr;
  if (reports_++ < kMaxReports) {
    std::printf("MISMATCH seed %s matching %" PRId64 " (slot %" PRId64 ") cycle %" PRId64
                " phase %d %s %s: expected %s, seen %s\n",
                sequence_.name.c_str(), matching ? matching->number : -1, matching ? matching->matching_slot : -1,
                cycle_, phase_, check.c_str(), where.c_str(), expected.c_str(), seen.c_str());
  }
  if (failed_at_ < 0) failed_at_ = cycle_;
}

void Bench::dump(const Matching& matching) {
  std::printf("matching %" PRId64 " slot %" PRId64 " diagonal %d shift %d\n", matching.number, matching.matching_slot,
              matching.diagonal.active, matching.diagonal.shift);
  std::printf("grant pointers :");
  for (int out = 0; out < kPorts; ++out) std::printf(" %d", matching.grant_pointer[out]);
  std::printf("\naccept pointers:");
  for (int in = 0; in < kPorts; ++in) std::printf(" %d", matching.accept_pointer[in]);
  std::printf("\nrequests (input: output.class, * first iteration):\n");
  for (int in = 0; in < kPorts; ++in) {
    std::printf("  %2d:", in);
    for (int out = 0; out < kPorts; ++out) {
      const Request& request = matching.requests.at(in, out);
      if (request.full) std::printf(" %d.%d%s", out, request.tclass, request.first ? "*" : "");
    }
    std::printf("\n");
  }
  std::printf("expected pairs:");
  for (const Pair& pair : matching.pairs)
    std::printf(" %d>%d.%d/it%d%s", pair.in, pair.out, pair.tclass, pair.iteration,
                matching.valid_pair(pair) ? "" : "/dropped");
  std::printf("\n");
}

// -----------------------------------------------------------------------------
// Drive
// -----------------------------------------------------------------------------

void Bench::drive_noise() {
  const auto next = [this] { return noise_.word(); };
  fill(dut_->req_full, next);
  fill(dut_->req_first, next);
  fill(dut_->req_class, next);
  fill(dut_->nonempty, next);
  if (kCredits)
    fill(dut_->credit_ok, next);
  else
    fill(dut_->credit_ok, [] { return 0xffffffffu; });
}

void Bench::drive_requests(const Matching& matching) {
  const auto zero = [] { return 0u; };
  fill(dut_->req_full, zero);
  fill(dut_->req_first, zero);
  fill(dut_->req_class, zero);
  for (int in = 0; in < kPorts; ++in) {
    for (int out = 0; out < kPorts; ++out) {
      const Request& request = matching.requests.at(in, out);
      const int bit          = out * kPorts + in;
      put_bit(dut_->req_full, bit, request.full);
      put_bit(dut_->req_first, bit, request.first);
      for (int b = 0; b < 2; ++b) put_bit(dut_->req_class, b * kPorts * kPorts + bit, (request.tclass >> b) & 1);
    }
  }
}

void Bench::drive_validation(const Matching& matching) {
  for (int bit = 0; bit < kPorts * kPorts * kClasses; ++bit) put_bit(dut_->nonempty, bit, matching.nonempty[bit]);
  if (kCredits)
    for (int bit = 0; bit < kPorts * kClasses; ++bit) put_bit(dut_->credit_ok, bit, matching.credit[bit]);
}

// -----------------------------------------------------------------------------
// Sampling a new matching
// -----------------------------------------------------------------------------

void Bench::sample() {
  auto matching          = std::make_unique<Matching>();
  matching->number       = matchings_;
  matching->sample_cycle = cycle_;
  matching->matching_slot = kEngine == 0 ? slot_ : slot_ - 1;
  matching->diagonal     = diagonal_of(matching->matching_slot);
  matching->grant_pointer  = engine_.grant_pointer;
  matching->accept_pointer = engine_.accept_pointer;

  // Engine B samples once right after reset, before m^B_0 exists. It gets no
  // requests, as at the top level where every link is still down.
  if (matching->matching_slot >= 0) {
    ++matchings_;
    if (!scripted(sequence_.script, random_, matching->number, matching->requests))
      random_requests(random_, sequence_.traffic, matching->requests);
  }
  matching->pairs = engine_.match(matching->requests, matching->diagonal);

  // validation bits
  Random& random = random_;
  for (size_t bit = 0; bit < matching->nonempty.size(); ++bit) matching->nonempty[bit] = random.chance(0.3);
  for (int in = 0; in < kPorts; ++in)
    for (int out = 0; out < kPorts; ++out) {
      const Request& request = matching->requests.at(in, out);
      if (request.full) matching->nonempty[(in * kPorts + out) * kClasses + request.tclass] = true;
    }
  for (const Pair& pair : matching->pairs)
    if (random.chance(sequence_.traffic.drop))
      matching->nonempty[(pair.in * kPorts + pair.out) * kClasses + pair.tclass] = false;
  for (size_t bit = 0; bit < matching->credit.size(); ++bit)
    matching->credit[bit] = !random.chance(sequence_.traffic.no_credit);

  drive_requests(*matching);
  previous_ = std::move(current_);
  current_  = std::move(matching);
}

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------

void Bench::check_outputs() {
  // accept, by iterations finished
  const Matching* shown = nullptr;
  int iterations        = 0;
  if (current_) {
    const int64_t age = cycle_ - current_->sample_cycle;
    if (age == 0) {
      shown      = previous_.get();
      iterations = kIterations;
    } else if (age >= 3) {
      shown      = current_.get();
      iterations = std::min<int64_t>(kIterations, (age - 1) / 2);
    }
  }
  if (in_reset_) shown = nullptr;

  std::vector<const Pair*> expected_accept(kPorts, nullptr);
  if (shown)
    for (const Pair& pair : shown->pairs)
      if (pair.iteration <= iterations) expected_accept[pair.in] = &pair;

  for (int in = 0; in < kPorts; ++in) {
    const unsigned grant = get_field(dut_->accept, in * kGrantBits, kGrantBits);
    const bool valid     = (grant >> 8) & 1;
    const int out        = (grant >> 2) & 0x3f;
    const int tclass     = grant & 3;
    const Pair* pair     = expected_accept[in];
    if (valid != (pair != nullptr) || (pair && (out != pair->out || tclass != pair->tclass)))
      report("accept", "input " + std::to_string(in), pair ? grant_text(true, pair->out, pair->tclass, pair->iteration) : "none",
             grant_text(valid, out, tclass, 0));
  }

  // commit and crossbar record
  const bool commit_cycle = current_ && !in_reset_ && cycle_ - current_->sample_cycle == kCommitAfter;
  std::vector<const Pair*> expected_commit(kPorts, nullptr);
  std::vector<int> expected_input(kPorts, -1);
  std::vector<int> expected_class(kPorts, -1);
  if (commit_cycle)
    for (const Pair& pair : current_->pairs)
      if (current_->valid_pair(pair)) {
        expected_commit[pair.in]  = &pair;
        expected_input[pair.out] = pair.in;
        expected_class[pair.out] = pair.tclass;
      }

  for (int in = 0; in < kPorts; ++in) {
    const unsigned grant = get_field(dut_->commit, in * kGrantBits, kGrantBits);
    const bool valid     = (grant >> 8) & 1;
    const int out        = (grant >> 2) & 0x3f;
    const int tclass     = grant & 3;
    const Pair* pair     = expected_commit[in];
    if (valid != (pair != nullptr) || (pair && (out != pair->out || tclass != pair->tclass)))
      report("commit", "input " + std::to_string(in), pair ? grant_text(true, pair->out, pair->tclass, pair->iteration) : "none",
             grant_text(valid, out, tclass, 0));
  }
  for (int out = 0; out < kPorts; ++out) {
    const unsigned record = get_field(dut_->commit_xbar, out * kXbarBits, kXbarBits);
    const bool valid      = (record >> 6) & 1;
    const int in          = record & 0x3f;
    const int expected    = expected_input[out];
    if (valid != (expected >= 0) || (valid && in != expected)) {
      const std::string want = expected >= 0 ? "input " + std::to_string(expected) : "none";
      const std::string seen = valid ? "input " + std::to_string(in) : "none";
      report("commit_xbar", "output " + std::to_string(out), want, seen);
    }
  }

  // class of each output, read only where a pair is validated
  for (int out = 0; out < kPorts; ++out) {
    const int tclass = static_cast<int>(get_field(dut_->commit_class, out * 2, 2));
    if (expected_class[out] >= 0 && tclass != expected_class[out])
      report("commit_class", "output " + std::to_string(out), "class " + std::to_string(expected_class[out]),
             "class " + std::to_string(tclass));
  }

  // The strobe is free in a commit phase with no matching in flight, as after
  // reset.
  const bool strobe = dut_->commit_strobe;
  if (!in_reset_) {
    if (phase_ != kCommitPhase && strobe) report("commit_strobe", "", "low", "high");
    if (commit_cycle && !strobe) report("commit_strobe", "", "high", "low");
  }
}

void Bench::commit(const Matching& matching) {
  std::vector<Pair> committed;
  for (const Pair& pair : matching.pairs) {
    ++tally_["ACCEPT_IT" + std::to_string(pair.iteration)];
    if (!matching.valid_pair(pair)) {
      const bool nonempty_ok = matching.nonempty[(pair.in * kPorts + pair.out) * kClasses + pair.tclass];
      ++tally_[nonempty_ok ? "DROP_CREDIT" : "DROP_NONEMPTY"];
      if (pair.iteration == 1) ++tally_["DROP_FIRST_ITERATION"];
      if (pair.iteration == 1 && sequence_.script == Script::kDropProbe && matching.number % 2 == 0)
        ++tally_["DROP_PROBED"];
      continue;
    }
    committed.push_back(pair);
    if (sequence_.script == Script::kFrozenPointer && pair.in == 2 && pair.out == 0 && pair.iteration == 1)
      ++tally_["FROZEN_SERVED"];
  }
  const auto reduced = [](const Request& request) { return request.full && !request.first; };
  if (std::any_of(matching.requests.cell.begin(), matching.requests.cell.end(), reduced)) ++tally_["FIRST_REDUCED"];
  bool tier_choice = false;
  for (const Pair& pair : committed)
    if (pair.tclass == 0)
      for (int in = 0; in < kPorts; ++in) {
        const Request& other = matching.requests.at(in, pair.out);
        if (in != pair.in && other.full && other.tclass != 0) tier_choice = true;
      }
  if (tier_choice) ++tally_["TIER0_OVER_TIER1"];
  for (const Pair& pair : committed)
    if (pair.iteration == 1 && !matching.diagonal.active && (pair.in == kPorts - 1 || pair.out == kPorts - 1))
      ++tally_["POINTER_WRAP"];
  if (matching.matching_slot > 0xffff && !committed.empty()) ++tally_["SLOT_WRAP"];
  if (matching.diagonal.active && !committed.empty()) {
    ++tally_["DIAGONAL_COMMITS"];
    shifts_.insert(matching.diagonal.shift);
    if (static_cast<int>(shifts_.size()) == kPorts) tally_["DIAGONAL_ALL_SHIFTS"] = 1;
  }

  // late pairs before a probe
  if (sequence_.script == Script::kLateAccept && matching.number % 2 == 0)
    for (const Pair& pair : committed)
      if (pair.iteration > 1) ++tally_["LATE_PROBED_IT" + std::to_string(pair.iteration)];

  engine_.commit(committed, matching.diagonal);
}

// -----------------------------------------------------------------------------
// Clock and reset
// -----------------------------------------------------------------------------

void Bench::clock() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  ++cycle_;
}

void Bench::enter_reset(int cycles) {
  if (current_) {
    const int64_t age = cycle_ - current_->sample_cycle;
    if (age < kCommitAfter && !current_->pairs.empty()) ++tally_["RESET_INFLIGHT"];
    if (age < kCommitAfter && age >= 3) ++tally_["RESET_BEFORE_COMMIT"];
  }
  current_.reset();
  previous_.reset();
  engine_.reset();

  in_reset_   = true;
  dut_->rst_n = 0;
  for (int n = 0; n < cycles; ++n) {
    dut_->phase = 0;
    dut_->slot  = 0;
    drive_noise();
    dut_->eval();
    check_outputs();
    clock();
  }
  in_reset_   = false;
  dut_->rst_n = 1;
  phase_      = 0;
  slot_       = 0;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------

bool Bench::run() {
  const Traffic& traffic = sequence_.traffic;
  const auto schedule_reset = [&] {
    next_reset_ = traffic.reset_low > 0
                      ? cycle_ + kSlotCycles * (traffic.reset_low + random_.below(traffic.reset_high - traffic.reset_low + 1)) +
                            random_.below(kSlotCycles)
                      : -1;
  };

  std::printf("sequence %s: %s\n", sequence_.name.c_str(), sequence_.situation.c_str());
  dut_->clk   = 0;
  dut_->rst_n = 1;
  dut_->eval();
  enter_reset(3);
  schedule_reset();

  while (matchings_ < sequence_.matchings || (current_ && cycle_ - current_->sample_cycle <= kCommitAfter)) {
    if (cycle_ == next_reset_) {
      enter_reset(1 + random_.below(3));
      schedule_reset();
      continue;
    }

    dut_->phase = static_cast<uint8_t>(phase_);
    dut_->slot  = static_cast<uint16_t>(slot_);
    drive_noise();
    if (phase_ == kSamplePhase && matchings_ < sequence_.matchings) sample();
    const bool commit_cycle = current_ && cycle_ - current_->sample_cycle == kCommitAfter;
    if (commit_cycle) drive_validation(*current_);

    dut_->eval();
    check_outputs();
    if (failed_at_ >= 0) {
      if (current_) dump(*current_);
      std::printf("FAIL match %s: first mismatch in cycle %" PRId64 "\n", sequence_.name.c_str(), failed_at_);
      return false;
    }
    if (commit_cycle) commit(*current_);

    clock();
    phase_ = (phase_ + 1) % kSlotCycles;
    if (phase_ == 0) ++slot_;
  }

  std::printf("tallies:");
  for (const auto& [name, count] : tally_) std::printf(" %s=%" PRId64, name.c_str(), count);
  std::printf("\n");

  bool pass = true;
  for (const std::string& target : sequence_.targets)
    if (tally_[target] == 0) {
      std::printf("MISSED TARGET %s: %s never reached\n", sequence_.name.c_str(), target.c_str());
      pass = false;
    }
  if (!pass) {
    std::printf("FAIL match %s: situation not reached\n", sequence_.name.c_str());
    return false;
  }
  std::printf("PASS match %s: %" PRId64 " matchings, %" PRId64 " cycles\n", sequence_.name.c_str(), matchings_, cycle_);
  return true;
}

}  // namespace

// =============================================================================
// Entry
// =============================================================================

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
  const bool pass = bench.run();
  return pass ? 0 : 1;
}
