// =============================================================================
// bench.cpp : top-level testbench around the scheduler
// =============================================================================
#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <limits>
#include <sstream>
#include <stdexcept>

#include "Vtop.h"
#include "lps_regs.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kEngines = LPS_ENGINES;
constexpr int kPhases = 8;
constexpr uint64_t kClkHalf = 1042;     // ps, 480 MHz
constexpr uint64_t kPclkHalf = 5000;    // ps, 100 MHz
constexpr uint64_t kPclkOffset = 1337;  // ps, keeps the two clocks apart
constexpr uint64_t kPclkSetup = 50;     // ps, a reset change this close to a pclk rise may miss it
constexpr int kVoqs = kPorts * kPorts * kClasses;
constexpr long kBringUpLimit = 600;
constexpr int kXbarBits = 7;
constexpr int kWirePorts = 64;
constexpr uint32_t kIrqBits = LPS_IRQ_LINK_DOWN_MASK | LPS_IRQ_FORCED_DOWN_MASK | LPS_IRQ_RTT_ERR_MASK;

// reset crossing of the APB port, in pclk edges after the change
constexpr long kCoreSeenFrom = 3;       // core shown in reset after the core reset falls
constexpr long kCoreSeenUntil = 4;      // core shown in reset until after its release
constexpr long kApbTakeFrom = 6;        // first edge that takes an access after presetn rises
constexpr long kApbQuiet = 16;          // idle edges before a write cut by an APB reset
constexpr long kHoldSlots = 64;         // LINK_DOWN hold after core reset

// core reset release, in clk rises after rst_n rises
constexpr int kResetStages = 2;
constexpr int kEarlyLimit = 8;          // CTRL reads tried until one completes after a core reset

uint32_t quantum_field(const std::array<int, kClasses>& quantum) {
  uint32_t value = 0;
  for (int c = 1; c < kClasses; ++c)
    value |= static_cast<uint32_t>(quantum[c]) << LPS_QUANTUM_CLASS_SHIFT(c);
  return value;
}

int voq_index(int in_port, int out_port, int tclass) {
  return (in_port * kPorts + out_port) * kClasses + tclass;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016" PRIx64, value);
  return text;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08" PRIx32, value);
  return text;
}

XbarConfig empty_xbar() { return XbarConfig(kEngines); }

std::string grant_text(uint64_t word) {
  const GrantWord fields = decode_grant(word);
  std::ostringstream text;
  text << "seq " << fields.seq << (fields.marker ? " marker" : "");
  for (int e = 0; e < kEngines; ++e) {
    const Grant& grant = fields.grant[e];
    text << ", " << static_cast<char>('A' + e);
    if (grant.valid)
      text << " to output " << grant.out_port << " class " << grant.tclass;
    else
      text << " none";
  }
  return text.str();
}

}  // namespace

// =============================================================================
// Construction
// =============================================================================

Bench::Bench(const CaseSpec& spec, VerilatedContext& context)
    : spec_(spec),
      context_(context),
      rng_(seed_hash(spec.seed)),
      fill_state_(seed_hash(spec.seed + "/fill") | 1),
      crossbar_(kEngines),
      generator_(spec, seed_hash(spec.seed + "/traffic")) {
  // link delays
  grant_delay_.assign(kPorts, 0);
  ingress_delay_.assign(kPorts, 0);
  for (int p = 0; p < kPorts; ++p) {
    int rtt = kRtt;
    switch (spec.delay.kind) {
      case DelaySpec::kAll:
        grant_delay_[p] = spec.delay.grant;
        ingress_delay_[p] = spec.delay.ingress;
        continue;
      case DelaySpec::kRandom:
        rtt = 1 + static_cast<int>(rng_() % kRtt);
        break;
      case DelaySpec::kMixed:
        rtt = p % 2 == 0 ? kRtt : 1;
        break;
    }
    grant_delay_[p] = static_cast<int>(rng_() % (rtt + 1));
    ingress_delay_[p] = rtt - grant_delay_[p];
  }
  for (const DelaySpec::Override& entry : spec.delay.overrides) {
    grant_delay_[entry.port] = entry.grant;
    ingress_delay_[entry.port] = entry.ingress;
  }
  for (int p = 0; p < kPorts; ++p) {
    const int rtt = grant_delay_[p] + ingress_delay_[p];
    if (grant_delay_[p] < 0 || ingress_delay_[p] < 0 || rtt > kRtt)
      throw std::runtime_error("port " + std::to_string(p) + " has an RTT outside 0 to 64");
  }

  // line side
  for (int p = 0; p < kPorts; ++p) {
    grant_links_.emplace_back(grant_delay_[p], seed_hash(spec.seed + "/grant/" + std::to_string(p)));
    ingress_links_.emplace_back(ingress_delay_[p],
                                seed_hash(spec.seed + "/ingress/" + std::to_string(p)));
    data_lines_.emplace_back(ingress_delay_[p]);
    cards_.emplace_back(p, kEngines, static_cast<uint8_t>(rng_()));
    PauseSpec pause;
    for (const PauseSpec& entry : spec.pauses)
      if (entry.outputs.contains(p)) pause = entry;
    egress_.emplace_back(pause, spec.xoff_threshold,
                         seed_hash(spec.seed + "/egress/" + std::to_string(p)));
  }

  // image read port bookkeeping
  for (int p = 0; p < kPorts; ++p) card_lines_.emplace_back(ingress_delay_[p]);
  seen_occupancy_.assign(kPorts, std::vector<int>(kPorts * kClasses, 0));
  inflight_.assign(kPorts, std::vector<int>(kPorts * kClasses, 0));
  last_change_.assign(kPorts, std::vector<long>(kPorts * kClasses, 0));
  last_bad_.assign(kPorts, 0);
  faults_seen_.assign(2 * kPorts, 0);
  probe_cursor_.assign(kPorts, 0);
  was_up_.assign(kPorts, false);
  last_commit_.assign(kPorts, -1);
  downs_.assign(kPorts, 0);
  downs_after_commit_.assign(kPorts, 0);
  down_slots_.assign(kPorts, {});
  down_epochs_.assign(kPorts, {});
  lost_grant_slots_.assign(kPorts, {});
  lost_grants_.assign(kPorts, {});
  for (const TargetSpec& target : spec.targets)
    if (target.kind == TargetSpec::kImage) image_settle_ = target.within;

  // faults
  for (const InjectSpec& inject : spec.injections) {
    for (int p = inject.ports.first; p <= inject.ports.last; ++p) {
      std::vector<Link*> links;
      if (inject.direction != InjectSpec::kIngress) links.push_back(&grant_links_[p]);
      if (inject.direction != InjectSpec::kGrant) links.push_back(&ingress_links_[p]);
      for (Link* link : links) {
        LinkFaults& faults = link->faults();
        switch (inject.kind) {
          case InjectSpec::kCorrupt: faults.corrupt = inject.rate; break;
          case InjectSpec::kDrop: faults.drop = inject.rate; break;
          case InjectSpec::kDuplicate: faults.duplicate = inject.rate; break;
          case InjectSpec::kRange: faults.range = inject.rate; break;
          case InjectSpec::kStale:
            faults.stale = inject.rate;
            faults.stale_age = inject.length;
            break;
          case InjectSpec::kLoss:
            faults.losses.push_back({inject.at, inject.at + inject.length - 1});
            break;
          case InjectSpec::kStaleMarker:
            faults.marker_offset = static_cast<int>(inject.length);
            break;
          case InjectSpec::kSeqLoss:
            faults.seq_losses.push_back({inject.seq, inject.at, static_cast<int>(inject.length)});
            break;
          case InjectSpec::kRuns:
            faults.run_rate = inject.rate;
            faults.run_shortest = inject.length;
            faults.run_longest = inject.longest;
            faults.run_end = spec.slots;
            break;
        }
      }
    }
  }

  // A pulse of rst_n starts on a falling clk edge and must end before the
  // next rise. A pulse of presetn ends on a falling pclk edge.
  for (const ResetSpec& reset : spec.resets) {
    const bool apb = reset.domain == ResetSpec::kApb;
    const long longest = static_cast<long>(apb ? 2 * kPclkHalf : kClkHalf);
    if (reset.pulse >= longest)
      throw std::runtime_error("reset pulse of " + std::to_string(reset.pulse) + " ps is not shorter than the " +
                               std::to_string(longest) +
                               (apb ? " ps of a pclk cycle" : " ps from a falling clk edge to the next rise"));
  }

  // quanta written after every core reset
  quantum_.assign(kPorts, {1, 1, 1, 1});
  quantum_written_.assign(kPorts, false);
  for (const QuantumSpec& entry : spec.quanta)
    for (int o = entry.outputs.first; o <= entry.outputs.last; ++o) {
      for (int c = 1; c < kClasses; ++c)
        quantum_[o][c] = entry.random ? 1 + static_cast<int>(rng_() % 15) : entry.quantum[c];
      quantum_written_[o] = true;
    }


  // reference bookkeeping
  xbar_ = empty_xbar();
  expected_.xbar = empty_xbar();
  if (spec.check("image")) image_ring_.assign(kRing, std::vector<uint16_t>(kVoqs, 0));
  outputs_used_.assign(kRing, std::vector<uint64_t>(kEngines, 0));
  port_samples_.assign(kRing, PortSample{});
  registers_ = std::make_unique<lps::Registers>(kPorts, kEngines);
  marker_slot_.assign(kPorts, -1);
  marker_seq_.assign(kPorts, -1);
  up_slot_.assign(kPorts, -1);

  stats_.served_arrival.assign(spec.targets.size(), -1);
  stats_.served_last.assign(spec.targets.size(), -1);
  stats_.served_wait.assign(spec.targets.size(), -1);
  stats_.served_count.assign(spec.targets.size(), 0);
  stats_.probe_arrivals.assign(spec.probes.size(), std::vector<std::deque<long>>(kPorts * kClasses));
  stats_.latency_min.assign(spec.probes.size(), -1);
  stats_.latency_max.assign(spec.probes.size(), -1);
  stats_.latency_count.assign(spec.probes.size(), 0);
  stats_.reference_slot.assign(spec.targets.size(), -1);
  stats_.first_grant.assign(spec.targets.size(), -1);
  stats_.streak_first.assign(spec.targets.size(), -1);
  stats_.streak_last.assign(spec.targets.size(), -1);
  stats_.streak_count.assign(spec.targets.size(), 0);
  stats_.snapshots.assign(spec.targets.size(), 0);
  stats_.snapshots_inflight.assign(spec.targets.size(), 0);

  // DUT
  context_.assertOn(false);
  top_ = std::make_unique<Vtop>(&context_, "top");
  top_->clk = 0;
  top_->pclk = 0;
  top_->rst_n = 1;
  top_->presetn = 1;
  top_->rx_valid = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pstrb = 0;
  top_->pprot = 0;
  drive_idle();
  top_->eval();

  // Assert both resets with a falling edge, so that asynchronous resets act
  // before the first clock edge.
  top_->rst_n = 0;
  top_->presetn = 0;
  top_->eval();
  next_clk_ = kClkHalf;
  next_pclk_ = kPclkOffset;
}

Bench::~Bench() { top_->final(); }

// =============================================================================
// Clocks and resets
// =============================================================================

void Bench::advance() {
  const uint64_t time = std::min(next_clk_, next_pclk_);

  // end of a reset of set length, ahead of any clock edge at the same time
  if (rst_release_at_ != 0 && rst_release_at_ <= time) {
    now_ = rst_release_at_;
    context_.time(now_);
    rst_release_at_ = 0;
    release_rst_n();
    if (spec_.check("compare")) check_reset_outputs();
    return;
  }

  now_ = time;
  context_.time(time);
  const bool clk_edge = next_clk_ == time;
  const bool pclk_edge = next_pclk_ == time;

  // APB outputs are sampled before the edge that ends the access cycle
  if (pclk_edge && !pclk_ && !apb_in_reset_)
    apb_.rising_edge(top_->pready, top_->prdata, top_->pslverr, time);
  if (pclk_edge && !pclk_ && apb_in_reset_ && top_->pready && !pready_in_reset_) {
    pready_in_reset_ = true;
    fail("reset", "pready high while presetn is low, at " + std::to_string(time) + " ps");
  }

  if (clk_edge) {
    clk_ = !clk_;
    top_->clk = clk_;
    next_clk_ += kClkHalf;
    if (clk_) phase_ = (phase_ + 1) % kPhases;
    if (clk_ && phase_ == 4 && !core_in_reset_ && dut_slot_ >= 0) {
      PortSample& sample = port_samples_[dut_slot_ % kRing];
      if (sample.slot == dut_slot_) sample.phase4 = time;
    }
  }
  if (pclk_edge) {
    pclk_ = !pclk_;
    top_->pclk = pclk_;
    next_pclk_ += kPclkHalf;
    if (pclk_) ++pclk_rises_;
  }
  top_->eval();
  if (clk_edge && clk_ && release_edges_ > 0 && --release_edges_ == 0) core_released();

  // inputs change on falling edges
  const bool clk_fell = clk_edge && !clk_;
  const bool pclk_fell = pclk_edge && !pclk_;
  if (clk_fell) clk_fall();
  if (pclk_fell) {
    if (apb_release_pending_) {
      apb_release_pending_ = false;
      apb_in_reset_ = false;
      apb_release_rises_ = pclk_rises_;
      top_->presetn = 1;
    }
    if (prime_ && !apb_in_reset_ && apb_.idle() && pclk_rises_ >= prime_after_rises_) {
      prime_ = false;
      apb_.start_now(false, LPS_CTRL, 0);
    }
    const ApbPins& pins = apb_.pins();
    top_->psel = pins.psel;
    top_->penable = pins.penable;
    top_->pwrite = pins.pwrite;
    top_->paddr = pins.paddr;
    top_->pwdata = pins.pwdata;
    top_->pstrb = pins.pstrb;
  }
  if (clk_fell || pclk_fell) top_->eval();

  if (context_.gotError() && !assert_reported_) {
    assert_reported_ = true;
    fail("assert", "RTL assertion failed at " + std::to_string(now_) + " ps, slot " + std::to_string(dut_slot_) +
                       " phase " + std::to_string(phase_) + " (traffic slot " + std::to_string(traffic_slot()) + ")");
  }
}

// Every edge before the time is worked, and none at it.
void Bench::advance_to(uint64_t time) {
  const auto next_event = [this] {
    const uint64_t edge = std::min(next_clk_, next_pclk_);
    return rst_release_at_ != 0 ? std::min(edge, rst_release_at_) : edge;
  };
  while (next_event() < time && !stop_) advance();
  if (stop_ || time < now_) return;
  now_ = time;
  context_.time(now_);
}

void Bench::clk_fall() {
  if (release_pending_) {
    release_pending_ = false;
    release_rst_n();
  }
  if (core_in_reset_ && spec_.check("compare")) check_reset_outputs();
  if (phase_ == 0) {
    slot_work();
  } else if (release_edges_ > 0) {
    drive_release_words();
  } else {
    drive_idle();
    if (!core_in_reset_ && spec_.check("compare")) phase_checks();
  }
}

// rst_n rises in cycle c. The core reset follows at the rise that starts
// cycle c + 2, which is phase 0 of slot 0.
void Bench::release_rst_n() {
  top_->rst_n = 1;
  top_->eval();
  rst_release_ = reset_edge();
  release_edges_ = kResetStages;
  phase_ = kPhases - kResetStages;
}

void Bench::core_released() {
  core_in_reset_ = false;
  core_release_ = reset_edge();
  if (prime_) prime_after_rises_ = pclk_rises_ + kCoreSeenUntil + (core_release_.near_edge ? 1 : 0);
  release_core();
}

// outputs while the core reset is low, reported once per reset
void Bench::check_reset_outputs() {
  if (reset_outputs_reported_) return;
  int xbar_valid = 0;
  for (int e = 0; e < kEngines; ++e)
    for (int o = 0; o < kPorts; ++o) {
      const int bit = (e * kWirePorts + o) * kXbarBits + kXbarBits - 1;
      xbar_valid += (top_->xbar_cfg[bit / 32] >> (bit % 32)) & 1;
    }
  if (top_->tx_valid == 0 && xbar_valid == 0 && !top_->slot_start) return;

  reset_outputs_reported_ = true;
  std::ostringstream text;
  text << "tx_valid " << hex(top_->tx_valid) << ", slot_start " << static_cast<int>(top_->slot_start) << " and "
       << xbar_valid << " xbar_cfg valid bits during core reset at " << now_ << " ps";
  if (top_->rst_n) text << ", cycle c + " << kResetStages - release_edges_ << " after rst_n rose in cycle c";
  fail("compare", text.str());
}

// Valid ingress words with good CRC and no range error in the cycles before
// phase 0 of slot 0, which the block must ignore
void Bench::drive_release_words() {
  top_->rx_valid = kPorts == 64 ? ~uint64_t{0} : (uint64_t{1} << kPorts) - 1;
  for (int p = 0; p < kPorts; ++p) {
    IngressWord word;
    word.seq = static_cast<int>(next_fill() & 0xFF);
    word.arr_count = 2;
    for (Arrival& arrival : word.arr) {
      arrival.out_port = static_cast<int>(next_fill() % kPorts);
      arrival.tclass = static_cast<int>(next_fill() % kClasses);
    }
    word.snap_count = static_cast<int>(next_fill() % (kSnapMax + 1));
    word.status = static_cast<int>(next_fill() & 7);
    word.egress_fc = static_cast<int>(next_fill() & (kEngines == 1 ? 1 : 0xFF));
    word.egress_empty = kEngines == 2 && (next_fill() & 1);
    const uint64_t sealed = encode(word);
    top_->rx_word[2 * p] = static_cast<uint32_t>(sealed);
    top_->rx_word[2 * p + 1] = static_cast<uint32_t>(sealed >> 32);
  }
}

void Bench::run_cycles(long cycles) {
  const uint64_t until = now_ + static_cast<uint64_t>(cycles) * 2 * kClkHalf;
  while (now_ < until) advance();
}

void Bench::run_slots(long slots) {
  const long until = bench_slot_ + slots;
  while (bench_slot_ < until && !stop_) advance();
}

// Verilator clears a flop of an asynchronous reset only on an edge of its
// reset. A copy of the core reset whose stage before it starts at 0 therefore
// keeps its random initial value, and so do the units behind it, until the
// clk edges clear them. The outputs are checked and the assertions switched
// on after the first edges in reset.
void Bench::reset_both() {
  run_cycles(kResetStages);
  context_.assertOn(spec_.assertions);
  if (spec_.check("compare")) check_reset_outputs();
  run_cycles(40 - kResetStages);
  apb_release_pending_ = true;
  while (apb_in_reset_) advance();
  run_cycles(5);
  release_pending_ = true;
  while (core_in_reset_) advance();
}

// A reset changed now. A change within the setup time of the next rise may
// be seen one edge later.
Bench::ResetEdge Bench::reset_edge() const {
  const uint64_t next_rise = pclk_ ? next_pclk_ + kPclkHalf : next_pclk_;
  return {pclk_rises_, next_rise - now_ < kPclkSetup};
}

long Bench::edges_after(const ResetEdge& change, uint64_t edge_time) const {
  const long rise = static_cast<long>((edge_time - kPclkOffset) / (2 * kPclkHalf)) + 1;
  return rise - change.rises;
}

void Bench::wait_core_seen() {
  const long edges = kCoreSeenUntil + (core_release_.near_edge ? 1 : 0);
  while (edges_after(core_release_) < edges && !stop_) advance();
}

// The access is on the pins, and the reset follows the given clk cycles into
// its access phase, one unless the case gives them, while the access waits
// for the core through the synchronizers.
void Bench::start_waiting_access(const ResetSpec& reset) {
  apb_.start(reset.write, reset.address, reset.data);
  while (!(top_->psel && top_->penable) && !stop_) advance();
  run_cycles(reset.wait);
}

// A reset placed after the cut access has completed tests nothing, so the
// case fails.
bool Bench::cut_too_late(const ResetSpec& reset) {
  if (!reset.during || !apb_.result().done) return false;
  fail("reset", std::string(reset.write ? "write " : "read ") + hex32(reset.address) +
                    " completed before the reset fell, so the reset cut no access");
  return true;
}

// A write cut by a core reset is never carried out after the release, so
// its register must read the reset value from the register model.
void Bench::read_after_cut(const ResetSpec& reset) {
  if (!reset.during || !reset.write || registers_->type(reset.address) != lps::REG_RW || stop_) return;
  const std::string which = reset.domain == ResetSpec::kBoth ? "both resets" : "the core reset";
  model_read(reset.address, 0xFFFFFFFFu, "read of " + hex32(reset.address) + " after " + which, false);
}

// A reset of set length falls on a falling clk edge, so that a pulse ends
// before the next rise and a reset of whole cycles is released on a falling
// edge. With a phase it waits for the falling edge of that phase.
void Bench::place_core_fall(const ResetSpec& reset) {
  if (reset.pulse == 0 && reset.cycles == 0 && reset.phase < 0) return;
  while ((clk_ || next_clk_ != now_ + kClkHalf || (reset.phase >= 0 && phase_ != reset.phase)) && !stop_)
    advance();
}

void Bench::fall_core() {
  top_->rst_n = 0;
  top_->eval();
  core_fall_ = reset_edge();
  core_in_reset_ = true;
  release_edges_ = 0;
  reset_outputs_reported_ = false;
  had_core_reset_ = true;
  ++epoch_;
  model_.reset();
}

void Bench::reset_core(const ResetSpec& reset) {
  bool error_predicted = false;
  if (reset.during) {
    error_predicted = reset.write ? registers_->decode(reset.address, reset.data, 0xF, model_cfg_).error
                                  : registers_->type(reset.address) == lps::REG_UNMAPPED;
    start_waiting_access(reset);
  }
  place_core_fall(reset);
  const bool too_late = cut_too_late(reset);

  const uint64_t tx_valid_before = top_->tx_valid;
  fall_core();

  // outputs low at once, without a clk edge
  if (spec_.check("compare")) {
    check_reset_outputs();
    if (!reset_outputs_reported_)
      figure("outputs at the fall of rst_n", "tx_valid " + hex(tx_valid_before) + " before, low at once");
  }
  const bool timed = reset.pulse > 0 || reset.cycles > 0;
  if (reset.pulse > 0) rst_release_at_ = now_ + static_cast<uint64_t>(reset.pulse);
  if (reset.cycles > 0) rst_release_at_ = now_ + static_cast<uint64_t>(reset.cycles) * 2 * kClkHalf;
  if (!reset.early) prime_access(kRtt << LPS_CTRL_R_SHIFT, -1, "core reset");

  // The waiting access ends with pslverr on the fourth edge after the fall,
  // unless the core answered it before.
  if (reset.during && !too_late) {
    while (!apb_.result().done && !stop_) advance();
    const ApbResult& result = apb_.result();
    const long cut_edge = kCoreSeenFrom + 1;
    const long latest = cut_edge + (core_fall_.near_edge ? 1 : 0);
    const long edge = edges_after(core_fall_, result.ready_edge);
    const bool cut = result.error && (edge == cut_edge || edge == latest);
    const bool answered = result.error == error_predicted && edge <= latest;
    const std::string access = std::string(reset.write ? "write " : "read ") + hex32(reset.address);
    const std::string when = " on pclk edge " + std::to_string(edge) + " after the core reset fell";
    if (result.timeout)
      fail("reset", access + " waiting for the core at the core reset timed out");
    else if (!cut && !answered)
      fail("reset", access + " waiting for the core at the core reset " +
                        (result.error ? "answered pslverr" : "completed without pslverr") + when +
                        ", expected pslverr on edge " + std::to_string(cut_edge) + " or an answer before");
    else
      figure("access cut by the core reset", access + (result.error ? " answered pslverr" : " completed") + when);
  }
  if (!timed) {
    run_cycles(40 + static_cast<long>(rng_() % 8));
    release_pending_ = true;
  }
  if (reset.early) {
    early_accesses();
  } else {
    while (core_in_reset_ && !stop_) advance();
    finish_primed_access();
  }
  if (timed)
    figure("core reset of set length", std::to_string(rst_release_.rises - core_fall_.rises) +
                                           " pclk rises while rst_n was low");
  read_after_cut(reset);
}

// CTRL reads back to back from the first pclk cycle after rst_n rises, the
// second sampled on the fourth edge after the core release when the bus is
// free by then, until one completes
void Bench::early_accesses() {
  const uint32_t expected = kRtt << LPS_CTRL_R_SHIFT;
  while (!top_->rst_n && !stop_) advance();
  while (pclk_rises_ <= rst_release_.rises && !stop_) advance();

  bool completed = false;
  for (int k = 0; k < kEarlyLimit && !completed && !stop_; ++k) {
    if (k == 1) {
      while (core_in_reset_ && !stop_) advance();
      while (pclk_rises_ < core_release_.rises + kCoreSeenUntil - 1 && !stop_) advance();
    }
    // the pins change on the next pclk fall, so the next rise samples the setup phase
    apb_.start_now(false, LPS_CTRL, 0);
    while (!apb_.result().done && !stop_) advance();
    if (stop_) return;
    const ApbResult result = apb_.result();
    completed = !result.timeout && !result.error;

    std::ostringstream text;
    text << "CTRL read " << k + 1 << " after the core reset, setup on pclk edge "
         << edges_after(core_fall_, result.setup_edge) << " after the fall and "
         << edges_after(core_release_, result.setup_edge) << " after the release, ";
    if (result.timeout)
      text << "timed out";
    else
      text << (result.error ? "pslverr" : "completed with " + hex32(result.rdata)) << " on edge "
           << edges_after(core_release_, result.ready_edge) << " after the release";
    const std::string wrong = early_outcome(result, expected);
    if (wrong.empty())
      figure("early access", text.str());
    else
      fail("reset", text.str() + ", expected " + wrong);
  }
  if (!completed && !stop_)
    fail("reset", "no CTRL read completed within " + std::to_string(kEarlyLimit) + " reads after the core reset");
}

// An access that the port took before it saw the core reset ends with
// pslverr on the edge after the third one that follows the fall. One sampled
// from then to the fourth edge after the release ends with pslverr at once,
// and a later one completes. Each change within the setup time of an edge
// may be seen one edge later.
std::string Bench::early_outcome(const ApbResult& result, uint32_t expected) const {
  const long setup_fall = edges_after(core_fall_, result.setup_edge);
  const long setup_release = edges_after(core_release_, result.setup_edge);
  const long ready_fall = edges_after(core_fall_, result.ready_edge);
  const long wait = static_cast<long>((result.ready_edge - result.setup_edge) / (2 * kPclkHalf));
  std::vector<std::string> outcomes;
  bool right = false;
  for (int fall_late = 0; fall_late <= (core_fall_.near_edge ? 1 : 0); ++fall_late)
    for (int rise_late = 0; rise_late <= (core_release_.near_edge ? 1 : 0); ++rise_late) {
      const long first = kCoreSeenFrom + fall_late;
      const long last = kCoreSeenUntil + rise_late;
      if (setup_fall < first) {
        right |= !result.timeout && result.error && ready_fall == first + 1;
        outcomes.push_back("pslverr on edge " + std::to_string(first + 1) + " after the fall");
      } else if (setup_release <= last) {
        right |= !result.timeout && result.error && wait == 1;
        outcomes.push_back("pslverr on the edge after the setup phase");
      } else {
        right |= !result.timeout && !result.error && result.rdata == expected;
        outcomes.push_back("completion with " + hex32(expected));
      }
    }
  if (right) return {};
  std::string text;
  for (const std::string& outcome : outcomes)
    if (text.find(outcome) == std::string::npos) text += (text.empty() ? "" : " or ") + outcome;
  return text;
}

// The access is placed on the pins for the first pclk cycle in which the
// block must accept it: right at the APB release, or after the fourth pclk
// edge that follows the core release (the fifth when it came within the
// setup time of an edge).
void Bench::prime_access(uint32_t expected_ctrl, long after_rises, const std::string& which) {
  prime_ = true;
  prime_after_rises_ = after_rises < 0 ? std::numeric_limits<long>::max() : after_rises;
  prime_expected_ = expected_ctrl;
  prime_name_ = which;
}

ApbResult Bench::finish_primed_access() {
  while ((prime_ || !apb_.result().done) && !stop_) advance();
  const ApbResult result = apb_.result();
  std::ostringstream text;
  text << "CTRL read in the first cycle after the " << prime_name_ << " at slot " << dut_slot_;
  if (result.timeout || result.error)
    fail("reset", text.str() + (result.timeout ? " timed out" : " got pslverr"));
  else if (result.rdata != prime_expected_)
    fail("reset", text.str() + " returned " + hex32(result.rdata) + " expected " + hex32(prime_expected_));
  else
    figure("first access after " + prime_name_, "completed, CTRL " + hex32(result.rdata));
  return result;
}

// A write taken on the last pclk edge before presetn falls is dropped, and
// one taken earlier is carried out. The port takes an access only when it
// is idle, so the bus is left quiet before the write.
void Bench::reset_apb(const ResetSpec& reset) {
  const bool write = reset.during && reset.write;
  lps::ModelConfig cfg = model_cfg_;
  const bool control = write && (reset.late || reset.pulse > 0) && model_register(reset.address, reset.data, cfg) &&
                       model_;
  if (reset.during) {
    const long quiet_from = pclk_rises_;
    while (pclk_rises_ - quiet_from < kApbQuiet && !stop_) advance();
  }
  if (control) {
    deferred_ = Deferred{};
    deferred_.active = true;
    deferred_.first = dut_slot_;
    deferred_.resolve_at = std::numeric_limits<long>::max();
    deferred_.cfg = cfg;
    deferred_.address = reset.address;
  }
  if (reset.during) start_waiting_access(reset);

  // late: presetn falls on the pclk fall after the first edge of the access phase
  if (reset.late) {
    const long rises = pclk_rises_;
    while ((pclk_rises_ == rises || pclk_) && !stop_) advance();
  }

  // A pulse ends on the first falling pclk edge that leaves room for it.
  if (reset.pulse > 0) {
    uint64_t fall = (pclk_ ? next_pclk_ : next_pclk_ + kPclkHalf) - static_cast<uint64_t>(reset.pulse);
    while (fall < now_) fall += 2 * kPclkHalf;
    advance_to(fall);
  }
  const ApbResult cut = apb_.result();

  // A write taken at edge S is carried out when presetn falls after edge
  // S + 1. The port took it on its setup edge, because the bus was quiet.
  bool carried = write && reset.late;
  if (write && reset.pulse > 0 && !cut.done) {
    const uint64_t next_edge = cut.setup_edge + 2 * kPclkHalf;
    if (now_ + kPclkSetup > next_edge && now_ <= next_edge)
      fail("reset", "presetn falls within the setup time of the edge after the write was taken, "
                    "where either outcome is allowed, so the case cannot tell them apart");
    carried = now_ > next_edge;
  }
  if (control && !carried) deferred_ = Deferred{};

  top_->presetn = 0;
  top_->eval();
  const long fall_rises = pclk_rises_;
  apb_in_reset_ = true;
  apb_.reset();
  if (reset.cycles > 0) {
    while (pclk_rises_ - fall_rises < reset.cycles && !stop_) advance();
  } else if (reset.pulse == 0) {
    run_cycles(24 + static_cast<long>(rng_() % 8));
  }
  const uint32_t ctrl = (model_cfg_.enable ? LPS_CTRL_ENABLE_MASK : 0) |
                        static_cast<uint32_t>(model_cfg_.rtt_max) << LPS_CTRL_R_SHIFT;
  prime_access(ctrl, 0, "APB reset");
  apb_release_pending_ = true;
  const ApbResult first = finish_primed_access();
  if (reset.pulse > 0 || reset.cycles > 0)
    figure("APB reset of set length", std::to_string(apb_release_rises_ - fall_rises) +
                                          " pclk rises while presetn was low");

  // no access taken before the sixth pclk edge after the release
  const long edge = edges_after(ResetEdge{apb_release_rises_, false}, first.ready_edge);
  if (!first.timeout && edge <= kApbTakeFrom)
    fail("reset", "access after the APB reset saw pready high on pclk edge " + std::to_string(edge) +
                      " after the release, before edge " + std::to_string(kApbTakeFrom + 1));
  else if (!first.timeout)
    figure("pready after APB reset", "on pclk edge " + std::to_string(edge) + " after the release");
  if (!write) return;

  const std::string access = "write " + hex32(reset.data) + " to " + hex32(reset.address);
  if (cut.done && cut.error) fail("reset", access + " answered pslverr before presetn fell");
  figure("write cut by the APB reset", cut.done  ? "completed before presetn fell"
                                       : carried ? "taken before the last edge, carried out"
                                                 : "taken on the last edge, dropped");
  if (carried && control) {
    deferred_.apply = true;
    deferred_.last = dut_slot_ + 1;
    deferred_.resolve_at = dut_slot_ + 3;
    while (deferred_.active && !stop_) advance();
    const long until = bench_slot_ + kLatency + rtt_applied_ + 4;
    while (!live_.empty() && bench_slot_ < until && !stop_) advance();
  }
  if (registers_->type(reset.address) == lps::REG_RW)
    model_read(reset.address, 0xFFFFFFFFu, "read of " + hex32(reset.address) + " after the APB reset", false);
}

// Both resets fall together, and each is released after its own length.
// presetn keeps the length of an APB reset alone, and the first access is
// the CTRL read after the core release, which must return the reset value.
void Bench::reset_together(const ResetSpec& reset) {
  if (reset.during) start_waiting_access(reset);
  place_core_fall(reset);
  cut_too_late(reset);

  top_->presetn = 0;
  apb_in_reset_ = true;
  apb_.reset();
  fall_core();
  if (spec_.check("compare")) check_reset_outputs();
  prime_access(kRtt << LPS_CTRL_R_SHIFT, -1, "both resets");

  const bool timed = reset.pulse > 0 || reset.cycles > 0;
  if (reset.pulse > 0) rst_release_at_ = now_ + static_cast<uint64_t>(reset.pulse);
  if (reset.cycles > 0) rst_release_at_ = now_ + static_cast<uint64_t>(reset.cycles) * 2 * kClkHalf;
  const uint64_t cycle = 2 * kClkHalf;
  const uint64_t core_until = timed ? 0 : now_ + static_cast<uint64_t>(40 + rng_() % 8) * cycle;
  const uint64_t apb_until = now_ + static_cast<uint64_t>(24 + rng_() % 8) * cycle;
  bool core_requested = timed;
  bool apb_requested = false;
  while ((apb_in_reset_ || core_in_reset_) && !stop_) {
    if (!core_requested && now_ >= core_until) {
      core_requested = true;
      release_pending_ = true;
    }
    if (!apb_requested && now_ >= apb_until) {
      apb_requested = true;
      apb_release_pending_ = true;
    }
    advance();
  }
  const ApbResult first = finish_primed_access();
  figure("releases of both resets", "presetn " + std::to_string(apb_release_rises_ - core_fall_.rises) +
                                        " and rst_n " + std::to_string(rst_release_.rises - core_fall_.rises) +
                                        " pclk rises after the fall");

  const long edge = edges_after(ResetEdge{apb_release_rises_, false}, first.ready_edge);
  if (!first.timeout && edge <= kApbTakeFrom)
    fail("reset", "access after both resets saw pready high on pclk edge " + std::to_string(edge) +
                      " after the APB release, before edge " + std::to_string(kApbTakeFrom + 1));
  else if (!first.timeout)
    figure("pready after both resets", "on pclk edge " + std::to_string(edge) + " after the APB release and " +
                                           std::to_string(edges_after(core_release_, first.ready_edge)) +
                                           " after the core release");
  read_after_cut(reset);
}

void Bench::release_core() {
  dut_slot_ = -1;
  dut_base_ = bench_slot_ + 1;
  std::fill(marker_slot_.begin(), marker_slot_.end(), -1);
  std::fill(marker_seq_.begin(), marker_seq_.end(), -1);
  std::fill(up_slot_.begin(), up_slot_.end(), -1);
  all_up_slot_ = -1;
  for (auto& row : outputs_used_) std::fill(row.begin(), row.end(), 0);
  expected_ = Expected{};
  expected_.xbar = empty_xbar();

  // register values after core reset
  model_cfg_ = lps::ModelConfig{};
  model_cfg_.ports = kPorts;
  model_cfg_.engines = kEngines;
  model_cfg_.port_enable.assign(kPorts, true);
  model_cfg_.force_down.assign(kPorts, false);
  model_cfg_.quantum.assign(kPorts, {1, 1, 1, 1});
  initial_cfg_ = model_cfg_;
  rtt_applied_ = kRtt;
  changes_.clear();
  clears_.clear();
  counter_slack_.assign(kPorts, {});
  irq_enable_ = 0;
  irq_free_ = 0;
  irq_levels_.clear();
  irq_quiet_until_ = -1;
  history_valid_.clear();
  history_word_.clear();
  deferred_ = Deferred{};
  live_.clear();
  inflight_until_.clear();
  registers_ = std::make_unique<lps::Registers>(kPorts, kEngines);
  std::fill(port_samples_.begin(), port_samples_.end(), PortSample{});
  for (auto& row : inflight_) std::fill(row.begin(), row.end(), 0);
  if (model_failed_) return;
  try {
    model_ = std::make_unique<lps::Model>(model_cfg_);
  } catch (const std::exception& error) {
    model_failed_ = true;
    fail("compare", std::string("reference model cannot be built: ") + error.what());
  }
}

// =============================================================================
// Registers
// =============================================================================

ApbResult Bench::transfer(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  apb_.start(write, address, data, strobe);
  do advance();
  while (!apb_.result().done);
  return apb_.result();
}

bool Bench::reg_access(bool write, uint32_t address, uint32_t data, uint32_t& rdata) {
  const ApbResult result = transfer(write, address, data);
  rdata = result.rdata;
  if (result.timeout || result.error) {
    std::ostringstream text;
    text << (write ? "write " : "read ") << hex32(address) << (result.timeout ? " timed out" : " got pslverr");
    fail("apb", text.str());
    return false;
  }
  return true;
}

uint32_t Bench::reg_read(uint32_t address) {
  uint32_t data = 0;
  reg_access(false, address, 0, data);
  return data;
}

void Bench::reg_write(uint32_t address, uint32_t data) {
  uint32_t ignored = 0;
  reg_access(true, address, data, ignored);
}

// Writes at configuration take effect in the model in the slot after they
// complete. This is exact only while nothing has read them yet, which
// config_in_time() checks for every write.
void Bench::configure() {
  wait_core_seen();

  // QUANTUM last, because the link state machines never read it
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (const AccessSpec& access : spec_.accesses)
    if (access.at < 0) writes.emplace_back(access.address, access.data);
  writes.emplace_back(LPS_CTRL, LPS_CTRL_ENABLE_MASK | static_cast<uint32_t>(spec_.rtt) << LPS_CTRL_R_SHIFT);
  for (int o = 0; o < kPorts; ++o)
    if (quantum_written_[o]) writes.emplace_back(LPS_PORT_REG(o, LPS_QUANTUM), quantum_field(quantum_[o]));

  for (const auto& [address, data] : writes) {
    const lps::RegisterWrite write = registers_->decode(address, data, 0xF, model_cfg_);
    reg_write(address, data);
    if (!config_in_time(address))
      fail("configure", "write of " + hex32(address) + " at configuration completed in slot " +
                            std::to_string(dut_slot_) + ", too late to take effect in the model after it");
    registers_->apply(write);
    if (write.irq_enable) irq_enable_ = write.irq_enable_bits;
    if (write.control && model_) {
      model_cfg_ = write.cfg;
      model_->set_config(model_cfg_);
      changes_.push_back({dut_slot_ + 1, model_cfg_});
    }
  }
  figure("configuration written by slot", std::to_string(dut_slot_));
}

// The link state machines read CTRL and PORT_CTRL in the update of slot 63,
// which ends the hold after core reset, and LINK_CFG from slot 64. The other
// registers matter only from the slot in which a port reaches LINK_UP, and a
// port in LINK_DOWN or LINK_TRAIN now is not up before the slot after next,
// even at r = 0.
bool Bench::config_in_time(uint32_t address) const {
  const bool port_ctrl = address >= LPS_PORT_BASE && (address - LPS_PORT_BASE) % LPS_PORT_STRIDE == LPS_PORT_CTRL;
  if (address == LPS_CTRL || address == LPS_LINK_CFG || port_ctrl) return dut_slot_ + 1 < kHoldSlots;
  if (!model_) return true;
  for (int p = 0; p < kPorts; ++p)
    if (model_->link_state(p) > static_cast<int>(LPS_LINK_TRAIN)) return false;
  return true;
}

// The register model merges the written lanes into the controls, and
// refuses a CTRL write whose R is out of range.
bool Bench::model_register(uint32_t address, uint32_t data, lps::ModelConfig& cfg, uint32_t strobe) const {
  const lps::RegisterWrite write = registers_->decode(address, data, strobe, cfg);
  if (!write.control) return false;
  cfg = write.cfg;
  return true;
}

bool Bench::wait_links_up(long limit) {
  const long until = bench_slot_ + limit;
  while (all_up_slot_ < 0 && bench_slot_ < until && !stop_) advance();
  if (all_up_slot_ >= 0) return true;

  std::ostringstream text;
  text << "ports not up after " << limit << " slots:";
  int listed = 0;
  for (int p = 0; p < kPorts; ++p)
    if (up_slot_[p] < 0 && !spec_.never_up(p) && listed++ < 16) text << ' ' << p;
  if (listed > 16) text << " and " << listed - 16 << " more";
  fail("bringup", text.str());
  return false;
}

// =============================================================================
// Slot work
// =============================================================================

bool Bench::silenced(int port) const {
  for (const SilentSpec& entry : spec_.silent)
    if (entry.ports.contains(port) && (entry.until < 0 || dut_slot_ < entry.until)) return true;
  return false;
}

long Bench::traffic_slot() const {
  return traffic_start_ < 0 ? -1 : bench_slot_ - traffic_start_;
}

long Bench::traffic_slot_of(long dut_slot) const {
  return traffic_start_ < 0 ? -1 : dut_slot + dut_base_ - traffic_start_;
}

void Bench::drive_idle() {
  // rx_word is only defined in phase 0, so other phases carry noise
  top_->rx_valid = 0;
  for (int k = 0; k < 2 * kPorts; ++k) top_->rx_word[k] = static_cast<uint32_t>(next_fill());
}

// xorshift64
uint64_t Bench::next_fill() {
  fill_state_ ^= fill_state_ << 13;
  fill_state_ ^= fill_state_ >> 7;
  fill_state_ ^= fill_state_ << 17;
  return fill_state_;
}

void Bench::read_outputs() {
  tx_valid_ = 0;
  xbar_ = empty_xbar();
  if (core_in_reset_) return;

  tx_valid_ = top_->tx_valid;
  for (int p = 0; p < kPorts; ++p)
    tx_word_[p] = static_cast<uint64_t>(top_->tx_word[2 * p]) |
                  static_cast<uint64_t>(top_->tx_word[2 * p + 1]) << 32;

  xbar_raw_.assign(std::begin(top_->xbar_cfg.m_storage), std::end(top_->xbar_cfg.m_storage));
  for (int e = 0; e < kEngines; ++e)
    for (int o = 0; o < kPorts; ++o) {
      const int bit = (e * kWirePorts + o) * kXbarBits;
      uint64_t window = xbar_raw_[bit / 32];
      if (bit / 32 + 1 < static_cast<int>(xbar_raw_.size()))
        window |= static_cast<uint64_t>(xbar_raw_[bit / 32 + 1]) << 32;
      const uint64_t entry = window >> (bit % 32);
      xbar_[e][o].valid = (entry >> 6) & 1;
      xbar_[e][o].in_port = static_cast<int>(entry & 0x3F);
    }
}

void Bench::phase_checks() {
  if (top_->slot_start) fail("compare", "slot_start high in phase " + std::to_string(phase_));
  if (top_->tx_valid)
    fail("compare", "tx_valid " + hex(top_->tx_valid) + " in phase " + std::to_string(phase_));
  if (!std::equal(xbar_raw_.begin(), xbar_raw_.end(), std::begin(top_->xbar_cfg.m_storage)))
    fail("compare", "xbar_cfg changed in phase " + std::to_string(phase_) + " of slot " +
                        std::to_string(dut_slot_));
}

void Bench::slot_work() {
  ++bench_slot_;
  if (!core_in_reset_) ++dut_slot_;
  const long tslot = traffic_slot();

  read_outputs();
  if (!core_in_reset_) {
    if (spec_.check("compare")) compare_outputs();
    if (spec_.check("irq")) check_irq();
    observe_grants();
    if (deferred_.active && dut_slot_ >= deferred_.resolve_at) resolve_control();
  }

  // new cells
  const bool generating = tslot >= 0 && tslot < spec_.slots;
  std::vector<Destination> destinations;
  if (generating) {
    for (int p = 0; p < kPorts; ++p) {
      destinations.clear();
      generator_.generate(p, tslot, destinations);
      for (const Destination& destination : destinations) {
        Cell cell;
        cell.id = next_cell_id_++;
        cell.in_port = p;
        cell.out_port = destination.out_port;
        cell.tclass = destination.tclass;
        cards_[p].accept(cell);
        ++stats_.generated;
        if (spec_.window > 0 && tslot >= spec_.warmup && tslot < spec_.warmup + spec_.window)
          ++stats_.offered_in_window;
      }
    }
  }

  // links and line cards
  std::vector<Cell> arriving;
  rx_valid_ = 0;
  for (int p = 0; p < kPorts; ++p) {
    const LinkWord sent{((tx_valid_ >> p) & 1) != 0, tx_word_[p], epoch_};
    const LinkWord received = grant_links_[p].transfer(sent, tslot);
    GrantDelivery delivery{received.valid, received.word, received.epoch};

    // grant word with grants lost on the link
    const LinkWord& clean = grant_links_[p].last_sent();
    const bool with_grants = clean.valid && ((clean.word >> 54) & 1 || (clean.word >> 45) & 1);
    if (with_grants && (received.valid != clean.valid || received.word != clean.word)) {
      const GrantWord fields = decode_grant(clean.word);
      lost_grant_slots_[p].push_back(dut_slot_ - grant_delay_[p]);
      lost_grants_[p].push_back({dut_slot_ - grant_delay_[p], clean.epoch, {fields.grant[0], fields.grant[1]}});
    }

    std::vector<Cell> dispatched;
    const uint64_t word = cards_[p].step(delivery, egress_[p].report(), dispatched);
    track_card(p, word, dispatched);
    if (spec_.window > 0 && tslot >= spec_.warmup && tslot < spec_.warmup + spec_.window)
      for (const Cell& cell : dispatched) stats_.carried_in_window += cell.null ? 0 : 1;
    std::vector<Cell> arrived = data_lines_[p].transfer(std::move(dispatched));
    arriving.insert(arriving.end(), arrived.begin(), arrived.end());

    LinkWord sampled = ingress_links_[p].transfer({true, word, epoch_}, tslot);
    if (silenced(p)) sampled.valid = false;

    // A bad grant word shows at the block one ingress delay later.
    const long grant_faults = grant_links_[p].faults_applied();
    const long ingress_faults = ingress_links_[p].faults_applied();
    if (grant_faults != faults_seen_[2 * p])
      last_bad_[p] = std::max(last_bad_[p], dut_slot_ + ingress_delay_[p]);
    if (ingress_faults != faults_seen_[2 * p + 1]) last_bad_[p] = std::max(last_bad_[p], dut_slot_);
    faults_seen_[2 * p] = grant_faults;
    faults_seen_[2 * p + 1] = ingress_faults;
    if (sampled.valid) rx_valid_ |= uint64_t{1} << p;
    rx_word_[p] = sampled.word;
    if (!core_in_reset_) observe_sampled(p, sampled);
  }

  // crossbar and egress
  std::vector<std::string> errors;
  crossbar_.switch_cells(dut_slot_, epoch_, xbar_, arriving, egress_, errors);
  if (spec_.check("xbar"))
    for (const std::string& error : errors) fail("xbar", error);
  for (int o = 0; o < kPorts; ++o) {
    if (held(o, tslot)) continue;
    Cell cell;
    if (!egress_[o].drain(cell)) continue;
    if (stats_.seen.size() <= cell.id) stats_.seen.resize(cell.id + 1 + (cell.id >> 1), 0);
    if (stats_.seen[cell.id]++) {
      ++stats_.duplicates;
      if (spec_.check("cells"))
        fail("cells", "cell " + std::to_string(cell.id) + " from input " +
                          std::to_string(cell.in_port) + " delivered twice");
    } else {
      ++stats_.delivered;
    }
  }

  // block inputs of this slot
  top_->rx_valid = rx_valid_;
  for (int p = 0; p < kPorts; ++p) {
    top_->rx_word[2 * p] = static_cast<uint32_t>(rx_word_[p]);
    top_->rx_word[2 * p + 1] = static_cast<uint32_t>(rx_word_[p] >> 32);
  }
  if (!core_in_reset_) step_model();

  // CIOQ2 credit conservation (check in fabric.cpp)
  if (kEngines == 2 && model_ && !core_in_reset_) {
    settle_lost_grants();
    std::vector<std::string> violations;
    crossbar_.check_credits(dut_slot_, epoch_, model_cfg_.credit_cap & 0xFF, *model_, egress_,
                            violations);
    for (const std::string& text : violations) fail("credit", text);
  }
}

// A lost grant word whose link goes down before its status can arrive leaves
// cells that are never sent and never resolved. They leave the credit ledger
// in slot s + 17 of the down, once the audits of its sweep have started, so a
// class that the sweep missed shows its lost credits as a violation.
void Bench::settle_lost_grants() {
  constexpr long kSweepSlots = 17;
  for (int p = 0; p < kPorts; ++p) {
    const long rtt = grant_delay_[p] + ingress_delay_[p];
    std::vector<LostGrants>& pending = lost_grants_[p];
    for (size_t k = 0; k < pending.size();) {
      const LostGrants& lost = pending[k];
      // slot numbers restart at a core reset, so only downs of its epoch count
      long down = -1;
      for (size_t k = 0; k < down_slots_[p].size(); ++k) {
        const long slot = down_slots_[p][k];
        if (down_epochs_[p][k] == lost.epoch && slot >= lost.departed && slot < lost.departed + rtt) {
          down = slot;
          break;
        }
      }

      bool settled = lost.epoch != epoch_ || (down < 0 && dut_slot_ >= lost.departed + rtt);
      if (!settled && down >= 0 && dut_slot_ >= down + kSweepSlots) {
        for (const Grant& grant : lost.grants)
          if (grant.valid) crossbar_.strand(grant.out_port, grant.tclass);
        settled = true;
      }
      if (settled)
        pending.erase(pending.begin() + static_cast<long>(k));
      else
        ++k;
    }
  }
}

// ---------------------------------------------------------------------------
// Block outputs against the model
// ---------------------------------------------------------------------------
void Bench::mismatch(int port, const std::string& what, uint64_t expected, uint64_t seen) {
  ++mismatches_;
  std::ostringstream text;
  text << "slot " << dut_slot_ << " port " << port << ' ' << what << " expected " << hex(expected)
       << " seen " << hex(seen);
  fail("compare", text.str());
}

void Bench::compare_outputs() {
  if (!top_->slot_start) fail("compare", "slot_start low in phase 0 of slot " + std::to_string(dut_slot_));
  if (dut_slot_ > 0 && !model_) return;
  if (deferred_.active) {
    deferred_.seen.push_back(current_record());
    return;
  }
  if (!live_.empty() && compare_live()) return;

  for (int p = 0; p < kPorts && !stop_; ++p) {
    const bool seen = (tx_valid_ >> p) & 1;
    if (seen != expected_.tx_valid[p]) {
      mismatch(p, "tx_valid", expected_.tx_valid[p], seen);
    } else if (seen && tx_word_[p] != expected_.tx_word[p]) {
      mismatch(p, "tx_word", expected_.tx_word[p], tx_word_[p]);
      figure("  grants expected", grant_text(expected_.tx_word[p]));
      figure("  grants seen", grant_text(tx_word_[p]));
    }
  }
  for (int e = 0; e < kEngines && !stop_; ++e)
    for (int o = 0; o < kPorts && !stop_; ++o) {
      const XbarEntry& want = expected_.xbar[e][o];
      const XbarEntry& got = xbar_[e][o];
      if (want.valid != got.valid || (want.valid && want.in_port != got.in_port))
        mismatch(o, "xbar_cfg[" + std::to_string(e) + "]", (want.valid ? 0x40 : 0) | want.in_port,
                 (got.valid ? 0x40 : 0) | got.in_port);
    }
}

void Bench::step_model() {
  if (!model_) return;
  std::vector<bool> valid(kPorts);
  std::vector<uint64_t> words(kPorts);
  for (int p = 0; p < kPorts; ++p) {
    valid[p] = (rx_valid_ >> p) & 1;
    words[p] = rx_word_[p];
  }

  history_valid_.push_back(valid);
  history_word_.push_back(words);

  try {
    for (Candidate& candidate : live_) {
      candidate.model->step(valid, words);
      candidate.expected = model_record(*candidate.model);
    }
    model_->step(valid, words);
    rtt_applied_ = model_->rtt_applied();
    record_port_sample();
    registers_->image_observe(*model_);
    track_commits();
    for (int p = 0; p < kPorts; ++p) {
      expected_.tx_valid[p] = model_->tx_valid(p);
      expected_.tx_word[p] = expected_.tx_valid[p] ? model_->tx_word(p) : 0;
    }
    for (int e = 0; e < kEngines; ++e)
      for (int o = 0; o < kPorts; ++o) {
        const lps::Xbar entry = model_->xbar(e, o);
        expected_.xbar[e][o] = {entry.valid, entry.in_port};
      }

    // committed matching of this slot
    // Engine B commits the matching of the slot before, and the block's
    // grants are counted by matching.
    const auto in_window = [this](long matching) {
      const long window_slot = traffic_slot_of(matching);
      return spec_.window > 0 && window_slot >= spec_.warmup && window_slot < spec_.warmup + spec_.window;
    };
    std::vector<uint16_t>* image = image_ring_.empty() ? nullptr : &image_ring_[dut_slot_ % kRing];
    if (image)
      for (int i = 0; i < kPorts; ++i)
        for (int o = 0; o < kPorts; ++o)
          for (int c = 0; c < kClasses; ++c)
            (*image)[voq_index(i, o, c)] = static_cast<uint16_t>(model_->image(i, o, c));
    for (const lps::Model::Grant& grant : model_->last_commits()) {
      if (image) ++(*image)[voq_index(grant.in_port, grant.out_port, grant.tclass)];
      if (in_window(grant.engine == 1 ? dut_slot_ - 1 : dut_slot_))
        ++stats_.share_model[grant.out_port][grant.tclass];
    }
  } catch (const std::exception& error) {
    fail("compare", std::string("reference model stopped: ") + error.what());
    model_.reset();
    model_failed_ = true;
  }
}

// ---------------------------------------------------------------------------
// Grants leaving the block
// ---------------------------------------------------------------------------
void Bench::observe_grants() {
  const long first_matching = dut_slot_ - kLatency;
  if (first_matching >= 0)
    std::fill(outputs_used_[first_matching % kRing].begin(),
              outputs_used_[first_matching % kRing].end(), 0);

  // crossbar inputs must be distinct per sub-slot
  if (spec_.check("onetoone"))
    for (int e = 0; e < kEngines; ++e) {
      uint64_t inputs = 0;
      for (int o = 0; o < kPorts; ++o) {
        if (!xbar_[e][o].valid) continue;
        const uint64_t bit = uint64_t{1} << xbar_[e][o].in_port;
        if (inputs & bit)
          fail("onetoone", "slot " + std::to_string(dut_slot_) + " input " +
                               std::to_string(xbar_[e][o].in_port) + " configured twice in sub-slot " +
                               std::to_string(e));
        inputs |= bit;
      }
    }

  const long tslot = traffic_slot();
  for (int p = 0; p < kPorts; ++p) {
    if (!((tx_valid_ >> p) & 1) || !crc_ok(tx_word_[p])) continue;
    const GrantWord word = decode_grant(tx_word_[p]);

    if (word.marker) {
      marker_slot_[p] = dut_slot_;
      marker_seq_[p] = word.seq;
      const int offset = ingress_links_[p].faults().marker_offset;
      const int rtt = grant_delay_[p] + ingress_delay_[p];
      if (offset > 0 && offset < rtt) ingress_links_[p].plant_stale_seq(rtt - offset, word.seq);
    }

    for (int e = 0; e < kEngines; ++e) {
      const Grant& grant = word.grant[e];
      if (!grant.valid) continue;
      ++stats_.grants;
      if (spec_.window > 0 && tslot >= spec_.warmup && tslot < spec_.warmup + spec_.window)
        ++stats_.granted_in_window;

      const long matching = dut_slot_ - kLatency - delay_of(p);
      const auto where = [&] {
        std::ostringstream text;
        text << "slot " << dut_slot_ << " port " << p << " grant to output " << grant.out_port
             << " class " << grant.tclass << " of matching " << matching;
        return text.str();
      };
      if (matching >= 0) {
        uint64_t& used = outputs_used_[matching % kRing][e];
        const uint64_t bit = uint64_t{1} << grant.out_port;
        if (spec_.check("onetoone") && (used & bit)) fail("onetoone", where() + " repeats the output");
        used |= bit;
        const int voq = voq_index(p, grant.out_port, grant.tclass);
        if (!image_ring_.empty() && model_ && deferred_.active && matching >= deferred_.first)
          deferred_.image_checks.push_back({matching, voq, where()});
        else if (!image_ring_.empty() && model_ && image_ring_[matching % kRing][voq] == 0)
          fail("image", where() + " exceeds the image count");
        const long window_slot = traffic_slot_of(matching);
        if (spec_.window > 0 && window_slot >= spec_.warmup && window_slot < spec_.warmup + spec_.window)
          ++stats_.share_dut[grant.out_port][grant.tclass];
      }

      for (size_t t = 0; t < spec_.targets.size(); ++t) {
        const TargetSpec& target = spec_.targets[t];
        if (target.port != p || target.out_port != grant.out_port || target.tclass != grant.tclass ||
            tslot < 0)
          continue;
        if (target.kind == TargetSpec::kStreak) {
          if (stats_.streak_first[t] < 0) stats_.streak_first[t] = matching;
          stats_.streak_last[t] = matching;
          ++stats_.streak_count[t];
        }
        if ((target.kind == TargetSpec::kFirst || target.kind == TargetSpec::kSnapshot) &&
            stats_.first_grant[t] < 0)
          stats_.first_grant[t] = matching;
        if (target.kind != TargetSpec::kServed) continue;
        const long since =
            stats_.served_last[t] < 0 ? stats_.served_arrival[t] : stats_.served_last[t];
        stats_.served_wait[t] = std::max(stats_.served_wait[t], matching - since);
        stats_.served_last[t] = matching;
        ++stats_.served_count[t];
      }

      for (size_t k = 0; k < spec_.probes.size(); ++k) {
        if (spec_.probes[k] != p) continue;
        auto& arrivals = stats_.probe_arrivals[k][grant.out_port * kClasses + grant.tclass];
        if (arrivals.empty()) continue;
        const long latency = dut_slot_ - arrivals.front();
        arrivals.pop_front();
        if (stats_.latency_min[k] < 0 || latency < stats_.latency_min[k]) stats_.latency_min[k] = latency;
        if (latency > stats_.latency_max[k]) stats_.latency_max[k] = latency;
        ++stats_.latency_count[k];
      }
    }
  }
}

// ---------------------------------------------------------------------------
// Words reaching the block
// ---------------------------------------------------------------------------
void Bench::observe_sampled(int port, const LinkWord& sampled) {
  if (!sampled.valid || !crc_ok(sampled.word)) return;
  const IngressWord word = decode_ingress(sampled.word);

  if (word.marker_echo && marker_slot_[port] >= 0 && word.seq == marker_seq_[port] &&
      up_slot_[port] < 0) {
    up_slot_[port] = dut_slot_;
    bool all_up = true;
    for (int p = 0; p < kPorts; ++p) all_up &= up_slot_[p] >= 0 || spec_.never_up(p);
    if (all_up) all_up_slot_ = dut_slot_;
  }

  for (size_t t = 0; t < spec_.targets.size(); ++t) {
    const TargetSpec& target = spec_.targets[t];
    if (target.port != port || stats_.reference_slot[t] >= 0 || traffic_slot() < 0) continue;
    if (target.kind == TargetSpec::kFirst) {
      for (int a = 0; a < word.arr_count && a < 2; ++a)
        if (word.arr[a].out_port == target.out_port && word.arr[a].tclass == target.tclass)
          stats_.reference_slot[t] = dut_slot_;
    } else if (target.kind == TargetSpec::kSnapshot) {
      if (word.seq == target.out_port * kClasses + target.tclass && word.snap_count > 0)
        stats_.reference_slot[t] = dut_slot_;
    }
  }

  // snapshots with grants still in flight after this word's resolutions
  for (size_t t = 0; t < spec_.targets.size(); ++t) {
    const TargetSpec& target = spec_.targets[t];
    const int voq = target.out_port * kClasses + target.tclass;
    if (target.kind != TargetSpec::kSnapInFlight || target.port != port || word.seq != voq ||
        traffic_slot() < 0)
      continue;
    ++stats_.snapshots[t];
    const long inflight = std::count_if(inflight_until_.begin(), inflight_until_.end(), [&](const auto& entry) {
      return std::get<0>(entry) > dut_slot_ && std::get<1>(entry) == port && std::get<2>(entry) == voq;
    });
    if (inflight > 0) ++stats_.snapshots_inflight[t];
  }

  for (size_t t = 0; t < spec_.targets.size(); ++t) {
    const TargetSpec& target = spec_.targets[t];
    if (target.kind != TargetSpec::kServed || target.port != port || stats_.served_arrival[t] >= 0)
      continue;
    for (int a = 0; a < word.arr_count && a < 2; ++a)
      if (word.arr[a].out_port == target.out_port && word.arr[a].tclass == target.tclass)
        stats_.served_arrival[t] = dut_slot_;
  }

  for (size_t k = 0; k < spec_.probes.size(); ++k) {
    if (spec_.probes[k] != port) continue;
    for (int a = 0; a < word.arr_count && a < 2; ++a)
      stats_.probe_arrivals[k][word.arr[a].out_port * kClasses + word.arr[a].tclass].push_back(dut_slot_);
  }
}

// =============================================================================
// Case events during traffic
// =============================================================================

void Bench::run_until(long tslot) {
  while (traffic_slot() < tslot && !stop_) {
    if (watching()) watch_read();
    else if (spec_.check("imgport")) probe_image();
    else advance();
  }
}

void Bench::run_traffic() {
  struct Event {
    long at;
    const ResetSpec* reset;
    const AccessSpec* access;
  };
  std::vector<Event> events;
  for (const ResetSpec& reset : spec_.resets) events.push_back({reset.at, &reset, nullptr});
  for (const AccessSpec& access : spec_.accesses)
    if (access.at >= 0) events.push_back({access.at, nullptr, &access});
  std::stable_sort(events.begin(), events.end(),
                   [](const Event& a, const Event& b) { return a.at < b.at; });

  for (const Event& event : events) {
    run_until(event.at);
    if (stop_) return;
    if (event.access) {
      case_access(*event.access);
    } else if (event.reset->domain == ResetSpec::kApb) {
      figure("APB reset at traffic slot", std::to_string(traffic_slot()));
      reset_apb(*event.reset);
    } else {
      const bool both = event.reset->domain == ResetSpec::kBoth;
      figure(both ? "both resets at traffic slot" : "core reset at traffic slot", std::to_string(traffic_slot()));
      if (both)
        reset_together(*event.reset);
      else
        reset_core(*event.reset);
      configure();
      if (spec_.check("status")) check_status_after_reset();
      if (wait_links_up(kBringUpLimit)) figure("links up again at slot", std::to_string(all_up_slot_));
    }
  }
  run_until(spec_.slots - 1);
}

void Bench::case_access(const AccessSpec& access) {
  std::ostringstream where;
  where << (access.write ? "write " : "read ") << hex32(access.address) << " at traffic slot "
        << traffic_slot() << " (slot " << dut_slot_ << ")";
  if (!access.write && access.from_model) {
    model_read(access.address, access.mask, where.str(), false);
    return;
  }

  const lps::RegisterWrite write = access.write ? registers_->decode(access.address, access.data, access.strobe, model_cfg_)
                                                : lps::RegisterWrite{};
  const bool error_predicted = access.write ? write.error : registers_->type(access.address) == lps::REG_UNMAPPED;
  if (error_predicted != access.error)
    fail("register", where.str() + (access.error ? " expects pslverr, which the register model does not predict"
                                                 : " expects no pslverr, but the register model predicts it"));

  const bool control = write.control && model_;
  if (control) {
    deferred_ = Deferred{};
    deferred_.active = true;
    deferred_.first = dut_slot_;
    deferred_.resolve_at = std::numeric_limits<long>::max();
    deferred_.cfg = write.cfg;
    deferred_.address = access.address;
  }

  // status registers written through the APB port
  const bool irq_register = access.write && (access.address == LPS_IRQ_ENABLE || access.address == LPS_IRQ_STATUS);
  const std::array<long, 3> irq_before = irq_events();
  const bool counter = write.counter_port >= 0;
  const int counter_before = counter && model_ ? model_->counter(write.counter_port, write.counter_event) : 0;
  if (irq_register) irq_quiet_until_ = std::numeric_limits<long>::max();

  // An image read may return the count from the start of the write on.
  const uint32_t image_before = write.image_read && model_ ? registers_->image_value(write.image_select_bits, *model_) : 0;

  const long start_slot = dut_slot_;
  const ApbResult result = transfer(access.write, access.address, access.data, access.strobe);
  const bool completed = !result.error && !result.timeout;
  if ((irq_register || counter) && completed) clear_status(write, irq_before, counter_before);
  if (access.write && completed) {
    registers_->apply(write);
    if (write.image_read) {
      registers_->image_expect(image_before);
      if (model_) registers_->image_observe(*model_);
    }
  }
  if (irq_register) irq_quiet_until_ = dut_slot_ + 1;
  if (result.timeout) fail("register", where.str() + " timed out");
  if (!result.timeout && result.error != access.error)
    fail("register", where.str() + (access.error ? " completed without pslverr" : " got pslverr"));
  // SLOT is compared with the slots that the read spans
  if (!access.write && access.address == LPS_SLOT && !result.error) {
    const long seen = result.rdata & 0xFFFF;
    bool within = false;
    for (long slot = start_slot - 1; slot <= dut_slot_ && !within; ++slot) within = (slot & 0xFFFF) == seen;
    if (!within)
      fail("register", where.str() + " returned slot " + std::to_string(seen) + ", the read spans slots " +
                           std::to_string(start_slot) + " to " + std::to_string(dut_slot_));
  } else if (!access.write && !result.error && (result.rdata & access.mask) != (access.data & access.mask))
    fail("register", where.str() + " returned " + hex32(result.rdata) + " expected " + hex32(access.data) +
                         " under mask " + hex32(access.mask));
  figure(where.str(), (result.error ? "pslverr" : "done") +
                          (access.write ? std::string() : std::string(", data ") + hex32(result.rdata)));

  if (control) {
    deferred_.apply = completed;
    if (deferred_.apply) model_cfg_ = write.cfg;
    deferred_.last = dut_slot_ + 1;
    deferred_.resolve_at = dut_slot_ + 3;
    // Give the write time to show its slot of effect before the next one,
    // because a cancelled grant shows only in the crossbar configuration
    // L + R slots after its matching.
    while (deferred_.active && !stop_) advance();
    const long until = bench_slot_ + kLatency + rtt_applied_ + 4;
    while (!live_.empty() && bench_slot_ < until && !stop_) advance();
  }
}

// =============================================================================
// Control writes whose slot of effect is free
// =============================================================================

// The model is run again from core reset with the write applied at each
// slot the APB access spans. The DUT must match one of these runs.
std::unique_ptr<lps::Model> Bench::replay(const std::vector<ControlChange>& changes, long from,
                                          std::vector<SlotRecord>* outputs, bool fill_images) {
  auto model = std::make_unique<lps::Model>(initial_cfg_);
  size_t next = 0;
  size_t next_clear = 0;
  for (size_t k = 0; k < history_valid_.size(); ++k) {
    const long slot = static_cast<long>(k);
    for (; next < changes.size() && changes[next].slot <= slot; ++next)
      model->set_config(changes[next].cfg, changes[next].point);
    model->step(history_valid_[k], history_word_[k]);
    for (; next_clear < clears_.size() && clears_[next_clear].slot <= slot; ++next_clear)
      apply_clear(*model, clears_[next_clear]);
    if (slot < from) continue;

    if (outputs) outputs->push_back(model_record(*model));
    if (fill_images && !image_ring_.empty()) {
      std::vector<uint16_t>& image = image_ring_[slot % kRing];
      for (int i = 0; i < kPorts; ++i)
        for (int o = 0; o < kPorts; ++o)
          for (int c = 0; c < kClasses; ++c)
            image[voq_index(i, o, c)] = static_cast<uint16_t>(model->image(i, o, c));
      for (const lps::Model::Grant& grant : model->last_commits())
        ++image[voq_index(grant.in_port, grant.out_port, grant.tclass)];
    }
  }
  for (; next < changes.size(); ++next) model->set_config(changes[next].cfg, changes[next].point);
  return model;
}

std::string Bench::record_difference(const SlotRecord& expected, const SlotRecord& seen, long slot) const {
  std::ostringstream text;
  for (int p = 0; p < kPorts; ++p) {
    const bool want = (expected.tx_valid >> p) & 1;
    const bool got = (seen.tx_valid >> p) & 1;
    if (want != got || (want && expected.tx_word[p] != seen.tx_word[p])) {
      text << "slot " << slot << " port " << p << " tx_word expected "
           << (want ? hex(expected.tx_word[p]) : "none") << " seen " << (got ? hex(seen.tx_word[p]) : "none");
      return text.str();
    }
  }
  for (int e = 0; e < kEngines; ++e)
    for (int o = 0; o < kPorts; ++o) {
      const XbarEntry& want = expected.xbar[e][o];
      const XbarEntry& got = seen.xbar[e][o];
      if (want.valid != got.valid || (want.valid && want.in_port != got.in_port)) {
        text << "slot " << slot << " xbar_cfg[" << e << "][" << o << "] expected "
             << (want.valid ? std::to_string(want.in_port) : "invalid") << " seen "
             << (got.valid ? std::to_string(got.in_port) : "invalid");
        return text.str();
      }
    }
  return {};
}

void Bench::resolve_control() {
  deferred_.active = false;
  // slots of effect, each at every point of the step that reads the register
  std::vector<std::pair<long, int>> slots;
  const std::vector<int> points = effect_points(deferred_.address);
  if (deferred_.apply)
    for (long slot = deferred_.last; slot >= deferred_.first; --slot)
      for (const int point : points) slots.emplace_back(slot, point);
  if (!deferred_.apply) slots.emplace_back(-1, 0);

  // consistent runs as bases
  std::vector<std::vector<ControlChange>> bases{changes_};
  for (const Candidate& candidate : live_) bases.push_back(candidate.changes);

  std::vector<Candidate> matching;
  Candidate fallback;
  std::string first_difference;
  try {
    for (size_t run = 0; run < bases.size() * slots.size() && matching.size() < kLiveRuns; ++run) {
      const auto [slot, point] = slots[run % slots.size()];
      Candidate candidate;
      candidate.slot = slot;
      candidate.point = point;
      candidate.changes = bases[run / slots.size()];
      if (slot >= 0) candidate.changes.push_back({slot, deferred_.cfg, point});
      std::stable_sort(candidate.changes.begin(), candidate.changes.end(),
                       [](const ControlChange& a, const ControlChange& b) {
                         return a.slot != b.slot ? a.slot < b.slot : a.point < b.point;
                       });
      std::vector<SlotRecord> outputs;
      candidate.model = replay(candidate.changes, deferred_.first, &outputs, false);
      candidate.expected = outputs.empty() ? SlotRecord{} : outputs.back();
      std::string difference;
      for (size_t k = 0; k < deferred_.seen.size() && difference.empty(); ++k)
        difference = k < outputs.size() ? record_difference(outputs[k], deferred_.seen[k],
                                                            deferred_.first + 1 + static_cast<long>(k))
                                        : "no model output";
      // A run whose state equals one already kept adds nothing.
      const uint64_t fingerprint = candidate.model ? candidate.model->fingerprint() : 0;
      const bool repeated = std::any_of(matching.begin(), matching.end(), [&](const Candidate& kept) {
        return kept.model->fingerprint() == fingerprint;
      });
      if (difference.empty() && repeated) continue;
      if (difference.empty()) {
        matching.push_back(std::move(candidate));
      } else if (!fallback.model) {
        fallback = std::move(candidate);
        first_difference = difference;
      }
    }
    if (matching.size() >= kLiveRuns)
      figure("model runs", "limit of " + std::to_string(kLiveRuns) + " reached, later runs not tried");
    if (matching.empty()) {
      ++mismatches_;
      fail("compare", first_difference + " (no slot of effect of the write matches)");
      matching.push_back(std::move(fallback));
    }
  } catch (const std::exception& error) {
    fail("compare", std::string("reference model stopped in a replay: ") + error.what());
    model_.reset();
    model_failed_ = true;
    return;
  }

  adopted_slot_ = matching.front().slot;
  adopted_point_ = matching.front().point;
  changes_ = matching.front().changes;
  if (!changes_.empty()) model_cfg_ = changes_.back().cfg;
  model_ = std::move(matching.front().model);
  live_.clear();
  for (size_t k = 1; k < matching.size(); ++k) live_.push_back(std::move(matching[k]));
  replay(changes_, deferred_.first, nullptr, true);

  for (const Deferred::ImageCheck& check : deferred_.image_checks)
    if (image_ring_[check.matching % kRing][check.voq] == 0) fail("image", check.where + " exceeds the image count");
  deferred_.image_checks.clear();
  deferred_.seen.clear();
  if (live_.empty() && adopted_slot_ >= 0)
    figure("control write took effect", effect_text());
}

// Points of a step that tell apart a write of this register. In IQ64 every
// reader follows the words of the slot, so the step boundary is enough. In
// CIOQ2 engine B samples and commits between the reads of engine A.
std::vector<int> Bench::effect_points(uint32_t address) const {
  using M = lps::Model;
  if (kEngines == 1) return {M::POINT_WORDS};
  const uint32_t offset = (address - LPS_PORT_BASE) % LPS_PORT_STRIDE;
  const bool port_register = address >= LPS_PORT_BASE;
  if (address == LPS_CTRL || (port_register && offset == LPS_PORT_CTRL))
    return {M::POINT_SAMPLE_B, M::POINT_SAMPLE_A, M::POINT_WORDS};
  if (port_register && offset == LPS_QUANTUM) return {M::POINT_SAMPLE_B, M::POINT_WORDS};
  if (address == LPS_CREDIT_CFG) return {M::POINT_SAMPLE_A, M::POINT_WORDS};
  return {M::POINT_WORDS};
}

std::string Bench::effect_text() const {
  static const char* const kPoints[] = {"before the words", "before engine A samples",
                                        "before engine B commits", "before engine B samples",
                                        "before engine A commits"};
  if (adopted_slot_ < 0) return std::string("never, the write was refused");
  return "in the step of slot " + std::to_string(adopted_slot_) + ", " + kPoints[adopted_point_];
}

// Returns false when no run matches, so that the slot is reported as usual.
bool Bench::compare_live() {
  const SlotRecord seen = current_record();
  const SlotRecord adopted = expected_record();
  const std::string adopted_difference = record_difference(adopted, seen, dut_slot_);
  live_.erase(std::remove_if(live_.begin(), live_.end(),
                             [&](const Candidate& candidate) {
                               return !record_difference(candidate.expected, seen, dut_slot_).empty();
                             }),
              live_.end());
  if (!adopted_difference.empty()) {
    if (live_.empty()) return false;
    adopted_slot_ = live_.front().slot;
    adopted_point_ = live_.front().point;
    changes_ = live_.front().changes;
    if (!changes_.empty()) model_cfg_ = changes_.back().cfg;
    model_ = std::move(live_.front().model);
    live_.erase(live_.begin());
    replay(changes_, std::max(0L, dut_slot_ - kRing + 1), nullptr, true);
  }
  if (live_.empty())
    figure("control write took effect", effect_text());
  return true;
}

Bench::SlotRecord Bench::current_record() const {
  SlotRecord record{tx_valid_, tx_word_, xbar_};
  return record;
}

Bench::SlotRecord Bench::expected_record() const {
  SlotRecord record;
  record.xbar = expected_.xbar;
  for (int p = 0; p < kPorts; ++p)
    if (expected_.tx_valid[p]) {
      record.tx_valid |= uint64_t{1} << p;
      record.tx_word[p] = expected_.tx_word[p];
    }
  return record;
}

Bench::SlotRecord Bench::model_record(const lps::Model& model) const {
  SlotRecord record;
  record.xbar = empty_xbar();
  for (int p = 0; p < kPorts; ++p)
    if (model.tx_valid(p)) {
      record.tx_valid |= uint64_t{1} << p;
      record.tx_word[p] = model.tx_word(p);
    }
  for (int e = 0; e < kEngines; ++e)
    for (int o = 0; o < kPorts; ++o) {
      const lps::Xbar entry = model.xbar(e, o);
      record.xbar[e][o] = {entry.valid, entry.in_port};
    }
  return record;
}

// =============================================================================
// Status written through the registers
// =============================================================================

void Bench::apply_clear(lps::Model& model, const ModelClear& clear) const {
  if (clear.irq_bits) model.clear_irq(clear.irq_bits);
  if (clear.port >= 0) model.clear_counter(clear.port, static_cast<lps::Event>(clear.event));
}

// events behind the IRQ_STATUS bits, summed over the ports
std::array<long, 3> Bench::irq_events() const {
  std::array<long, 3> events{};
  if (!model_) return events;
  for (int p = 0; p < kPorts; ++p) {
    events[0] += model_->counter(p, lps::EVENT_LINK_DOWN);
    events[1] += model_->counter(p, lps::EVENT_FORCED_DOWN);
    events[2] += model_->counter(p, lps::EVENT_RTT_ERR);
  }
  return events;
}

// A clear lands somewhere in the access, so an event counted during the
// access may be kept by the block. Such an IRQ_STATUS bit is left free until
// the next clear, and such counter increments are allowed above the model.
void Bench::clear_status(const lps::RegisterWrite& write, const std::array<long, 3>& irq_events_before,
                         int counter_before) {
  if (!model_) return;
  ModelClear clear{dut_slot_, 0, -1, 0};
  if (write.irq_enable) {
    irq_enable_ = write.irq_enable_bits;
    return;
  }
  if (write.irq_clear) {
    clear.irq_bits = write.irq_clear;
    const std::array<long, 3> after = irq_events();
    for (int k = 0; k < 3; ++k) {
      const uint32_t bit = 1u << k;
      if (!(clear.irq_bits & bit)) continue;
      if (after[k] != irq_events_before[k])
        irq_free_ |= bit;
      else
        irq_free_ &= ~bit;
    }
  } else if (write.counter_port >= 0) {
    clear.port = write.counter_port;
    clear.event = write.counter_event;
    counter_slack_[clear.port][clear.event] = model_->counter(clear.port, write.counter_event) - counter_before;
  } else {
    return;
  }
  apply_clear(*model_, clear);
  for (Candidate& candidate : live_) apply_clear(*candidate.model, clear);
  clears_.push_back(clear);
}

// The pin is driven in the pclk domain through a two-stage synchronizer. It
// follows the core within three pclk cycles, so the levels of the last
// kIrqLag slots are accepted. It is low while presetn is low and shows the
// core again from the second pclk edge after the release.
void Bench::check_irq() {
  // A slot that is not compared accepts either level, so that the lag of
  // the pin still covers an event of its last slots.
  const bool seen = top_->irq;
  const auto skip = [this]() {
    irq_levels_.push_front({false, true});
    if (irq_levels_.size() > kIrqLag) irq_levels_.pop_back();
  };
  if (apb_in_reset_) {
    if (seen) fail("irq", "slot " + std::to_string(dut_slot_) + " irq high while presetn is low");
    skip();
    return;
  }
  if (pclk_rises_ < apb_release_rises_ + 2 || !model_ || deferred_.active || dut_slot_ <= irq_quiet_until_) {
    skip();
    return;
  }
  // Runs not yet told apart each give a level, and any of them may be right.
  bool must = (model_->irq_status() & irq_enable_ & ~irq_free_) != 0;
  bool may = ((model_->irq_status() | irq_free_) & irq_enable_) != 0;
  for (const Candidate& candidate : live_) {
    must &= (candidate.model->irq_status() & irq_enable_ & ~irq_free_) != 0;
    may |= ((candidate.model->irq_status() | irq_free_) & irq_enable_) != 0;
  }
  irq_levels_.push_front({must, may});
  if (irq_levels_.size() > kIrqLag) irq_levels_.pop_back();
  const bool right = std::any_of(irq_levels_.begin(), irq_levels_.end(), [seen](const IrqLevel& level) {
    return seen ? level.may : !level.must;
  });
  ++irq_compared_;
  if (seen) ++irq_high_;
  if (!right) {
    std::ostringstream text;
    text << "slot " << dut_slot_ << " irq " << seen << ", model IRQ_STATUS " << hex32(model_->irq_status())
         << " IRQ_ENABLE " << hex32(irq_enable_);
    fail("irq", text.str());
  }
}

// =============================================================================
// Register reads compared with the register model
// =============================================================================

// PORT_STATUS and CREDIT of every port as each run would have them read in
// phase 4 of this slot
void Bench::record_port_sample() {
  PortSample& sample = port_samples_[dut_slot_ % kRing];
  sample.slot = dut_slot_;
  sample.phase4 = 0;
  sample.values.clear();
  std::vector<const lps::Model*> runs{model_.get()};
  for (const Candidate& candidate : live_) runs.push_back(candidate.model.get());
  for (const lps::Model* run : runs) {
    std::vector<lps::RegisterValue> values;
    for (int p = 0; p < kPorts; ++p) {
      values.push_back(registers_->value(LPS_PORT_REG(p, LPS_PORT_STATUS), model_cfg_, *run));
      values.push_back(registers_->value(LPS_PORT_REG(p, LPS_CREDIT), model_cfg_, *run));
    }
    sample.values.push_back(std::move(values));
  }
}

// A port register read is taken in phase 4 of a slot that lies between the
// pclk edge that samples the setup phase and the one that samples pready.
// Returns the reason when no such slot holds the value seen.
std::string Bench::timed_read(uint32_t address, uint32_t seen, uint32_t mask, const ApbResult& result,
                              long start_slot) {
  const int port = static_cast<int>((address - LPS_PORT_BASE) / LPS_PORT_STRIDE);
  const int which = (address - LPS_PORT_BASE) % LPS_PORT_STRIDE == LPS_CREDIT ? 1 : 0;
  const auto matches = [&](const PortSample& sample) {
    for (const auto& run : sample.values) {
      const lps::RegisterValue& value = run[2 * port + which];
      if ((seen & value.mask & mask) == (value.value & value.mask & mask)) return true;
    }
    return false;
  };

  ++timed_reads_;
  int slots = 0;
  int first_match = -1;
  std::vector<uint32_t> distinct;
  std::ostringstream inside;
  for (long slot = std::max(0L, start_slot - 1); slot <= dut_slot_; ++slot) {
    const PortSample& sample = port_samples_[slot % kRing];
    if (sample.slot != slot || sample.phase4 == 0) continue;
    if (sample.phase4 <= result.setup_edge || sample.phase4 + 2 * kClkHalf >= result.ready_edge) continue;
    const uint32_t value = sample.values.front()[2 * port + which].value;
    if (std::find(distinct.begin(), distinct.end(), value) == distinct.end()) distinct.push_back(value);
    inside << ' ' << slot << ':' << hex32(value);
    if (first_match < 0 && matches(sample)) first_match = slots;
    ++slots;
  }
  if (distinct.size() > 1) ++timed_spread_;
  if (first_match >= 0) {
    ++timed_slot_used_[std::min<size_t>(static_cast<size_t>(first_match), timed_slot_used_.size() - 1)];
    return {};
  }

  // slots outside the access that would have matched, for the report
  ++timed_wrong_;
  std::ostringstream text;
  if (slots == 0)
    text << "no phase 4 lies within the access";
  else
    text << "returned " << hex32(seen) << ", phase 4 of slots" << inside.str();
  std::string outside;
  for (long slot = std::max(0L, start_slot - 8); slot <= dut_slot_; ++slot) {
    const PortSample& sample = port_samples_[slot % kRing];
    if (sample.slot == slot && matches(sample)) outside += " " + std::to_string(slot);
  }
  text << (outside.empty() ? ", no nearby slot matches" : ", the value of slots" + outside);
  return text.str();
}

void Bench::model_read(uint32_t address, uint32_t mask, const std::string& where, bool quiet) {
  if (!model_) {
    fail("register", where + " has no model to compare with");
    return;
  }
  if (address == LPS_IMG_DATA) {
    image_data_read(where);
    return;
  }
  if (address == LPS_SLOT) {
    fail("register", where + " reads SLOT, which is compared by value");
    return;
  }

  const lps::RegisterType kind = registers_->type(address);
  const bool timed = registers_->port_register(address) && kind == lps::REG_RO;
  const auto run_values = [&] {
    std::vector<lps::RegisterValue> values{registers_->value(address, model_cfg_, *model_)};
    for (const Candidate& candidate : live_) values.push_back(registers_->value(address, model_cfg_, *candidate.model));
    return values;
  };
  std::vector<lps::RegisterValue> accepted = timed ? std::vector<lps::RegisterValue>{} : run_values();

  const long start_slot = dut_slot_;
  const ApbResult result = transfer(false, address, 0);
  ++model_reads_;
  std::string wrong;
  if (result.timeout) {
    wrong = "timed out";
  } else if (result.error != (kind == lps::REG_UNMAPPED)) {
    wrong = result.error ? "got pslverr" : "completed without pslverr at an unmapped address";
  } else if (!result.error && timed) {
    wrong = timed_read(address, result.rdata, mask, result, start_slot);
  } else if (!result.error && model_) {
    for (const lps::RegisterValue& value : run_values()) accepted.push_back(value);
    uint32_t free_bits = 0;
    if (address == LPS_IRQ_STATUS) free_bits = irq_free_;
    bool right = false;
    if (kind == lps::REG_RC) {
      // a count read between the lowest count before and the highest after
      const uint32_t offset = (address - LPS_PORT_BASE) % LPS_PORT_STRIDE;
      const int port = static_cast<int>((address - LPS_PORT_BASE) / LPS_PORT_STRIDE);
      const int event = static_cast<int>((offset - LPS_CNT_CRC) / 4);
      uint32_t lowest = accepted.front().value;
      uint32_t highest = accepted.front().value;
      for (const lps::RegisterValue& value : accepted) {
        lowest = std::min(lowest, value.value);
        highest = std::max(highest, value.value);
      }
      highest += static_cast<uint32_t>(counter_slack_[port][event]);
      right = result.rdata >= lowest && result.rdata <= highest;
    } else {
      for (const lps::RegisterValue& value : accepted)
        right |= (result.rdata & value.mask & mask & ~free_bits) == (value.value & value.mask & mask & ~free_bits);
    }
    if (!right) {
      std::ostringstream text;
      text << "returned " << hex32(result.rdata) << ", model";
      for (const lps::RegisterValue& value : accepted) text << ' ' << hex32(value.value) << '/' << hex32(value.mask);
      wrong = text.str();
    }
  }

  if (!wrong.empty()) {
    ++model_reads_wrong_;
    fail("register", where + " " + wrong);
  } else if (!quiet) {
    figure(where, (result.error ? std::string("pslverr") : "data " + hex32(result.rdata)) + " as the model");
  }
}

// IMG_DATA is read again while its valid bit is low and a read is
// outstanding. Without an outstanding read the first read must be valid.
void Bench::image_data_read(const std::string& where) {
  ++image_model_reads_;
  for (int poll = 0; poll < 8 && !stop_; ++poll) {
    const ApbResult result = transfer(false, LPS_IMG_DATA, 0);
    if (result.timeout || result.error) {
      ++model_reads_wrong_;
      fail("register", where + (result.timeout ? " timed out" : " got pslverr"));
      return;
    }
    std::ostringstream expected;
    for (const uint32_t value : registers_->image_expected()) expected << ' ' << hex32(value);
    switch (registers_->image_check(result.rdata)) {
      case lps::Registers::IMAGE_WAITING:
        continue;
      case lps::Registers::IMAGE_RIGHT:
        figure(where, "IMG_DATA " + hex32(result.rdata) + " as the model after " + std::to_string(poll + 1) + " reads");
        return;
      case lps::Registers::IMAGE_BUSY:
        ++image_model_busy_;
        figure(where, "IMG_DATA " + hex32(result.rdata) + ", busy, model" + expected.str());
        return;
      case lps::Registers::IMAGE_WRONG:
        ++model_reads_wrong_;
        fail("register", where + " IMG_DATA " + hex32(result.rdata) + " after " + std::to_string(poll + 1) +
                             " reads, model" + (expected.str().empty() ? " unchanged" : expected.str()) +
                             ", selection " + hex32(registers_->image_select()));
        return;
    }
  }
  ++model_reads_wrong_;
  fail("register", where + " IMG_DATA not valid after 8 reads");
}

bool Bench::watching() const {
  const long tslot = traffic_slot();
  return std::any_of(spec_.watches.begin(), spec_.watches.end(),
                     [tslot](const WatchSpec& watch) { return tslot >= watch.from && tslot < watch.until; });
}

void Bench::watch_read() {
  std::vector<uint32_t> addresses;
  const long tslot = traffic_slot();
  for (const WatchSpec& watch : spec_.watches)
    if (tslot >= watch.from && tslot < watch.until)
      for (int p = watch.ports.first; p <= watch.ports.last; ++p)
        addresses.push_back(LPS_PORT_REG(p, watch.offset));
  const uint32_t address = addresses[watch_next_++ % addresses.size()];
  std::ostringstream where;
  where << "read " << hex32(address) << " at traffic slot " << tslot << " (slot " << dut_slot_ << ")";
  model_read(address, 0xFFFFFFFFu, where.str(), true);
}

// =============================================================================
// Image read port
// =============================================================================

// Changes of true VOQ occupancy, delayed like the ingress word that reports
// them, give the occupancy as the block has been told it.
void Bench::track_card(int port, uint64_t word, const std::vector<Cell>& dispatched) {
  std::vector<std::pair<int, int>> changes;
  const IngressWord ingress = decode_ingress(word);
  for (int a = 0; a < ingress.arr_count && a < 2; ++a)
    changes.emplace_back(ingress.arr[a].out_port * kClasses + ingress.arr[a].tclass, 1);
  for (const Cell& cell : dispatched)
    if (!cell.null) changes.emplace_back(cell.out_port * kClasses + cell.tclass, -1);

  for (const auto& [voq, change] : card_lines_[port].transfer(std::move(changes))) {
    seen_occupancy_[port][voq] += change;
    last_change_[port][voq] = dut_slot_;
  }
}

// A grant of matching m is in flight until the ingress word sampled in slot
// m + L + R, which carries its status and the VOQ it was taken from.
void Bench::track_commits() {
  while (!inflight_until_.empty() && std::get<0>(inflight_until_.front()) <= dut_slot_) {
    const auto [slot, in_port, voq] = inflight_until_.front();
    inflight_until_.pop_front();
    --inflight_[in_port][voq];
    last_change_[in_port][voq] = dut_slot_;
  }
  // link downs after a commit
  for (int p = 0; p < kPorts; ++p) {
    const bool up = model_->link_state(p) == LPS_LINK_UP;
    if (was_up_[p] && !up) {
      ++downs_[p];
      down_slots_[p].push_back(dut_slot_);
      down_epochs_[p].push_back(epoch_);
      if (last_commit_[p] == dut_slot_ - 1) ++downs_after_commit_[p];
    }
    was_up_[p] = up;
  }

  for (const lps::Model::Grant& grant : model_->last_commits()) {
    const int voq = grant.out_port * kClasses + grant.tclass;
    last_commit_[grant.in_port] = dut_slot_;
    ++inflight_[grant.in_port][voq];
    last_change_[grant.in_port][voq] = dut_slot_;
    inflight_until_.emplace_back(dut_slot_ + kLatency + rtt_applied_, grant.in_port, voq);
  }
  for (int p = 0; p < kPorts; ++p)
    if (model_->link_state(p) != LPS_LINK_UP) last_bad_[p] = std::max(last_bad_[p], dut_slot_);
}

int Bench::true_image(int in_port, int voq) const {
  return seen_occupancy_[in_port][voq] - inflight_[in_port][voq];
}

// A VOQ is compared only when it did not change from the slot before the
// write to the end of the read, because the read may land anywhere in a slot.
void Bench::probe_image() {
  int in_port = -1;
  for (int k = 0; k < kPorts && in_port < 0; ++k) {
    const int p = (probe_input_ + k) % kPorts;
    if (dut_slot_ - last_bad_[p] >= image_settle_ && up_slot_[p] >= 0) in_port = p;
  }
  if (in_port < 0 || !model_) {
    run_slots(4);
    return;
  }
  probe_input_ = (in_port + 1) % kPorts;

  // quiet nonempty VOQ first
  const int voqs = kPorts * kClasses;
  int voq = -1;
  int quietest = probe_cursor_[in_port];
  for (int k = 0; k < voqs && voq < 0; ++k) {
    const int candidate = (probe_cursor_[in_port] + k) % voqs;
    if (last_change_[in_port][candidate] < last_change_[in_port][quietest]) quietest = candidate;
    if (true_image(in_port, candidate) != 0 && last_change_[in_port][candidate] < dut_slot_ - 16)
      voq = candidate;
  }
  if (voq < 0) voq = quietest;
  probe_cursor_[in_port] = (voq + 1) % voqs;

  const long start = dut_slot_;
  const uint32_t select = static_cast<uint32_t>(in_port) << LPS_IMG_SEL_INPUT_SHIFT |
                          static_cast<uint32_t>(voq) << LPS_IMG_SEL_VOQ_SHIFT;
  const lps::RegisterWrite write = registers_->decode(LPS_IMG_SEL, select, 0xF, model_cfg_);
  reg_write(LPS_IMG_SEL, select);
  registers_->apply(write);
  uint32_t data = 0;
  for (int poll = 0; poll < 8 && !stop_; ++poll) {
    data = reg_read(LPS_IMG_DATA);
    if (data & LPS_IMG_DATA_VALID_MASK) break;
  }
  // this read is judged against the true count below
  registers_->image_check(data);
  ++image_reads_;
  if (!(data & LPS_IMG_DATA_VALID_MASK)) {
    fail("imgport", "IMG_DATA not valid after 8 reads at slot " + std::to_string(dut_slot_));
    return;
  }
  if (last_change_[in_port][voq] >= start - 1 || dut_slot_ - last_bad_[in_port] < image_settle_) {
    ++image_busy_;
    return;
  }

  ++image_compared_;
  const int want = true_image(in_port, voq);
  if (want != 0) ++image_nonzero_;
  const int seen = static_cast<int>(lps_field_get(data, LPS_IMG_DATA_I_MASK, LPS_IMG_DATA_I_SHIFT));
  if (model_->image(in_port, voq / kClasses, voq % kClasses) != want) ++image_model_wrong_;
  if (seen != std::clamp(want, 0, kSnapMax)) {
    ++image_wrong_;
    std::ostringstream text;
    text << "slot " << dut_slot_ << " input " << in_port << " VOQ (" << voq / kClasses << ","
         << voq % kClasses << ") IMG_DATA I " << seen << " expected " << want
         << " (occupancy " << seen_occupancy_[in_port][voq] << ", in flight " << inflight_[in_port][voq]
         << "), last bad word at slot " << last_bad_[in_port];
    fail("imgport", text.str());
  }
}

// =============================================================================
// Results
// =============================================================================

void Bench::fail(const std::string& check, const std::string& text) {
  ++errors_;
  if (std::find(checks_failed_.begin(), checks_failed_.end(), check) == checks_failed_.end())
    checks_failed_.push_back(check);
  if (errors_ <= 2 * kErrorLimit)
    std::printf("  ERROR %-9s %s seed %s: %s\n", check.c_str(), spec_.name.c_str(),
                spec_.seed.c_str(), text.c_str());
  if (mismatches_ >= kErrorLimit || errors_ >= 4 * kErrorLimit) stop_ = true;
}

bool Bench::held(int output, long tslot) const {
  for (const HoldSpec& hold : spec_.holds)
    if (hold.outputs.contains(output) && tslot >= hold.at && tslot < hold.at + hold.length) return true;
  return false;
}

void Bench::figure(const std::string& label, const std::string& value) {
  std::printf("  %-30s %s\n", label.c_str(), value.c_str());
}

bool Bench::drained() const {
  for (int p = 0; p < kPorts; ++p) {
    if (cards_[p].queued() != 0 || egress_[p].occupancy() != 0) return false;
    for (const std::vector<Cell>& bundle : data_lines_[p].contents())
      if (!bundle.empty()) return false;
  }
  return true;
}

// PORT_STATUS of every port, read in turn once the configuration after a core
// reset is written, while the links come up. r and delay are 0 until the first
// echo of a port.
void Bench::check_status_after_reset() {
  for (int p = 0; p < kPorts && !stop_ && model_; ++p) {
    const uint32_t address = LPS_PORT_REG(p, LPS_PORT_STATUS);
    std::ostringstream where;
    where << "read " << hex32(address) << " after core reset (slot " << dut_slot_ << ")";
    model_read(address, 0xFFFFFFFFu, where.str(), true);
  }
  figure("PORT_STATUS after core reset", "read on every port by slot " + std::to_string(dut_slot_));
}

void Bench::check_status_registers() {
  const uint32_t build = reg_read(LPS_BUILD_ID);
  const uint32_t want_build = registers_->build_id();
  if (build != want_build) fail("status", "BUILD_ID " + hex(build) + " expected " + hex(want_build));

  int wrong = 0;
  for (int p = 0; p < kPorts && !stop_; ++p) {
    // An echo of a port in LINK_RTT_ERR can fall within the access, so such
    // a port is compared with the model in phase 4 of the slots it spans.
    if (spec_.never_up(p) && model_) {
      const long errors = errors_;
      std::ostringstream where;
      where << "read " << hex32(LPS_PORT_REG(p, LPS_PORT_STATUS)) << " of a port that never comes up";
      model_read(LPS_PORT_REG(p, LPS_PORT_STATUS), 0xFFFFFFFFu, where.str(), true);
      if (errors_ != errors) ++wrong;
      continue;
    }
    const uint32_t status = reg_read(LPS_PORT_REG(p, LPS_PORT_STATUS));
    const uint32_t state = lps_field_get(status, LPS_PORT_STATUS_STATE_MASK, LPS_PORT_STATUS_STATE_SHIFT);
    const int rtt = static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_RTT_MASK, LPS_PORT_STATUS_RTT_SHIFT));
    const int delay =
        static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_DELAY_MASK, LPS_PORT_STATUS_DELAY_SHIFT));
    const int want_rtt = grant_delay_[p] + ingress_delay_[p];
    if (spec_.never_up(p)) {
      if (state == LPS_LINK_UP) {
        fail("status", "port " + std::to_string(p) + " is up with r " + std::to_string(rtt) +
                           " above R " + std::to_string(rtt_applied_));
        ++wrong;
      }
      continue;
    }
    if (state != LPS_LINK_UP || rtt != want_rtt || delay != rtt_applied_ - want_rtt) {
      std::ostringstream text;
      text << "port " << p << " PORT_STATUS state " << state << " r " << rtt << " delay " << delay
           << " expected state 3 r " << want_rtt << " delay " << rtt_applied_ - want_rtt;
      fail("status", text.str());
      ++wrong;
    }
    if (model_ && (model_->link_state(p) != LPS_LINK_UP || model_->rtt(p) != want_rtt ||
                   model_->delay(p) != rtt_applied_ - want_rtt))
      fail("status", "model port " + std::to_string(p) + " state " +
                         std::to_string(model_->link_state(p)) + " r " + std::to_string(model_->rtt(p)));

    if (quantum_written_[p]) {
      const uint32_t value = reg_read(LPS_PORT_REG(p, LPS_QUANTUM));
      const uint32_t want = quantum_field(quantum_[p]);
      if (value != want)
        fail("status", "port " + std::to_string(p) + " QUANTUM " + hex(value) + " expected " + hex(want));
    }
  }
  figure("status registers", wrong == 0 ? "as configured" : std::to_string(wrong) + " ports wrong");
}

// A read spans several slots, so the model value at its start or its end is
// accepted.
void Bench::check_ports() {
  // suspect, XOFF and the audits of the port's output classes
  const auto flags_of = [](const lps::Model& model, int p) {
    uint32_t value = (model.suspect(p) ? LPS_PORT_STATUS_SUSPECT_MASK : 0) |
                     (model.xoff(p) ? LPS_PORT_STATUS_XOFF_MASK : 0);
    for (int c = 0; c < kClasses; ++c)
      if (model.audit(p, c) != 0) value |= 1u << (LPS_PORT_STATUS_AUDIT_SHIFT + c);
    return value;
  };

  // Runs not yet told apart by the outputs may differ in their link events.
  // State, r and delay change together at an echo, so they must match one
  // view. r and delay keep their values outside LINK_UP and are 0 until the
  // first echo after core reset.
  struct Seen { uint32_t flags; int state; int rtt; int delay; };
  const auto view_of = [&](const lps::Model& model, int p) {
    return Seen{flags_of(model, p), model.link_state(p), model.rtt(p), model.delay(p)};
  };
  const auto views = [&](int p) {
    std::vector<Seen> list{view_of(*model_, p)};
    for (const Candidate& candidate : live_) list.push_back(view_of(*candidate.model, p));
    return list;
  };
  const auto flags = [&](int p) { return flags_of(*model_, p); };
  constexpr uint32_t kFlagMask = LPS_PORT_STATUS_SUSPECT_MASK | LPS_PORT_STATUS_XOFF_MASK | LPS_PORT_STATUS_AUDIT_MASK;

  int wrong = 0;
  for (int p = 0; p < kPorts && !stop_ && model_; ++p) {
    const int state_before = model_->link_state(p);
    const uint32_t flags_before = flags(p);
    std::vector<Seen> accepted = views(p);
    const uint32_t status = reg_read(LPS_PORT_REG(p, LPS_PORT_STATUS));
    if (!model_) break;
    const int state_after = model_->link_state(p);
    const uint32_t flags_after = flags(p);
    for (const Seen& view : views(p)) accepted.push_back(view);
    const uint32_t flags_seen = status & kFlagMask;
    const bool flags_known = std::any_of(accepted.begin(), accepted.end(),
                                         [&](const Seen& view) { return view.flags == flags_seen; });
    if (!flags_known) {
      std::ostringstream text;
      text << "port " << p << " PORT_STATUS flags " << hex32(flags_seen) << ", model " << hex32(flags_before)
           << " then " << hex32(flags_after) << " (suspect bit 3, XOFF bit 4, audits 11:8)";
      fail("ports", text.str());
      ++wrong;
    }
    const int state = static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_STATE_MASK, LPS_PORT_STATUS_STATE_SHIFT));
    const int rtt = static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_RTT_MASK, LPS_PORT_STATUS_RTT_SHIFT));
    const int delay = static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_DELAY_MASK, LPS_PORT_STATUS_DELAY_SHIFT));
    const bool right_view = std::any_of(accepted.begin(), accepted.end(), [&](const Seen& view) {
      return view.state == state && view.rtt == rtt && view.delay == delay;
    });
    bool right = right_view;
    if (state == LPS_LINK_UP && state_after == LPS_LINK_UP)
      right &= rtt == model_->rtt(p) && delay == model_->delay(p);
    if (!right) {
      std::ostringstream text;
      text << "port " << p << " PORT_STATUS state " << state << " r " << rtt << " delay " << delay
           << ", model state " << state_before << " then " << state_after << " r " << model_->rtt(p)
           << " delay " << model_->delay(p);
      fail("ports", text.str());
      ++wrong;
    }
  }
  figure("port states at the end", wrong == 0 ? "as the model" : std::to_string(wrong) + " ports wrong");
}

void Bench::check_counters() {
  static const char* const kNames[] = {"CRC", "RANGE", "SEQ", "LINK_DOWN", "MISSED", "AMBIGUOUS", "FORCED_DOWN", "RTT_ERR", "CREDIT"};
  std::array<long, lps::EVENT_COUNT> totals{};
  int wrong = 0;
  for (int p = 0; p < kPorts && !stop_ && model_; ++p)
    for (int event = 0; event < lps::EVENT_COUNT && model_; ++event) {
      const auto kind = static_cast<lps::Event>(event);
      // Runs not yet told apart by the outputs may differ in their events,
      // so the lowest count before and the highest after bound the read.
      const auto lowest = [&] {
        int count = model_->counter(p, kind);
        for (const Candidate& candidate : live_) count = std::min(count, candidate.model->counter(p, kind));
        return count;
      };
      const auto highest = [&] {
        int count = model_->counter(p, kind);
        for (const Candidate& candidate : live_) count = std::max(count, candidate.model->counter(p, kind));
        return count;
      };
      const int before = lowest();
      const uint32_t value = reg_read(LPS_PORT_REG(p, LPS_CNT_CRC + 4u * static_cast<uint32_t>(event)));
      if (!model_) break;
      const int after = highest() + counter_slack_[p][event];
      totals[event] += value;
      if (static_cast<int>(value) < before || static_cast<int>(value) > after) {
        ++wrong;
        fail("counters", "port " + std::to_string(p) + " CNT " + kNames[event] + " " + std::to_string(value) +
                             ", model " + std::to_string(before) + " to " + std::to_string(after));
      }
    }
  std::ostringstream text;
  for (int event = 0; event < lps::EVENT_COUNT; ++event)
    if (totals[event] != 0) text << kNames[event] << ' ' << totals[event] << ' ';
  figure("event counters", wrong == 0 ? text.str() + "as the model" : std::to_string(wrong) + " wrong");
}

// After the drain every credit is at rest, so CREDIT of each output must
// hold the model's count of every class, read before or after the access.
void Bench::check_credit_registers() {
  if (kEngines != 2) {
    int wrong = 0;
    for (int o = 0; o < kPorts && !stop_; ++o) {
      const uint32_t value = reg_read(LPS_PORT_REG(o, LPS_CREDIT));
      if (value == 0) continue;
      ++wrong;
      fail("credits", "output " + std::to_string(o) + " CREDIT " + hex32(value) + " in IQ64, expected 0");
    }
    figure("credits at the end", wrong == 0 ? "zero as IQ64 requires" : std::to_string(wrong) + " outputs wrong");
    return;
  }
  // The last freed counts reach the block up to one round trip and one class
  // rotation after the egress buffers empty.
  run_slots(kRtt + kLatency + 2 * kClasses);

  int wrong = 0;
  for (int o = 0; o < kPorts && !stop_ && model_; ++o) {
    std::array<int, kClasses> before{};
    for (int c = 0; c < kClasses; ++c) before[c] = model_->credit(o, c);
    const uint32_t value = reg_read(LPS_PORT_REG(o, LPS_CREDIT));
    if (!model_) break;
    for (int c = 0; c < kClasses; ++c) {
      const int seen = static_cast<int>((value >> (8 * c)) & 0xFF);
      const int after = model_->credit(o, c);
      if (seen == before[c] || seen == after) continue;
      ++wrong;
      fail("credits", "output " + std::to_string(o) + " class " + std::to_string(c) + " CREDIT " +
                          std::to_string(seen) + ", model " + std::to_string(before[c]) + " then " +
                          std::to_string(after));
    }
  }
  figure("credits at the end", wrong == 0 ? "as the model" : std::to_string(wrong) + " classes wrong");
}

double Bench::carried_ratio() const {
  return stats_.offered_in_window == 0 ? 0.0
                                       : static_cast<double>(stats_.carried_in_window) /
                                             static_cast<double>(stats_.offered_in_window);
}

void Bench::finish_checks() {
  const bool faults = !spec_.injections.empty();
  const long lost = stats_.generated - stats_.delivered - crossbar_.reset_losses();

  figure("cells generated", std::to_string(stats_.generated));
  figure("cells delivered", std::to_string(stats_.delivered));
  figure("cells lost at core reset", std::to_string(crossbar_.reset_losses()));
  figure("null cells", std::to_string(crossbar_.null_cells()));
  figure("grants", std::to_string(stats_.grants));
  figure("model mismatches", std::to_string(mismatches_));
  if (kEngines == 2 && model_)
    figure("pairs dropped at validation", "engine A " + std::to_string(model_->validation_drops(0)) +
                                              ", engine B " + std::to_string(model_->validation_drops(1)));
  if (faults) {
    long applied = 0;
    for (int p = 0; p < kPorts; ++p)
      applied += grant_links_[p].faults_applied() + ingress_links_[p].faults_applied();
    figure("link faults applied", std::to_string(applied));
    for (int p = 0; p < kPorts; ++p) {
      const std::vector<long>& slots = ingress_links_[p].seq_loss_slots();
      if (slots.empty()) continue;
      std::ostringstream text;
      for (const long slot : slots) text << (&slot == &slots.front() ? "" : " ") << slot;
      figure("ingress " + std::to_string(p) + " lost by seq at", text.str());
    }
  }

  if (spec_.check("cells")) {
    if (!drained()) {
      fail("cells", "not drained after " + std::to_string(spec_.drain) + " slots");
      for (int p = 0; p < kPorts; ++p)
        if (cards_[p].queued() != 0 || egress_[p].occupancy() != 0)
          figure("port " + std::to_string(p) + " left",
                 std::to_string(cards_[p].queued()) + " cells at the card, " +
                     std::to_string(egress_[p].occupancy()) + " at the egress, link state " +
                     (model_ ? std::to_string(model_->link_state(p)) : std::string("unknown")));
      for (int p = 0; p < kPorts && model_; ++p)
        for (int o = 0; o < kPorts; ++o)
          for (int c = 0; c < kClasses; ++c) {
            const int cells = cards_[p].voq_size(o, c);
            if (cells == 0) continue;
            std::ostringstream text;
            text << cells << " cells at the card, model I " << model_->image(p, o, c) << " N "
                 << model_->inflight(p, o, c) << ", XOFF " << model_->xoff(o) << ", card pre-queue "
                 << cards_[p].pending();
            if (kEngines == 2)
              text << ", credit " << model_->credit(o, c) << " audit " << model_->audit(o, c) << " returns "
                   << model_->credit_returns(o, c) << " freed " << egress_[o].freed(c) << " reported "
                   << model_->egress_seen(o, c);
            figure("VOQ (" + std::to_string(p) + "," + std::to_string(o) + ") class " + std::to_string(c),
                   text.str());
          }
    }
    if (lost != 0) fail("cells", std::to_string(lost) + " cells lost");
    if (!faults && !had_core_reset_ && crossbar_.null_cells() != 0)
      fail("cells", std::to_string(crossbar_.null_cells()) + " null cells without link faults");
  }
  const bool downs = std::any_of(spec_.accesses.begin(), spec_.accesses.end(),
                                 [](const AccessSpec& access) { return access.at >= 0 && access.write; });
  if (spec_.check("xbar") && !faults && !had_core_reset_ && !downs && crossbar_.unused_configs() != 0)
    fail("xbar", std::to_string(crossbar_.unused_configs()) + " configurations without a cell");
  if (spec_.check("image") && !model_) fail("image", "no reference image to check against");
  if (spec_.check("irq")) {
    figure("irq pin", std::to_string(irq_high_) + " of " + std::to_string(irq_compared_) + " compared slots high");
    if (irq_compared_ == 0) fail("irq", "the irq pin was never compared");
  }

  if (model_reads_ > 0 || image_model_reads_ > 0) {
    std::ostringstream text;
    text << model_reads_ << " compared, " << model_reads_wrong_ << " wrong, " << image_model_reads_
         << " of IMG_DATA (" << image_model_busy_ << " busy)";
    figure("register reads, model", text.str());
  }
  if (timed_reads_ > 0) {
    std::ostringstream text;
    text << timed_reads_ << " compared, " << timed_spread_ << " over slots that differ, " << timed_wrong_
         << " wrong, matching slot of the access";
    for (size_t k = 0; k < timed_slot_used_.size(); ++k) text << ' ' << timed_slot_used_[k];
    figure("port reads in phase 4", text.str());
  }
  if (!spec_.watches.empty() && timed_reads_ == 0) fail("register", "no watched register was read");

  if (spec_.check("imgport")) {
    std::ostringstream text;
    text << image_compared_ << " compared (" << image_nonzero_ << " nonzero), " << image_wrong_ << " wrong, " << image_busy_
         << " skipped as busy, of " << image_reads_ << " reads";
    figure("image port", text.str());
    figure("model image off the true count", std::to_string(image_model_wrong_) + " of the compared");
    if (image_compared_ == 0) fail("imgport", "no image read could be compared");
    if (image_model_wrong_ != 0)
      fail("imgport", "the model image differs from occupancy minus grants in flight in " +
                          std::to_string(image_model_wrong_) + " reads");
  }
}

void Bench::report_targets() {
  for (size_t t = 0; t < spec_.targets.size(); ++t) {
    const TargetSpec& target = spec_.targets[t];
    char text[160];
    switch (target.kind) {
      case TargetSpec::kThroughput: {
        const double ratio = stats_.offered_in_window == 0
                                 ? 0.0
                                 : static_cast<double>(stats_.granted_in_window) /
                                       static_cast<double>(stats_.offered_in_window);
        std::snprintf(text, sizeof text, "%.4f (%ld of %ld), target %.2f", ratio,
                      stats_.granted_in_window, stats_.offered_in_window, target.value);
        figure("granted/offered", text);
        if (ratio < target.value) fail("target", std::string("throughput ") + text);
        break;
      }
      case TargetSpec::kLatency: {
        const auto found = std::find(spec_.probes.begin(), spec_.probes.end(), target.port);
        const size_t k = static_cast<size_t>(found - spec_.probes.begin());
        if (found == spec_.probes.end() || stats_.latency_count[k] == 0) {
          fail("target", "no latency sample at port " + std::to_string(target.port));
          break;
        }
        std::snprintf(text, sizeof text, "%ld to %ld slots over %ld cells, delay %d, target %.0f",
                      stats_.latency_min[k], stats_.latency_max[k], stats_.latency_count[k],
                      delay_of(target.port), target.value);
        figure("latency port " + std::to_string(target.port), text);
        if (stats_.latency_max[k] > target.value || stats_.latency_count[k] < spec_.probe_cells)
          fail("target", std::string("latency ") + text);
        break;
      }
      case TargetSpec::kServed: {
        const long wait = stats_.served_wait[t];
        std::snprintf(text, sizeof text, "longest wait %ld slots over %ld grants, bound %ld", wait,
                      stats_.served_count[t], target.within);
        figure("VOQ (" + std::to_string(target.port) + "," + std::to_string(target.out_port) + ") class " +
                   std::to_string(target.tclass),
               text);
        if (stats_.served_count[t] == 0 || wait > target.within)
          fail("target", std::string("service ") + text);
        break;
      }
      case TargetSpec::kShare: {
        const auto& dut = stats_.share_dut[target.out_port];
        const auto& model = stats_.share_model[target.out_port];
        const long a = dut[target.tclass];
        const long b = dut[target.other_class];
        const double ratio = a == 0 ? 0.0 : static_cast<double>(b) / static_cast<double>(a);
        std::snprintf(text, sizeof text, "class %d %ld, class %d %ld, ratio %.3f, model %ld and %ld",
                      target.tclass, a, target.other_class, b, ratio, model[target.tclass],
                      model[target.other_class]);
        figure("share at output " + std::to_string(target.out_port), text);
        if (std::abs(ratio - target.value) > target.tolerance * target.value)
          fail("target", std::string("share ") + text);
        if (a != model[target.tclass] || b != model[target.other_class])
          fail("target", std::string("share differs from the model: ") + text);
        break;
      }
      case TargetSpec::kErrorFree: {
        const double ratio = carried_ratio();
        if (error_free_ratio_ < 0.0) {
          fail("target", "no error-free reference run");
          break;
        }
        const double points = 100.0 * (error_free_ratio_ - ratio);
        std::snprintf(text, sizeof text, "%.4f with errors, %.4f without, %.2f points lower, limit %.2f",
                      ratio, error_free_ratio_, points, target.value);
        figure("carried/offered", text);
        if (points > target.value) fail("target", std::string("throughput with errors ") + text);
        break;
      }
      case TargetSpec::kImage:
        std::snprintf(text, sizeof text, "%ld reads %ld or more slots after the last bad word, %ld wrong",
                      image_compared_, target.within, image_wrong_);
        figure("image exact", text);
        break;
      case TargetSpec::kStreak: {
        const long count = stats_.streak_count[t];
        const long span = count == 0 ? 0 : stats_.streak_last[t] - stats_.streak_first[t] + 1;
        std::snprintf(text, sizeof text, "%ld grants in matchings %ld to %ld, target %ld in a row", count,
                      stats_.streak_first[t], stats_.streak_last[t], target.within);
        figure("VOQ (" + std::to_string(target.port) + "," + std::to_string(target.out_port) + ") class " +
                   std::to_string(target.tclass),
               text);
        if (count != target.within || span != count) fail("target", std::string("streak ") + text);
        break;
      }
      case TargetSpec::kDownGrant:
        std::snprintf(text, sizeof text, "%ld link downs, %ld with a grant committed in the slot before",
                      downs_[target.port], downs_after_commit_[target.port]);
        figure("port " + std::to_string(target.port), text);
        if (downs_after_commit_[target.port] == 0) fail("target", "link down " + std::string(text));
        break;
      case TargetSpec::kStranded: {
        // The status of grant word q reaches the block in slot q + r at the
        // earliest, so a down in slots q to q + r - 1 leaves it unreported.
        const long rtt = grant_delay_[target.port] + ingress_delay_[target.port];
        long stranded = 0;
        for (const long departed : lost_grant_slots_[target.port])
          for (const long down : down_slots_[target.port])
            if (down >= departed && down < departed + rtt) {
              ++stranded;
              break;
            }
        std::snprintf(text, sizeof text, "%zu lost grant words, %ld unreported at a link down, at least %ld",
                      lost_grant_slots_[target.port].size(), stranded, target.within);
        std::string downs;
        for (const long down : down_slots_[target.port]) downs += " " + std::to_string(down);
        figure("port " + std::to_string(target.port) + " grants", text);
        if (!downs.empty()) figure("port " + std::to_string(target.port) + " down in slots", downs.substr(1));
        if (stranded < target.within) fail("target", "stranded grants " + std::string(text));
        break;
      }
      case TargetSpec::kCounted: {
        if (stop_) break;
        const uint32_t value = reg_read(LPS_PORT_REG(target.port, static_cast<uint32_t>(target.out_port)));
        std::snprintf(text, sizeof text, "%u, at least %ld", value, target.within);
        figure("port " + std::to_string(target.port) + " counter at " + hex32(static_cast<uint32_t>(target.out_port)), text);
        if (static_cast<long>(value) < target.within) fail("target", std::string("counter ") + text);
        break;
      }
      case TargetSpec::kSnapInFlight:
        std::snprintf(text, sizeof text, "%ld of %ld snapshots with grants in flight, at least %ld",
                      stats_.snapshots_inflight[t], stats_.snapshots[t], target.within);
        figure("VOQ (" + std::to_string(target.port) + "," + std::to_string(target.out_port) + ") class " +
                   std::to_string(target.tclass),
               text);
        if (stats_.snapshots_inflight[t] < target.within) fail("target", std::string("snapshots ") + text);
        break;
      case TargetSpec::kNulls:
        std::snprintf(text, sizeof text, "%ld null cells, at most %ld", crossbar_.null_cells(), target.within);
        figure("phantom grants", text);
        if (crossbar_.null_cells() > target.within) fail("target", text);
        break;
      case TargetSpec::kFirst:
      case TargetSpec::kSnapshot: {
        const char* reference = target.kind == TargetSpec::kFirst ? "arrival" : "snapshot";
        const long gap = stats_.first_grant[t] - stats_.reference_slot[t];
        std::snprintf(text, sizeof text, "%s sampled in slot %ld, first grant in matching %ld, %ld slots, target %ld",
                      reference, stats_.reference_slot[t], stats_.first_grant[t], gap, target.within);
        figure("VOQ (" + std::to_string(target.port) + "," + std::to_string(target.out_port) + ") class " +
                   std::to_string(target.tclass),
               text);
        if (stats_.reference_slot[t] < 0 || stats_.first_grant[t] < 0 || gap != target.within)
          fail("target", std::string(reference) + " to grant " + text);
        break;
      }
      case TargetSpec::kEgress: {
        int peak = 0;
        long xoff_slots = 0;
        int worst_ingress = 0;
        for (int o = 0; o < kPorts; ++o) {
          peak = std::max(peak, egress_[o].peak());
          xoff_slots += egress_[o].xoff_slots();
          worst_ingress = std::max(worst_ingress, ingress_delay_[o]);
        }
        // Cells still granted after XOFF is raised: matchings up to the one
        // that sees it, whose cells land R + L slots after commit.
        const int bound = spec_.xoff_threshold + kRtt + kLatency + worst_ingress + 2;
        std::snprintf(text, sizeof text, "peak %d cells, bound %d, XOFF in %ld output slots", peak,
                      bound, xoff_slots);
        figure("egress", text);
        if (peak > bound || xoff_slots == 0) fail("target", std::string("egress ") + text);
        break;
      }
      case TargetSpec::kPeak: {
        const int peak = egress_[target.out_port].peak();
        std::snprintf(text, sizeof text, "peak %d cells, at most %ld", peak, target.within);
        figure("egress " + std::to_string(target.out_port), text);
        if (peak > target.within) fail("target", "egress " + std::to_string(target.out_port) + " " + text);
        break;
      }
    }
  }
}

// =============================================================================
// Case
// =============================================================================

bool Bench::run() {
  std::printf("case %s seed %s\n", spec_.name.c_str(), spec_.seed.c_str());
  if (!spec_.assertions) figure("RTL assertions", "off");

  reset_both();
  configure();
  if (spec_.check("status")) check_status_after_reset();
  if (wait_links_up(kBringUpLimit)) {
    figure("all links up at slot", std::to_string(all_up_slot_));
    if (spec_.check("status")) check_status_registers();

    run_slots(8);
    traffic_start_ = bench_slot_ + 1;
    run_traffic();

    if (spec_.drain > 0) {
      const long until = bench_slot_ + spec_.drain;
      while (!drained() && bench_slot_ < until && !stop_) run_slots(1);
      figure("drained after slots", std::to_string(traffic_slot() - spec_.slots + 1));
    }
  }

  if (spec_.check("ports") && !stop_) check_ports();
  if (spec_.check("counters") && !stop_) check_counters();
  // Every CIOQ2 case that drains ends with the credits compared.
  const bool credits = spec_.check("credits") || (kEngines == 2 && spec_.drain > 0);
  if (credits && !stop_) check_credit_registers();
  finish_checks();
  report_targets();
  const bool pass = errors_ == 0;
  std::printf("%s: %s\n", spec_.name.c_str(), pass ? "PASS" : "FAIL");
  return pass;
}

}  // namespace tb
