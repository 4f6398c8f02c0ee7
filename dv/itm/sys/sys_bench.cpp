// =============================================================================
// sys_bench.cpp : scheduler and eight line cards in one fabric
// =============================================================================
#include "sys_bench.h"

#include <algorithm>
#include <cstdio>
#include <ctime>
#include <stdexcept>

#include "Vtop.h"
#include "lps_regs.h"
#include "verilated.h"

namespace sys_tb {

namespace {

using itm_tb::fixed;
using itm_tb::hex;
using itm_tb::hex32;
using itm_tb::print_figure;

constexpr uint64_t kClkHalf = 1042;     // ps, 480 MHz
constexpr uint64_t kPclkHalf = 5000;    // ps, 100 MHz
constexpr uint64_t kPclkOffset = 1337;  // ps, keeps the two clocks apart
constexpr uint64_t kPclkPeriod = 2 * kPclkHalf;
constexpr int kLinkUp = 3;
constexpr long kReadyLimit = 4000;      // slots
constexpr long kBringUpLimit = 1500;    // slots
constexpr long kDrainCheck = 64;        // slots between drain checks
constexpr long kWithhold = 256;         // slots without ingress words after a loss of lock
constexpr int kCoreDownEdges = 3;       // pclk edges until the APB port sees the core reset fall
constexpr int kCoreUpEdges = 4;         // pclk edges until it sees the release
constexpr uint64_t kEdgeMargin = 500;   // ps kept between a reset release and a pclk edge
constexpr long kRestartSearch = 1000;   // slots searched for a restart with a pclk edge between
constexpr uint32_t kSchedulerId = sys_tb::kEngines == 1 ? 0x4C100108u : 0x4C100208u;

// first pclk rise at or after a time
uint64_t pclk_rise_from(uint64_t time) {
  return kPclkOffset + (time - kPclkOffset + kPclkPeriod - 1) / kPclkPeriod * kPclkPeriod;
}

// access refused by the APB port, pslverr on the edge after the setup phase
bool refused_at_once(const tb::ApbResult& result) {
  return result.error && !result.timeout && result.ready_edge == result.setup_edge + kPclkPeriod;
}

// card registers
constexpr uint32_t kCardBuildId = 0x000;
constexpr uint32_t kCardCtrl = 0x004;
constexpr uint32_t kCardStatus = 0x008;
constexpr uint32_t kGrantDelay = 0x00C;
constexpr uint32_t kDramBaseLo = 0x018;
constexpr uint32_t kDramBaseHi = 0x01C;
constexpr uint32_t kDramPages = 0x020;
constexpr uint32_t kLockLoss = 0x028;
constexpr uint32_t kCardIrqStatus = 0x02C;
constexpr uint32_t kCounterBase = 0x100;
constexpr uint32_t kClassBase = 0x180;

enum CardCounter {
  kAccepted,
  kDropMeta,
  kDropNotReady,
  kDropAdmission,
  kAbort,
  kCellClosed,
  kEarlyClose,
  kCellAnnounced,
  kCellDeparted,
  kNullLate,
  kNullPhantom,
  kNullReadErr,
  kGrantCrc,
  kGrantSeq,
  kGrantMissing,
  kLockLost,
  kDramWriteErr,
  kDramReadErr,
  kCellWritten,
  kCardCounters
};
const char* const kCardCounterNames[kCardCounters] = {
    "CNT_PKT_ACCEPTED",  "CNT_DROP_META",      "CNT_DROP_NOT_READY", "CNT_DROP_ADMISSION", "CNT_ABORT",
    "CNT_CELL_CLOSED",   "CNT_EARLY_CLOSE",    "CNT_CELL_ANNOUNCED", "CNT_CELL_DEPARTED",  "CNT_NULL_LATE",
    "CNT_NULL_PHANTOM",  "CNT_NULL_READ_ERR",  "CNT_GRANT_CRC",      "CNT_GRANT_SEQ",      "CNT_GRANT_MISSING",
    "CNT_LOCK_LOST",     "CNT_DRAM_WRITE_ERR", "CNT_DRAM_READ_ERR",  "CNT_CELL_WRITTEN"};

// scheduler port counters, CNT_CRC to CNT_CREDIT
constexpr int kSchedulerCounters = 9;
const char* const kSchedulerCounterNames[kSchedulerCounters] = {
    "CNT_CRC", "CNT_RANGE", "CNT_SEQ", "CNT_LINKDOWN", "CNT_MISSED", "CNT_AMBIG", "CNT_FORCED", "CNT_RTTERR",
    "CNT_CREDIT"};

}  // namespace

// =============================================================================
// Construction
// =============================================================================

Bench::Card::Card(const SysSpec& spec, int card_port, int grant, int ingress, int start, uint64_t seed)
    : port(card_port),
      grant_link_delay(grant),
      ingress_link_delay(ingress),
      offset(start),
      source(spec.card, seed ^ tb::seed_hash("packets")),
      dram(spec.card, seed ^ tb::seed_hash("dram"), spec.card.dram_base,
           spec.card.pages > 0 ? spec.card.pages : itm_tb::kBuildPages),
      grant_link(grant, seed ^ tb::seed_hash("grant")),
      ingress_link(ingress - 1, seed ^ tb::seed_hash("ingress")),
      data_line(ingress - 1) {}

Bench::Bench(const SysSpec& spec, VerilatedContext& context)
    : spec_(spec),
      context_(context),
      rng_(tb::seed_hash(spec.seed)),
      pages_(spec.card.pages > 0 ? spec.card.pages : itm_tb::kBuildPages) {
  // links and reset offsets of the cards
  for (int p = 0; p < kCards; ++p) {
    const int total = 1 + static_cast<int>(rng_() % static_cast<uint64_t>(spec.links_max));
    int ingress = 1 + static_cast<int>(rng_() % static_cast<uint64_t>(total));
    int grant = total - ingress;
    for (const LinkSpec& link : spec.links)
      if (link.port == p) {
        grant = link.grant;
        ingress = link.ingress;
      }
    const int offset = static_cast<int>(rng_() % static_cast<uint64_t>(spec.offset_max + 1));
    cards_.push_back(std::make_unique<Card>(spec, p, grant, ingress, offset,
                                            tb::seed_hash(spec.seed + "/card/" + std::to_string(p))));
    tb::PauseSpec pause;
    for (const PauseSpec& entry : spec.pauses)
      if (entry.output == p) {
        pause.fraction = entry.fraction;
        pause.mean_length = entry.length;
      }
    egress_.emplace_back(pause, spec.xoff_threshold,
                         tb::seed_hash(spec.seed + "/egress/" + std::to_string(p)));
  }
  // A core reset drops cells at the crossbar, so the checkers accept gaps in
  // the cell sequence. The testbench then checks every gap against the cells
  // it dropped.
  checkers_.resize(kCards);
  for (int o = 0; o < kCards; ++o)
    for (int c = 0; c < kCards; ++c) checkers_[o].emplace_back(c, !spec.resets.empty());
  tx_history_.resize(kCards);
  for (const itm_tb::RegisterWrite& write : spec.card.writes)
    if (write.address == kLockLoss) lock_loss_ = static_cast<int>(write.data & 0xFF);

  // both resets asserted before the first edge
  top_ = std::make_unique<Vtop>(&context_, "top");
  top_->clk = 0;
  top_->pclk = 0;
  top_->rst_n = 1;
  top_->presetn = 1;
  for (int d = 0; d <= kCards; ++d) {
    top_->psel[d] = 0;
    top_->penable[d] = 0;
  }
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pstrb = 0;
  for (int c = 0; c < kCards; ++c) {
    top_->card_rst_n[c] = 1;
    top_->rx_valid[c] = 0;
    top_->rx_word[c] = 0;
    top_->grant_valid[c] = 0;
    top_->grant_word[c] = 0;
    top_->eg_freed[c] = 0;
    top_->eg_empty[c] = 0xF;
    top_->eg_xoff[c] = 0;
    card_fall(*cards_[c]);
  }
  top_->eval();
  top_->rst_n = 0;
  top_->presetn = 0;
  for (int c = 0; c < kCards; ++c) top_->card_rst_n[c] = 0;
  top_->eval();
  next_clk_ = kClkHalf;
  next_pclk_ = kPclkOffset;
}

Bench::~Bench() { top_->final(); }

int Bench::card_rtt(const Card& card) const {
  return card.grant_link_delay + spec_.grant_delay + card.ingress_link_delay;
}

// grant word of the port whose cells reach the crossbar in this slot
const Bench::TxRecord* Bench::answered(int port, long slot) const {
  const long departure = slot - card_rtt(*cards_[port]);
  if (departure < 0) return nullptr;
  const TxRecord& record = tx_history_[port][departure % kHistory];
  if (record.slot != departure || !record.valid || !tb::crc_ok(record.word)) return nullptr;
  return &record;
}

// =============================================================================
// Clocks and resets
// =============================================================================

void Bench::advance() {
  const uint64_t time = std::min(next_clk_, next_pclk_);
  now_ = time;
  context_.time(time);
  const bool clk_edge = next_clk_ == time;
  const bool pclk_edge = next_pclk_ == time;

  if (pclk_edge && !pclk_ && !apb_in_reset_)
    apb_.rising_edge(top_->pready[apb_device_], top_->prdata[apb_device_], top_->pslverr[apb_device_], time);
  if (pclk_edge && !pclk_) ++pclk_rises_;
  if (clk_edge && !clk_) clk_rise();

  if (clk_edge) {
    clk_ = !clk_;
    top_->clk = clk_;
    next_clk_ += kClkHalf;
  }
  if (pclk_edge) {
    pclk_ = !pclk_;
    top_->pclk = pclk_;
    next_pclk_ += kPclkHalf;
  }
  top_->eval();

  // inputs change on falling edges
  const bool clk_fell = clk_edge && !clk_;
  const bool pclk_fell = pclk_edge && !pclk_;
  bool core_fell = false;
  if (clk_fell) clk_fall();
  if (pclk_fell) {
    if (apb_release_pending_) {
      apb_release_pending_ = false;
      apb_in_reset_ = false;
      top_->presetn = 1;
    }
    // The core reset falls on pclk, away from every clk edge, in phase 2 to 5
    // of a slot whose grant words and configuration have been taken.
    const int phase = phase_of(cycle_);
    if (reset_fall_pending_ && running_ && phase >= 2 && phase <= 5) {
      reset_fall_pending_ = false;
      core_in_reset_ = true;
      core_fell = true;
      top_->rst_n = 0;
      reset_slots_.push_back(slot_);
      reset_fall_rises_ = pclk_rises_;
    }
    const tb::ApbPins& pins = apb_.pins();
    // A bridge that shares PENABLE shows it to every device, selected or not.
    for (int d = 0; d <= kCards; ++d) {
      top_->psel[d] = pins.psel && d == apb_device_;
      top_->penable[d] = pins.penable && (spec_.apb_shared || d == apb_device_);
    }
    top_->pwrite = pins.pwrite;
    top_->paddr = pins.paddr;
    top_->pwdata = pins.pwdata;
    top_->pstrb = pins.pstrb;
  }
  if (clk_fell || pclk_fell) top_->eval();
  if (core_fell) check_reset_outputs("at the fall of rst_n in slot " + std::to_string(slot_));

  // The first failure is reported, and the assertions are switched off so
  // that a failing one does not flood the log while the checks run on.
  if (context_.gotError() && !assert_reported_) {
    assert_reported_ = true;
    fail("assert", "RTL assertion failed in slot " + std::to_string(slot_) + ", assertions off from here");
    context_.assertOn(false);
  }
}

void Bench::run_slots(long slots) {
  const long until = slot_ + slots;
  while (slot_ < until && !stop_) advance();
}

// Verilator clears a flop of an asynchronous reset only on an edge of its
// reset, so the copies of the core reset and the units behind them keep
// random initial values until the clk edges clear them. The assertions are
// switched on after the second clk edge in reset.
void Bench::reset_all() {
  context_.assertOn(false);
  while (now_ < static_cast<uint64_t>(kResetStages) * 2 * kClkHalf) advance();
  context_.assertOn(true);
  for (int k = 0; k < 80; ++k) advance();
  apb_release_pending_ = true;
  while (apb_in_reset_) advance();
  for (int k = 0; k < 10; ++k) advance();
  release_pending_ = true;
  while (core_in_reset_) advance();
  run_slots(spec_.offset_max + 1);
}

bool Bench::scheduler_up() const { return running_ && !core_in_reset_ && cycle_ >= epoch_ * kPhases; }

// grant words, slot_start and crossbar configuration held low in core reset
void Bench::check_reset_outputs(const std::string& when) {
  if (top_->slot_start) fail("reset", "slot_start high " + when);
  for (int p = 0; p < kCards; ++p)
    if (top_->tx_valid[p]) fail("reset", "tx_valid of port " + std::to_string(p) + " high " + when);
  for (int e = 0; e < 2; ++e)
    for (int o = 0; o < kCards; ++o)
      if ((top_->xbar_cfg[e][o] >> 6) & 1)
        fail("reset", "xbar_cfg valid of engine " + std::to_string(e) + " output " + std::to_string(o) + " high " +
                          when);
}

// The core reset follows a release of rst_n on a clk fall at the
// kResetStages-th clk rise.
uint64_t Bench::core_up_time(uint64_t release) { return release + (2 * kResetStages - 1) * kClkHalf; }

uint64_t Bench::fall_time(long cycle) const {
  return cycle_fall_ + static_cast<uint64_t>(cycle - cycle_) * 2 * kClkHalf;
}

tb::ApbResult Bench::transfer(int device, bool write, uint32_t address, uint32_t data) {
  apb_device_ = device;
  apb_.start(write, address, data);
  do advance();
  while (!apb_.result().done);
  const tb::ApbResult result = apb_.result();
  const std::string where = (device == kScheduler ? "scheduler" : "card " + std::to_string(device)) + " " +
                            (write ? "write of " + hex32(data) + " to " : "read of ") + hex32(address);
  if (result.timeout) fail("apb", where + " timed out");
  else if (result.error) fail("apb", where + " answered with pslverr");
  return result;
}

uint32_t Bench::reg_read(int device, uint32_t address) { return transfer(device, false, address, 0).rdata; }

void Bench::reg_write(int device, uint32_t address, uint32_t data) { transfer(device, true, address, data); }

void Bench::configure_scheduler() {
  const uint32_t scheduler_id = reg_read(kScheduler, LPS_BUILD_ID);
  if (scheduler_id != kSchedulerId)
    fail("registers", "scheduler BUILD_ID " + hex32(scheduler_id) + ", expected " + hex32(kSchedulerId));
  if (spec_.credit_capacity != 128)
    reg_write(kScheduler, LPS_CREDIT_CFG, static_cast<uint32_t>(spec_.credit_capacity));
  reg_write(kScheduler, LPS_CTRL, LPS_CTRL_ENABLE_MASK | static_cast<uint32_t>(spec_.rtt) << LPS_CTRL_R_SHIFT);
}

// scheduler first, then the cards with CTRL.enable last
void Bench::configure() {
  for (int k = 0; k < 64; ++k) advance();
  configure_scheduler();

  const uint32_t card_expected = kEngines == 1 ? 0x4C014108u : 0x4C014208u;
  for (auto& card : cards_) {
    const int c = card->port;
    const uint32_t card_id = reg_read(c, kCardBuildId);
    if (card_id != card_expected)
      fail("registers", "card " + std::to_string(c) + " BUILD_ID " + hex32(card_id) + ", expected " +
                            hex32(card_expected));
    reg_write(c, kGrantDelay, static_cast<uint32_t>(spec_.grant_delay));
    reg_write(c, kDramBaseLo, static_cast<uint32_t>(spec_.card.dram_base) & 0xFFFFF000u);
    reg_write(c, kDramBaseHi, static_cast<uint32_t>(spec_.card.dram_base >> 32) & 0xFF);
    reg_write(c, kDramPages, static_cast<uint32_t>(pages_));
    for (const itm_tb::RegisterWrite& write : spec_.card.writes) reg_write(c, write.address, write.data);
    reg_write(c, kCardCtrl, 1);
    card->enabled = true;
  }

  // free lists
  const long ready_by = slot_ + kReadyLimit;
  for (auto& card : cards_) {
    while (!stop_ && slot_ < ready_by && !(reg_read(card->port, kCardStatus) & 1)) run_slots(4);
    if (slot_ >= ready_by) fail("ready", "card " + std::to_string(card->port) + " STATUS.ready not set");
    card->ready = true;
  }
}

// LINK_UP on every port, r and delay checked
bool Bench::bring_up(bool first) {
  const long up_by = slot_ + kBringUpLimit;
  std::array<uint32_t, kCards> status{};
  while (!stop_ && slot_ < up_by) {
    bool all = true;
    for (int p = 0; p < kCards; ++p) {
      status[p] = reg_read(kScheduler, LPS_PORT_REG(p, LPS_PORT_STATUS));
      all &= lps_field_get(status[p], LPS_PORT_STATUS_STATE_MASK, LPS_PORT_STATUS_STATE_SHIFT) == kLinkUp;
    }
    if (all) break;
    run_slots(8);
  }

  bool up = true;
  std::string rtts;
  for (int p = 0; p < kCards; ++p) {
    const Card& card = *cards_[p];
    const int state = static_cast<int>(lps_field_get(status[p], LPS_PORT_STATUS_STATE_MASK, LPS_PORT_STATUS_STATE_SHIFT));
    const int rtt = static_cast<int>(lps_field_get(status[p], LPS_PORT_STATUS_RTT_MASK, LPS_PORT_STATUS_RTT_SHIFT));
    const int delay = static_cast<int>(lps_field_get(status[p], LPS_PORT_STATUS_DELAY_MASK, LPS_PORT_STATUS_DELAY_SHIFT));
    const int expected = card_rtt(card);
    rtts += (p ? ", " : "") + std::to_string(card.grant_link_delay) + "+" + std::to_string(spec_.grant_delay) + "+" +
            std::to_string(card.ingress_link_delay) + "=" + std::to_string(rtt);
    if (state != kLinkUp) {
      fail("bringup", "port " + std::to_string(p) + " in link state " + std::to_string(state) + " after " +
                          std::to_string(kBringUpLimit) + " slots");
      up = false;
    } else if (rtt != expected || delay != spec_.rtt - expected) {
      fail("bringup", "port " + std::to_string(p) + " PORT_STATUS r " + std::to_string(rtt) + " delay " +
                          std::to_string(delay) + ", links and D give r " + std::to_string(expected) + " delay " +
                          std::to_string(spec_.rtt - expected));
    }
  }
  if (!first) {
    figure("links up again at slot", std::to_string(slot_) + ", port RTT " + rtts);
    return up;
  }
  figure("links up at slot", std::to_string(slot_));
  figure("port RTT g+D+i", rtts + ", R " + std::to_string(spec_.rtt));
  std::string offsets;
  for (const auto& card : cards_) offsets += (offsets.empty() ? "" : " ") + std::to_string(card->offset);
  figure("card reset offsets", offsets + " slots");
  return up;
}

// =============================================================================
// Scheduler core reset during traffic
// =============================================================================

tb::ApbResult Bench::probe(uint32_t address) {
  apb_device_ = kScheduler;
  apb_.start(false, address, 0);
  do advance();
  while (!apb_.result().done);
  return apb_.result();
}

// First slot from the earliest whose release has a pclk rising edge between
// the release of rst_n and that of the core reset, clear of both. The APB
// port must count its edges from the core reset, and that edge shows it.
long Bench::restart_slot(long earliest, int& edges_between) const {
  for (long slot = earliest; slot < earliest + kRestartSearch; ++slot) {
    const uint64_t release = fall_time(slot * kPhases - kResetStages);
    const uint64_t edge = pclk_rise_from(release + kEdgeMargin);
    if (edge + kEdgeMargin <= core_up_time(release)) {
      edges_between = 1;
      return slot;
    }
  }
  edges_between = 0;
  return earliest;
}

// rst_n of the scheduler falls during traffic while the cards run on. It is
// released so that the new slot 0 starts in a phase 0 of the cards, and the
// scheduler is configured and brought up again. Scheduler reads around the
// reset check the APB port against the core reset.
void Bench::core_reset(const ResetSpec& reset) {
  const size_t index = reset_slots_.size();
  reset_fall_pending_ = true;
  while (reset_fall_pending_) advance();
  const long fall = reset_slots_.back();

  const auto text = [](const tb::ApbResult& result) {
    return "with setup at " + std::to_string(result.setup_edge) + " ps, pready at " +
           std::to_string(result.ready_edge) + " ps, pslverr " + std::to_string(result.error) +
           (result.timeout ? ", timed out" : "");
  };

  // accesses in the reset
  while (pclk_rises_ <= reset_fall_rises_ + kCoreDownEdges) advance();
  for (int k = 0; k < 2; ++k) {
    const tb::ApbResult result = probe(LPS_BUILD_ID);
    if (!refused_at_once(result))
      fail("reset", "scheduler read in the core reset " + text(result) + ", pslverr at once expected");
  }

  // release at a slot boundary of the cards
  int between = 0;
  const long restart = restart_slot(std::max(fall + reset.length, slot_ + 2), between);
  if (!between)
    fail("reset", "no restart within " + std::to_string(kRestartSearch) +
                      " slots with a pclk edge between the two releases");
  release_cycle_ = restart * kPhases - kResetStages;
  const uint64_t release = fall_time(release_cycle_);
  const uint64_t core_up = core_up_time(release);
  epoch_ = restart;
  scheduler_missed_.fill(0);
  while (core_in_reset_) advance();

  // Accesses from the release on. The first is set up at the fourth pclk
  // edge after the core reset rises, the last refused, or at the fifth, the
  // first taken, alternating between resets.
  const uint64_t first_edge = pclk_rise_from(core_up + 1);
  const int target = kCoreUpEdges + static_cast<int>(index % 2);
  while (now_ < first_edge + static_cast<uint64_t>(target - 3) * kPclkPeriod) advance();
  bool taken = false;
  for (int k = 0; k < 8 && !taken; ++k) {
    const tb::ApbResult result = probe(LPS_BUILD_ID);
    const long edge = static_cast<long>((result.setup_edge - first_edge) / kPclkPeriod) + 1;
    if (k == 0 && edge != target)
      fail("reset", "first read after the release set up at edge " + std::to_string(edge) + ", not " +
                        std::to_string(target));
    taken = edge > kCoreUpEdges;
    const std::string where = "scheduler read set up at pclk edge " + std::to_string(edge) +
                              " after the core reset release " + text(result);
    if (!taken && !refused_at_once(result))
      fail("reset", where + ", pslverr at once expected");
    if (taken && (result.error || result.timeout || result.rdata != kSchedulerId))
      fail("reset", where + " read " + hex32(result.rdata) + ", BUILD_ID expected");
  }

  figure("core reset", "falls in slot " + std::to_string(fall) + ", slot 0 again in slot " +
                           std::to_string(restart) + ", rst_n released at " + std::to_string(release) +
                           " ps, core reset at " + std::to_string(core_up) + " ps");
  configure_scheduler();
  if (!bring_up(false)) generating_ = false;
}

// =============================================================================
// Cycle work
// =============================================================================

// Outputs and handshakes are sampled just before the rising edge that ends
// their cycle. The cards' phases are those of the scheduler.
void Bench::clk_rise() {
  if (!running_) return;
  const int phase = phase_of(cycle_);
  if (scheduler_up()) {
    if (static_cast<bool>(top_->slot_start) != (phase == 0))
      fail("timing", "scheduler slot_start " + std::to_string(top_->slot_start) + " in phase " + std::to_string(phase));
    if (phase != 0)
      for (int p = 0; p < kCards; ++p)
        if (top_->tx_valid[p]) fail("timing", "tx_valid of port " + std::to_string(p) + " in phase " + std::to_string(phase));
  } else {
    check_reset_outputs("in cycle " + std::to_string(cycle_ - epoch_ * kPhases) + " of the core reset");
  }
  for (auto& card : cards_) card_rise(*card, phase);
}

void Bench::card_rise(Card& card, int phase) {
  const int c = card.port;
  itm_tb::AxiSample s;
  s.awvalid = top_->awvalid[c];
  s.aw = {top_->awid[c],    top_->awaddr[c], top_->awlen[c],  top_->awsize[c], top_->awburst[c],
          top_->awlock[c],  top_->awcache[c], top_->awprot[c], top_->awqos[c]};
  s.wvalid = top_->wvalid[c];
  if (s.wvalid)
    for (int k = 0; k < itm_tb::kAxiBytes; ++k) {
      s.wdata[k] = static_cast<uint8_t>(top_->wdata[c][k / 4] >> (8 * (k % 4)));
      s.wstrb[k] = (top_->wstrb[c][k / 32] >> (k % 32)) & 1;
    }
  s.wlast = top_->wlast[c];
  s.bready = top_->bready[c];
  s.arvalid = top_->arvalid[c];
  s.ar = {top_->arid[c],   top_->araddr[c],  top_->arlen[c],  top_->arsize[c], top_->arburst[c],
          top_->arlock[c], top_->arcache[c], top_->arprot[c], top_->arqos[c]};
  s.rready = top_->rready[c];

  if (!card.released) {
    card.dram.edge(s, card.axi, 0, true);
    return;
  }
  const long card_cycle = cycle_ - static_cast<long>(card.offset) * kPhases;

  if (static_cast<bool>(top_->card_slot_start[c]) != (phase == 0))
    fail("timing", "card " + std::to_string(c) + " slot_start in phase " + std::to_string(phase));
  if (phase == 0) {
    card.ing_valid = top_->ing_valid[c];
    card.ing_word = top_->ing_word[c];
    if (card.ing_valid && slot_ > card.withhold_end - kWithhold && slot_ <= card.withhold_end)
      fail("lock", "card " + std::to_string(c) + " ingress word in slot " + std::to_string(slot_) +
                       " of the withhold that ends in slot " + std::to_string(card.withhold_end));
  } else if (top_->ing_valid[c]) {
    fail("timing", "card " + std::to_string(c) + " ing_valid in phase " + std::to_string(phase));
  }
  card.beat_valid[phase] = top_->cell_valid[c];
  card.beat_first[phase] = top_->cell_first[c];
  if (top_->cell_valid[c]) {
    uint8_t* bytes = card.cells[phase / 4].data() + (phase % 4) * itm_tb::kBeatBytes;
    for (int k = 0; k < itm_tb::kBeatBytes; ++k)
      bytes[k] = static_cast<uint8_t>(top_->cell_data[c][k / 4] >> (8 * (k % 4)));
  }

  if (card.beat.valid && top_->pkt_ready[c]) card.source.taken(card_cycle, card_cycle / kPhases);
  card.dram.edge(s, card.axi, card_cycle, false);
  card_events(card);
}

void Bench::card_events(Card& card) {
  const int c = card.port;
  for (const std::string& text : card.dram.errors()) fail("axi", "card " + std::to_string(c) + ": " + text);
  card.dram.errors().clear();
  card.dram.reset_errors().clear();
  card.dram.bursts().clear();
  card.dram.reads_issued().clear();
  card.dram.reads_done().clear();

  for (const itm_tb::WriteDone& done : card.dram.writes_done()) {
    const itm_tb::Header header = itm_tb::parse_header(done.cell.data());
    ++card.writes;
    if (header.out_port < kCards) checkers_[header.out_port][c].written(done.cell, done.error);
    else fail("cells", "card " + std::to_string(c) + " wrote a cell for output " + std::to_string(header.out_port));
  }
  card.dram.writes_done().clear();

  for (const itm_tb::Packet& packet : card.source.ended()) {
    checkers_[packet.out_port][c].packet(packet);
    ++card.class_packets[packet.tclass];
    card.class_bytes[packet.tclass] += static_cast<uint64_t>(packet.length);
  }
  card.source.ended().clear();
}

void Bench::card_fall(Card& card) {
  const int c = card.port;
  if (!card.released) {
    card.beat = itm_tb::PacketBeat{};
    card.axi = itm_tb::AxiDrive{};
  } else {
    const long card_cycle = cycle_ - static_cast<long>(card.offset) * kPhases;
    const bool generating = generating_ && card.ready && slot_ >= traffic_start_ && slot_ < traffic_end_;
    card.beat = card.source.offer(card_cycle, generating);
    card.axi = card.dram.drive(card_cycle);
  }

  const itm_tb::PacketBeat& beat = card.beat;
  top_->pkt_valid[c] = beat.valid;
  top_->pkt_sop[c] = beat.sop;
  top_->pkt_eop[c] = beat.eop;
  top_->pkt_empty[c] = static_cast<uint8_t>(beat.empty);
  top_->pkt_err[c] = beat.err;
  top_->pkt_out_port[c] = static_cast<uint8_t>(beat.out_port);
  top_->pkt_class[c] = static_cast<uint8_t>(beat.tclass);
  top_->pkt_length[c] = static_cast<uint16_t>(beat.length);
  if (beat.valid)
    for (int w = 0; w < itm_tb::kBeatBytes / 4; ++w)
      top_->pkt_data[c][w] = static_cast<uint32_t>(beat.data[4 * w]) | static_cast<uint32_t>(beat.data[4 * w + 1]) << 8 |
                             static_cast<uint32_t>(beat.data[4 * w + 2]) << 16 |
                             static_cast<uint32_t>(beat.data[4 * w + 3]) << 24;

  const itm_tb::AxiDrive& d = card.axi;
  top_->awready[c] = d.awready;
  top_->wready[c] = d.wready;
  top_->bvalid[c] = d.bvalid;
  top_->bid[c] = static_cast<uint8_t>(d.bid);
  top_->bresp[c] = static_cast<uint8_t>(d.bresp);
  top_->arready[c] = d.arready;
  top_->rvalid[c] = d.rvalid;
  top_->rid[c] = static_cast<uint8_t>(d.rid);
  top_->rresp[c] = static_cast<uint8_t>(d.rresp);
  top_->rlast[c] = d.rlast;
  if (d.rvalid)
    for (int w = 0; w < 32; ++w)
      top_->rdata[c][w] = static_cast<uint32_t>(d.rdata[4 * w]) | static_cast<uint32_t>(d.rdata[4 * w + 1]) << 8 |
                          static_cast<uint32_t>(d.rdata[4 * w + 2]) << 16 |
                          static_cast<uint32_t>(d.rdata[4 * w + 3]) << 24;
}

// Cycle 0 is phase 0 of the scheduler's first slot 0. The scheduler's rst_n
// is released kResetStages cycles before phase 0 of its slot 0.
void Bench::clk_fall() {
  if (release_pending_) {
    release_pending_ = false;
    running_ = true;
    release_cycle_ = -kResetStages;
    cycle_ = release_cycle_ - 1;
  }
  if (!running_) {
    for (auto& card : cards_) card_fall(*card);
    return;
  }

  ++cycle_;
  cycle_fall_ = now_;
  if (core_in_reset_ && cycle_ == release_cycle_) {
    core_in_reset_ = false;
    top_->rst_n = 1;
  }
  const int phase = phase_of(cycle_);
  if (phase == 0) {
    ++slot_;
    for (auto& card : cards_)
      if (!card->released && slot_ == card->offset) {
        card->released = true;
        top_->card_rst_n[card->port] = 1;
      }
    slot_work();
  } else {
    // words are present in phase 0 only
    for (int p = 0; p < kCards; ++p) {
      top_->rx_valid[p] = 0;
      top_->grant_valid[p] = 0;
    }
  }
  for (auto& card : cards_) card_fall(*card);
}

// =============================================================================
// Slot work
// =============================================================================

// Runs on the falling edge of phase 0 of slot n. The scheduler shows the
// grant words and crossbar configuration of slot n, and the cards' ingress
// words and cells of slot n - 1 are complete. A card's ingress word and
// cells of slot n - 1 are sampled by the scheduler in slot n - 1 + i, and a
// grant word of slot n reaches the card in phase 0 of slot n + g.
void Bench::slot_work() {
  const long slot = slot_;
  scheduler_outputs(slot);

  std::vector<SysCell> arriving;
  for (auto& pointer : cards_) {
    Card& card = *pointer;
    const int c = card.port;

    const tb::LinkWord delivered =
        card.grant_link.transfer({static_cast<bool>(top_->tx_valid[c]), top_->tx_word[c], 0}, slot);
    top_->grant_valid[c] = card.released && delivered.valid;
    top_->grant_word[c] = delivered.valid ? delivered.word : 0;
    if (card.released) receive(card, slot, delivered);

    // A corrupted word gives no cells, and its grants return their credits
    // through the missed resolution instead of the egress.
    const tb::LinkWord& clean = card.grant_link.last_sent();
    if (clean.valid && delivered.word != clean.word) {
      ++card.corrupted_words;
      const long departure = slot - card.grant_link_delay;
      TxRecord& record = tx_history_[c][((departure % kHistory) + kHistory) % kHistory];
      if (departure >= 0 && record.slot == departure) {
        record.lost = true;
        const tb::GrantWord fields = tb::decode_grant(record.word);
        for (int e = 0; e < kEngines; ++e)
          if (fields.grant[e].valid) {
            ++card.missed_grants;
            if (departure >= epoch_) ++scheduler_missed_[c];
            if (fields.grant[e].out_port < kCards) --departed_[fields.grant[e].out_port][fields.grant[e].tclass];
          }
      }
    }

    std::vector<SysCell> sent = card_cells(card, slot - 1);
    std::vector<SysCell> arrived = card.data_line.transfer(std::move(sent));
    arriving.insert(arriving.end(), arrived.begin(), arrived.end());
    const tb::LinkWord sampled = card.ingress_link.transfer({card.ing_valid, card.ing_word, 0}, slot);
    top_->rx_valid[c] = sampled.valid;
    top_->rx_word[c] = sampled.valid ? sampled.word : 0;
    card.ing_valid = false;

    // freed cells as reported to the scheduler
    if (sampled.valid && kEngines == 2 && tb::crc_ok(sampled.word)) {
      const tb::IngressWord word = tb::decode_ingress(sampled.word);
      const int tclass = word.seq & 3;
      reported_[c][tclass] += (word.egress_fc - last_freed_[c][tclass]) & 0xFF;
      last_freed_[c][tclass] = word.egress_fc;
    }
  }

  switch_cells(slot, arriving);
  egress_step(slot);
}

// Grant words and crossbar configuration of the slot. Their slot numbers
// count from the scheduler's last restart.
void Bench::scheduler_outputs(long slot) {
  const bool up = scheduler_up();
  const long own = slot - epoch_;
  if (!up) check_reset_outputs("in slot " + std::to_string(slot) + " of the core reset");
  for (int p = 0; p < kCards; ++p) {
    const bool valid = up && top_->tx_valid[p];
    const uint64_t word = top_->tx_word[p];
    tx_history_[p][slot % kHistory] = {slot, valid, word, false};
    if (up && own >= 1 && !valid)
      fail("grants", "slot " + std::to_string(slot) + " no grant word on port " + std::to_string(p));
    if (!valid) continue;
    if (!tb::crc_ok(word)) {
      fail("grants", "slot " + std::to_string(slot) + " port " + std::to_string(p) + " grant word CRC wrong " + hex(word));
      continue;
    }
    const tb::GrantWord fields = tb::decode_grant(word);
    if (fields.seq != (own & 0xFF) || fields.reserved != 0 || (kEngines == 1 && fields.grant[1].valid))
      fail("grants", "slot " + std::to_string(slot) + " port " + std::to_string(p) + " grant word " + hex(word) +
                         " with seq, reserved bits or grant B wrong");
    for (int e = 0; e < kEngines; ++e)
      if (fields.grant[e].valid) {
        ++stats_.grants;
        if (fields.grant[e].out_port < kCards) ++departed_[fields.grant[e].out_port][fields.grant[e].tclass];
      }
  }
  for (int e = 0; e < 2; ++e)
    for (int o = 0; o < kCards; ++o) {
      const uint8_t entry = top_->xbar_cfg[e][o];
      xbar_[e][o] = {((entry >> 6) & 1) != 0, entry & 0x3F};
    }
}

// cell beats of one card slot
std::vector<SysCell> Bench::card_cells(Card& card, long slot) {
  std::vector<SysCell> cells;
  for (int sub = 0; sub < 2; ++sub) {
    int valid_beats = 0;
    for (int k = 0; k < 4; ++k) valid_beats += card.beat_valid[4 * sub + k];
    if (valid_beats == 0) continue;
    const std::string where = "slot " + std::to_string(slot) + " card " + std::to_string(card.port) + " sub-slot " +
                              std::to_string(sub);
    if (valid_beats != 4 || !card.beat_first[4 * sub] || card.beat_first[4 * sub + 1] || card.beat_first[4 * sub + 2] ||
        card.beat_first[4 * sub + 3])
      fail("cells", where + " cell_valid or cell_first out of step with the four beats");
    if (sub >= kEngines) {
      fail("cells", where + " cell in sub-slot B of a one-grant build");
      continue;
    }
    cells.push_back({card.port, sub, card.cells[sub]});
  }
  card.beat_valid.fill(false);
  card.beat_first.fill(false);
  return cells;
}

// A cell that reaches the crossbar in slot n answers the grant word that
// left its port in slot n - r. Without faults every entry carries a cell,
// null or not, so an entry without one is an error.
void Bench::switch_cells(long slot, const std::vector<SysCell>& arriving) {
  const std::string at = "slot " + std::to_string(slot) + " ";
  std::array<std::array<int, kCards>, 2> output_of{};
  for (auto& row : output_of) row.fill(-1);
  for (int e = 0; e < kEngines; ++e)
    for (int o = 0; o < kCards; ++o) {
      const tb::XbarEntry& entry = xbar_[e][o];
      if (!entry.valid) continue;
      if (entry.in_port >= kCards) {
        fail("xbar", at + "sub-slot " + std::to_string(e) + " output " + std::to_string(o) + " configured from input " +
                         std::to_string(entry.in_port));
        continue;
      }
      if (output_of[e][entry.in_port] >= 0)
        fail("xbar", at + "sub-slot " + std::to_string(e) + " input " + std::to_string(entry.in_port) +
                         " configured to outputs " + std::to_string(output_of[e][entry.in_port]) + " and " +
                         std::to_string(o));
      output_of[e][entry.in_port] = o;
    }
  for (int e = 1; e < 2 && kEngines == 1; ++e)
    for (int o = 0; o < kCards; ++o)
      if (xbar_[e][o].valid) fail("xbar", at + "engine B configuration in a one-engine build");

  std::array<std::array<bool, kCards>, 2> present{};
  std::array<std::array<bool, kCards>, 2> used{};
  for (const SysCell& sent : arriving) {
    Card& card = *cards_[sent.input];
    const int e = sent.sub;
    const std::string where = at + "input " + std::to_string(sent.input) + " sub-slot " + std::to_string(e) + ": ";
    present[e][sent.input] = true;
    const itm_tb::Header header = itm_tb::parse_header(sent.bytes.data());

    // grant word answered
    tb::Grant grant;
    const long departure = slot - card_rtt(card);
    const TxRecord* record = answered(sent.input, slot);
    if (record && !record->lost) grant = tb::decode_grant(record->word).grant[e];
    if (!grant.valid)
      fail("cells", where + "cell of output " + std::to_string(header.out_port) + " class " +
                        std::to_string(header.tclass) + " without a grant in slot " + std::to_string(departure));

    if (dropped_by_reset(departure, slot)) {
      drop_cell(card, sent, grant, output_of[e][sent.input] >= 0, where);
      continue;
    }

    const int o = output_of[e][sent.input];
    if (o < 0) {
      fail("xbar", where + "cell of output " + std::to_string(header.out_port) + " on an unconfigured input");
      continue;
    }
    if (header.out_port != o)
      fail("xbar", where + "cell of output " + std::to_string(header.out_port) + " meets a configuration to output " +
                       std::to_string(o));
    if (grant.valid && grant.out_port != o)
      fail("xbar", where + "grant to output " + std::to_string(grant.out_port) + " of slot " +
                       std::to_string(departure) + " meets a configuration to output " + std::to_string(o));
    used[e][o] = true;

    const int voq = grant.valid ? grant.out_port * tb::kClasses + grant.tclass : header.voq();
    const bool data = checkers_[o][sent.input].cell(slot, e, voq, sent.bytes);
    if (data && !spec_.resets.empty()) reassemble(card, header, sent.bytes, false, where);
    if (data) {
      ++card.data_cells;
      stats_.last_cell_slot = slot;
      if (slot >= traffic_start_ && slot < traffic_end_ && traffic_start_ >= 0) ++stats_.data_cells_window;
    } else {
      ++card.null_cells;
      ++stats_.null_cells;
    }

    tb::Cell cell;
    cell.id = next_cell_id_++;
    cell.in_port = sent.input;
    cell.out_port = o;
    cell.tclass = header.tclass;
    cell.null = !data;
    cell.engine = e;
    if (kEngines == 2 && data && egress_[o].queued(header.tclass) >= spec_.credit_capacity)
      fail("credit", where + "cell overflows the egress of output " + std::to_string(o) + " class " +
                         std::to_string(header.tclass) + ", which holds " + std::to_string(spec_.credit_capacity) +
                         " cells of credit");
    egress_[o].receive(cell);
  }

  // grants without a cell, and entries without one
  for (int c = 0; c < kCards; ++c) {
    const TxRecord* record = answered(c, slot);
    if (!record || record->lost) continue;
    const tb::GrantWord fields = tb::decode_grant(record->word);
    for (int e = 0; e < kEngines; ++e)
      if (fields.grant[e].valid && !present[e][c])
        fail("cells", at + "input " + std::to_string(c) + " sub-slot " + std::to_string(e) +
                          ": no cell for the grant to output " + std::to_string(fields.grant[e].out_port) + " class " +
                          std::to_string(fields.grant[e].tclass) + " of slot " + std::to_string(record->slot));
  }
  for (int e = 0; e < kEngines; ++e)
    for (int o = 0; o < kCards; ++o) {
      const tb::XbarEntry& entry = xbar_[e][o];
      if (!entry.valid || used[e][o] || entry.in_port >= kCards) continue;
      const TxRecord* record = answered(entry.in_port, slot);
      if (record && record->lost) {
        const tb::Grant grant = tb::decode_grant(record->word).grant[e];
        if (grant.valid && grant.out_port == o) continue;
      }
      fail("xbar", at + "sub-slot " + std::to_string(e) + " configuration from input " + std::to_string(entry.in_port) +
                       " to output " + std::to_string(o) + " meets no cell");
    }
}

// =============================================================================
// Card link and cells lost to a core reset
// =============================================================================

// Receipt checks and lock of the card, run on every word delivered to it.
// Slots are those of the testbench, which keep the card's spacing.
void Bench::receive(Card& card, long slot, const tb::LinkWord& word) {
  card.receive_count = slot == card.offset ? 0 : (card.receive_count + 1) & 0xFF;
  if (!card.enabled) return;
  if (!word.valid) {
    ++card.missing_words;
    return;
  }
  if (slot <= card.withhold_end || !tb::crc_ok(word.word)) return;

  const tb::GrantWord fields = tb::decode_grant(word.word);
  if (fields.marker) {
    card.locked = true;
    card.receive_count = fields.seq;
    card.error_run = 0;
    return;
  }
  if (!card.locked) return;
  if (fields.seq == card.receive_count) {
    card.error_run = 0;
    return;
  }
  ++card.seq_errors;
  if (++card.error_run >= lock_loss_) {
    ++card.lock_losses;
    card.locked = false;
    card.error_run = 0;
    card.withhold_end = slot + kWithhold;
  }
}

// A cell whose grant departed in or before the slot in which the core reset
// fell, and that reaches the crossbar after that slot, finds no configuration.
bool Bench::dropped_by_reset(long departure, long arrival) const {
  for (const long fall : reset_slots_)
    if (departure <= fall && arrival > fall) return true;
  return false;
}

void Bench::drop_cell(Card& card, const SysCell& sent, const tb::Grant& grant, bool configured,
                      const std::string& where) {
  const itm_tb::Header header = itm_tb::parse_header(sent.bytes.data());
  if (configured)
    fail("xbar", where + "configuration survives the core reset for a cell of output " +
                     std::to_string(header.out_port));
  if (itm_tb::header_crc(sent.bytes.data()) != header.crc || header.source != card.port)
    fail("cells", where + "dropped cell with a bad header CRC or source");

  if (header.null_cell) {
    ++card.null_cells;
    ++stats_.dropped_null;
  } else {
    ++card.data_cells;
    ++stats_.dropped_data;
    reassemble(card, header, sent.bytes, true, where);
  }

  // its credit never returns through the egress
  if (kEngines == 2 && grant.valid && grant.out_port < kCards) --departed_[grant.out_port][grant.tclass];
}

// Segments of every data cell of a VOQ, in cell order. A packet with a
// segment in a dropped cell is lost.
void Bench::reassemble(Card& card, const itm_tb::Header& header, const itm_tb::CellBytes& bytes, bool dropped,
                       const std::string& where) {
  if (header.voq() >= itm_tb::kVoqs) return;
  Reassembly& state = card.reassembly[header.voq()];
  if (header.seq != state.expect_seq)
    fail("cells", where + "VOQ " + std::to_string(header.voq()) + " seq " + std::to_string(header.seq) +
                      ", expected " + std::to_string(state.expect_seq) + (dropped ? " in a dropped cell" : ""));
  state.expect_seq = (header.seq + 1) & 0xFFFF;

  const int used = std::min(header.used, itm_tb::kPayloadBytes);
  int offset = 0;
  while (offset + itm_tb::kSegmentHeader <= used) {
    const uint8_t* at = bytes.data() + itm_tb::kHeaderBytes + offset;
    const uint32_t value = at[0] | at[1] << 8 | at[2] << 16 | static_cast<uint32_t>(at[3]) << 24;
    const int length = value & 0xFF;
    const bool first = (value >> 8) & 1;
    const bool last = (value >> 9) & 1;
    if (length < 1) break;
    if (first) {
      state.open = true;
      state.lost = false;
      state.length = (value >> 16) & 0x3FFF;
    } else if (!state.open) {
      fail("cells", where + "VOQ " + std::to_string(header.voq()) + " seq " + std::to_string(header.seq) +
                        " continuation segment without a first segment");
    }
    state.lost |= dropped;
    if (last && state.open) {
      state.open = false;
      if (state.lost) {
        ++card.lost_packets[header.tclass];
        card.lost_bytes[header.tclass] += static_cast<uint64_t>(state.length);
      }
    }
    offset += itm_tb::kSegmentHeader + length;
  }
}

long Bench::lost(const Card& card) const {
  long packets = 0;
  for (const long count : card.lost_packets) packets += count;
  return packets;
}

// egress drain, egress reports and the CIOQ2 credit bound
void Bench::egress_step(long slot) {
  for (int o = 0; o < kCards; ++o) {
    stats_.egress_peak[o] = std::max(stats_.egress_peak[o], egress_[o].occupancy());
    for (int c = 0; c < tb::kClasses; ++c) stats_.class_peak[o] = std::max(stats_.class_peak[o], egress_[o].queued(c));
    for (int k = 0; k < spec_.egress_drain; ++k) {
      tb::Cell cell;
      egress_[o].drain(cell);
    }
  }

  for (auto& card : cards_) {
    const int c = card->port;
    const tb::EgressReport report = egress_[c].report();
    uint32_t freed = 0;
    uint32_t empty = 0;
    for (int k = 0; k < tb::kClasses; ++k) {
      freed |= static_cast<uint32_t>(report.freed[k] & 0xFF) << (8 * k);
      empty |= (report.empty[k] ? 1u : 0u) << k;
    }
    top_->eg_freed[c] = freed;
    top_->eg_empty[c] = empty;
    top_->eg_xoff[c] = report.xoff;
  }

  if (kEngines != 2) return;
  for (int o = 0; o < kCards; ++o)
    for (int c = 0; c < tb::kClasses; ++c) {
      const long outstanding = departed_[o][c] - reported_[o][c];
      if (outstanding > outstanding_max_[o][c]) {
        if (outstanding > spec_.credit_capacity)
          fail("credit", "slot " + std::to_string(slot) + " output " + std::to_string(o) + " class " +
                             std::to_string(c) + " has " + std::to_string(outstanding) +
                             " grants departed and not reported freed, above the capacity " +
                             std::to_string(spec_.credit_capacity));
        outstanding_max_[o][c] = outstanding;
      }
    }
}

// =============================================================================
// End of the run
// =============================================================================

long Bench::delivered(int input) const {
  long packets = 0;
  for (int o = 0; o < kCards; ++o) packets += checkers_[o][input].packets_delivered();
  return packets;
}

// The cards are drained when their sources and DRAM ports are idle and every
// admitted packet has been reassembled at its egress.
bool Bench::drained() {
  for (const auto& card : cards_)
    if (card->source.busy() || !card->dram.idle()) return false;
  for (const auto& card : cards_)
    if (static_cast<long>(reg_read(card->port, kCounterBase + 4u * kAccepted)) != delivered(card->port) + lost(*card))
      return false;
  return true;
}

void Bench::check_card(Card& card) {
  const int c = card.port;
  const std::string who = "card " + std::to_string(c) + " ";
  std::array<uint32_t, kCardCounters> counters{};
  for (int k = 0; k < kCardCounters; ++k) counters[k] = reg_read(c, kCounterBase + 4u * k);
  std::array<std::array<uint32_t, 4>, tb::kClasses> classes{};
  for (int t = 0; t < tb::kClasses; ++t)
    for (int k = 0; k < 4; ++k) classes[t][k] = reg_read(c, kClassBase + 16u * t + 4u * k);
  const uint32_t status = reg_read(c, kCardStatus);
  const uint32_t irq_status = reg_read(c, kCardIrqStatus);

  // packets not delivered, each an admission drop
  std::vector<itm_tb::Packet> missing;
  for (int o = 0; o < kCards; ++o) {
    for (const std::string& text : checkers_[o][c].errors()) fail("cells", who + "to output " + std::to_string(o) + ": " + text);
    const std::vector<itm_tb::Packet> lost = checkers_[o][c].undelivered();
    missing.insert(missing.end(), lost.begin(), lost.end());
  }
  const long taken = card.source.packets_started();
  const long admission_drops = static_cast<long>(missing.size()) - lost(card);
  const auto expect = [&](int counter, long value) {
    if (static_cast<long>(counters[counter]) != value)
      fail("counters", who + kCardCounterNames[counter] + " " + std::to_string(counters[counter]) + ", expected " +
                           std::to_string(value));
  };
  expect(kDropAdmission, admission_drops);
  expect(kAccepted, taken - admission_drops);
  expect(kAccepted, delivered(c) + lost(card));
  for (const int counter : {kDropMeta, kDropNotReady, kAbort, kNullReadErr, kDramWriteErr, kDramReadErr})
    expect(counter, 0);
  expect(kGrantSeq, card.seq_errors);
  expect(kGrantMissing, card.missing_words);
  expect(kLockLost, card.lock_losses);
  expect(kGrantCrc, card.corrupted_words);
  expect(kCellWritten, card.writes);
  expect(kCellClosed, card.writes);
  expect(kCellAnnounced, card.writes);
  expect(kCellDeparted, card.data_cells);
  if (static_cast<long>(counters[kNullLate]) + counters[kNullPhantom] != card.null_cells)
    fail("counters", who + "CNT_NULL_LATE " + std::to_string(counters[kNullLate]) + " plus CNT_NULL_PHANTOM " +
                         std::to_string(counters[kNullPhantom]) + ", null cells seen " + std::to_string(card.null_cells));

  // class counters against the packets delivered and missing
  std::array<std::array<uint32_t, 4>, tb::kClasses> expected{};
  for (const itm_tb::Packet& packet : missing) {
    expected[packet.tclass][2] += 1;
    expected[packet.tclass][3] += static_cast<uint32_t>(packet.length);
  }
  for (int t = 0; t < tb::kClasses; ++t) {
    expected[t][2] -= static_cast<uint32_t>(card.lost_packets[t]);
    expected[t][3] -= static_cast<uint32_t>(card.lost_bytes[t]);
    expected[t][0] = static_cast<uint32_t>(card.class_packets[t]) - expected[t][2];
    expected[t][1] = static_cast<uint32_t>(card.class_bytes[t]) - expected[t][3];
    const char* const names[4] = {"PKT_ACCEPTED", "BYTE_ACCEPTED", "PKT_DROPPED", "BYTE_DROPPED"};
    for (int k = 0; k < 4; ++k)
      if (classes[t][k] != expected[t][k])
        fail("counters", who + "CNT_C" + std::to_string(t) + "_" + names[k] + " " + std::to_string(classes[t][k]) +
                             ", expected " + std::to_string(expected[t][k]));
  }

  if ((status & 0xF) != 0x5)
    fail("registers", who + "STATUS " + hex32(status) + " after the drain, ready and locked expected alone");
  const uint32_t irq_expected = card.lock_losses > 0 ? 0x4 : 0x0;
  if ((irq_status & 0x7) != irq_expected)
    fail("registers", who + "IRQ_STATUS " + hex32(irq_status) + " after the drain, expected " + hex32(irq_expected));
}

void Bench::check_scheduler() {
  const uint32_t full = kEngines == 2 ? 0x01010101u * static_cast<uint32_t>(spec_.credit_capacity) : 0;
  for (int p = 0; p < kCards; ++p) {
    const std::string who = "scheduler port " + std::to_string(p) + " ";
    const uint32_t status = reg_read(kScheduler, LPS_PORT_REG(p, LPS_PORT_STATUS));
    const int state = static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_STATE_MASK, LPS_PORT_STATUS_STATE_SHIFT));
    if (state != kLinkUp || (status & (LPS_PORT_STATUS_SUSPECT_MASK | LPS_PORT_STATUS_XOFF_MASK |
                                       LPS_PORT_STATUS_AUDIT_MASK)))
      fail("scheduler", who + "PORT_STATUS " + hex32(status) + " after the drain, LINK_UP without suspect, XOFF or "
                              "audit expected");
    const uint32_t credit = reg_read(kScheduler, LPS_PORT_REG(p, LPS_CREDIT));
    if (credit != full)
      fail("credit", who + "CREDIT " + hex32(credit) + " after the drain, expected " + hex32(full));
    for (int k = 0; k < kSchedulerCounters; ++k) {
      const uint32_t count = reg_read(kScheduler, LPS_PORT_REG(p, LPS_CNT_CRC + 4u * k));
      // the reference model counts each grant of a position resolved as missed
      const long expected = LPS_CNT_CRC + 4u * k == LPS_CNT_MISSED ? scheduler_missed_[p] : 0;
      if (static_cast<long>(count) != expected)
        fail("scheduler", who + kSchedulerCounterNames[k] + " " + std::to_string(count) + ", expected " +
                              std::to_string(expected));
    }
  }
  if (kEngines == 2)
    for (int o = 0; o < kCards; ++o)
      for (int c = 0; c < tb::kClasses; ++c)
        if (departed_[o][c] != reported_[o][c])
          fail("credit", "output " + std::to_string(o) + " class " + std::to_string(c) + " " +
                             std::to_string(departed_[o][c]) + " grants departed, " + std::to_string(reported_[o][c]) +
                             " cells reported freed after the drain");
}

void Bench::finish() {
  for (auto& card : cards_) check_card(*card);
  check_scheduler();

  long taken = 0;
  long bytes = 0;
  long admitted = 0;
  long delivered_total = 0;
  long dropped = 0;
  long cells = 0;
  for (auto& card : cards_) {
    taken += card->source.packets_started();
    bytes += card->source.bytes_started();
    delivered_total += delivered(card->port);
    cells += card->data_cells;
  }
  long lost_total = 0;
  for (int o = 0; o < kCards; ++o)
    for (int c = 0; c < kCards; ++c) dropped += static_cast<long>(checkers_[o][c].undelivered().size());
  for (const auto& card : cards_) lost_total += lost(*card);
  dropped -= lost_total;
  admitted = taken - dropped;
  const double line_bytes = 12.5e9 / 480e6 * kPhases;  // bytes per slot at 100 Gb/s
  const double offered = static_cast<double>(bytes) / (line_bytes * spec_.slots * kCards);
  const double cell_rate = static_cast<double>(stats_.data_cells_window) / (static_cast<double>(spec_.slots) * kCards);
  figure("packets taken", std::to_string(taken) + " (" + std::to_string(bytes) + " bytes, load " + fixed(offered) + ")");
  figure("packets admitted and delivered", std::to_string(admitted) + " and " + std::to_string(delivered_total));
  figure("admission drops", std::to_string(dropped));
  if (!reset_slots_.empty()) {
    long missing_words = 0;
    long seq_errors = 0;
    long losses = 0;
    for (const auto& card : cards_) {
      missing_words += card->missing_words;
      seq_errors += card->seq_errors;
      losses += card->lock_losses;
    }
    figure("dropped at the crossbar", std::to_string(stats_.dropped_data) + " cells and " +
                                           std::to_string(stats_.dropped_null) + " null cells, " +
                                           std::to_string(lost_total) + " packets lost");
    figure("card grant words", std::to_string(missing_words) + " missing, " + std::to_string(seq_errors) +
                                   " sequence errors, " + std::to_string(losses) + " losses of lock");
  }
  figure("cells and null cells", std::to_string(cells) + " and " + std::to_string(stats_.null_cells));
  figure("grants", std::to_string(stats_.grants));
  if (spec_.grant_corrupt > 0.0) {
    long words = 0;
    long grants = 0;
    for (const auto& card : cards_) {
      words += card->corrupted_words;
      grants += card->missed_grants;
    }
    figure("grant words corrupted", std::to_string(words) + ", with " + std::to_string(grants) + " grants");
  }
  figure("cells per slot and output", fixed(cell_rate) + " during traffic");
  std::string peaks;
  for (int o = 0; o < kCards; ++o) peaks += (o ? " " : "") + std::to_string(stats_.egress_peak[o]);
  figure("egress peak cells", peaks);
  if (kEngines == 1) {
    std::string xoff;
    for (int o = 0; o < kCards; ++o) xoff += (o ? " " : "") + std::to_string(egress_[o].xoff_slots());
    figure("XOFF slots", xoff);
  }
  if (kEngines == 2) {
    long most = 0;
    for (const auto& row : outstanding_max_)
      for (const long value : row) most = std::max(most, value);
    figure("credits outstanding at most", std::to_string(most) + " of " + std::to_string(spec_.credit_capacity));
  }
  figure("drain", std::to_string(stats_.drain_slots) + " slots");

  for (const SysTarget& target : spec_.targets) {
    double value = 0.0;
    if (target.name == "packets") value = static_cast<double>(delivered_total);
    if (target.name == "drops") value = static_cast<double>(dropped);
    if (target.name == "cellrate") value = cell_rate;
    if (target.name == "nulls") value = static_cast<double>(stats_.null_cells);
    if (target.name == "missed")
      for (const auto& card : cards_) value += static_cast<double>(card->missed_grants);
    if (target.name == "dropped") value = static_cast<double>(stats_.dropped_data);
    const bool pass = value >= target.value;
    std::printf("  target %-10s %-12s >= %-10s %s\n", target.name.c_str(), fixed(value).c_str(),
                fixed(target.value).c_str(), pass ? "pass" : "FAIL");
    if (!pass) fail("target", target.name + " " + fixed(value) + " below " + fixed(target.value));
  }
}

void Bench::fail(const std::string& check, const std::string& text) { verdict_.fail(check, text); }

void Bench::figure(const std::string& label, const std::string& value) { print_figure(label, value); }

bool Bench::run() {
  const std::clock_t start = std::clock();
  std::printf("%s: seed %s, build %s, R %d, D %d\n", spec_.name.c_str(), spec_.seed.c_str(), spec_.build.c_str(),
              spec_.rtt, spec_.grant_delay);

  reset_all();
  configure();
  links_up_ = !stop_ && bring_up(true);

  // traffic, then the drain
  traffic_start_ = slot_ + 1;
  traffic_end_ = traffic_start_ + spec_.slots;
  generating_ = links_up_;
  for (auto& card : cards_) card->grant_link.faults().corrupt = spec_.grant_corrupt;
  size_t next_reset = 0;
  while (generating_ && !stop_ && slot_ < traffic_end_) {
    if (next_reset == spec_.resets.size()) {
      run_slots(64);
      continue;
    }
    const ResetSpec& reset = spec_.resets[next_reset];
    const long at = traffic_start_ + reset.slot;
    if (slot_ < at) {
      run_slots(std::min(64L, at - slot_));
      continue;
    }
    core_reset(reset);
    ++next_reset;
  }
  if (generating_ && next_reset < spec_.resets.size())
    fail("reset", "core reset of traffic slot " + std::to_string(spec_.resets[next_reset].slot) +
                      " not reached before the end of traffic");
  for (auto& card : cards_) card->grant_link.faults() = tb::LinkFaults{};

  bool empty = false;
  const long drain_start = slot_;
  const long drain_by = slot_ + spec_.drain;
  while (generating_ && !stop_ && slot_ < drain_by) {
    run_slots(kDrainCheck);
    if (drained()) {
      empty = true;
      break;
    }
    if (slot_ - stats_.last_cell_slot > spec_.watchdog) {
      fail("watchdog", "no cell crossed the fabric in " + std::to_string(spec_.watchdog) + " slots");
      break;
    }
  }
  stats_.drain_slots = slot_ - drain_start;
  if (generating_ && !empty)
    fail("packets", "admitted packets left in the cards after " + std::to_string(stats_.drain_slots) + " slots of drain");

  // egress buffers empty and every freed count reported
  for (long k = 0; k < 1024 && !stop_; ++k) {
    bool all = true;
    for (const tb::Egress& egress : egress_) all &= egress.occupancy() == 0;
    if (all) break;
    run_slots(1);
  }
  run_slots(2 * spec_.rtt + 16);

  if (generating_) finish();
  const bool pass = verdict_.failed.empty();
  std::string checks;
  for (const std::string& check : verdict_.failed) checks += (checks.empty() ? "" : ", ") + check;
  figure("CPU time", fixed(static_cast<double>(std::clock() - start) / CLOCKS_PER_SEC, 1) + " s");
  std::printf("%s: %s%s\n", spec_.name.c_str(), pass ? "PASS" : "FAIL", pass ? "" : (" (" + checks + ")").c_str());
  return pass;
}

}  // namespace sys_tb
