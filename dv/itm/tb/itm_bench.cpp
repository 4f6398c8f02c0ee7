// =============================================================================
// itm_bench.cpp : top-level testbench of the ingress traffic manager
// =============================================================================
#include "itm_bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>
#include <stdexcept>

#include "Vtop.h"
#include "verilated.h"
#include "words.h"

namespace itm_tb {

namespace {

constexpr uint64_t kClkHalf = 1042;     // ps, 480 MHz
constexpr uint64_t kPclkOffset = 1337;  // ps, keeps the two clocks apart
constexpr int kLinkUp = 3;              // lps_link_state_e LINK_UP
constexpr long kBringUpLimit = 1200;    // slots
constexpr long kReadyLimit = 4000;      // slots
constexpr int kSelectSlack = 8;         // slots after the last enable candidate
constexpr long kCandidates = 32;        // enable slots tried at most
constexpr long kQuietSlots = 64;        // slots without progress before the drop counters are read
constexpr long kCoreResetSlots = 10;    // rst_n low during traffic
constexpr uint64_t kPclkSetup = 50;     // ps, a reset change this close to a pclk edge may miss it
constexpr long kCoreSeenFrom = 3;       // pclk edge after rst_n falls that shows the core in reset
constexpr long kCoreSeenUntil = 4;      // pclk edge after rst_n rises that shows it out of reset
constexpr long kApbTakeFrom = 6;        // first pclk edge after presetn rises that takes an access
constexpr long kApbQuiet = 16;          // idle pclk edges before a write cut by an APB reset
constexpr long kSnapshotRotation = 256;  // slots in which every VOQ is reported once

// registers
constexpr uint32_t kBuildId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kGrantDelay = 0x00C;
constexpr uint32_t kDramBaseLo = 0x018;
constexpr uint32_t kDramBaseHi = 0x01C;
constexpr uint32_t kDramPages = 0x020;
constexpr uint32_t kLockLoss = 0x028;
constexpr uint32_t kIrqStatus = 0x02C;
constexpr uint32_t kIrqEnable = 0x030;
constexpr uint32_t kIrqBits = 0x7;       // write error, read error, lock lost
constexpr uint32_t kVoqSel = 0x034;
constexpr uint32_t kVoqOcc = 0x038;
constexpr uint32_t kVoqCells = 0x03C;
constexpr uint32_t kVoqPages = 0x040;
constexpr uint32_t kCounterBase = 0x100;
constexpr int kCounters = 19;
const char* const kCounterNames[kCounters] = {
    "CNT_PKT_ACCEPTED",   "CNT_DROP_META",      "CNT_DROP_NOT_READY", "CNT_DROP_ADMISSION", "CNT_ABORT",
    "CNT_CELL_CLOSED",    "CNT_EARLY_CLOSE",    "CNT_CELL_ANNOUNCED", "CNT_CELL_DEPARTED",  "CNT_NULL_LATE",
    "CNT_NULL_PHANTOM",   "CNT_NULL_READ_ERR",  "CNT_GRANT_CRC",      "CNT_GRANT_SEQ",      "CNT_GRANT_MISSING",
    "CNT_LOCK_LOST",      "CNT_DRAM_WRITE_ERR", "CNT_DRAM_READ_ERR",  "CNT_CELL_WRITTEN"};
constexpr uint32_t kClassCounterBase = 0x180;   // 16 per class: packets and bytes accepted, then dropped
const char* const kClassCounterNames[4] = {"PKT_ACCEPTED", "BYTE_ACCEPTED", "PKT_DROPPED", "BYTE_DROPPED"};
constexpr int kReadySpread = 32;        // cycles either side of the model's ready cycle
enum CounterIndex {
  kAccepted = 0,
  kDropMeta = 1,
  kDropNotReady = 2,
  kDropAdmission = 3,
  kAbort = 4,
  kDeparted = 8,
  kNullLate = 9,
  kNullPhantom = 10,
  kNullReadErr = 11,
  kLockLost = 15,
  kWritten = 18
};

tb::CaseSpec background_of(const CaseSpec& spec) {
  tb::CaseSpec background;
  background.seed = spec.seed + "/background";
  background.build = spec.build;
  background.load = spec.background;
  background.burst = 1.0;
  background.class_mix = {1.0, 1.0, 1.0, 1.0};
  return background;
}

}  // namespace

// =============================================================================
// Construction
// =============================================================================

Bench::Bench(const CaseSpec& spec, VerilatedContext& context)
    : spec_(spec),
      context_(context),
      rng_(tb::seed_hash(spec.seed)),
      pages_(spec.pages > 0 ? spec.pages : kBuildPages),
      source_(spec, tb::seed_hash(spec.seed + "/packets")),
      dram_(spec, tb::seed_hash(spec.seed + "/dram"), spec.dram_base, spec.pages > 0 ? spec.pages : kBuildPages),
      checker_(kCardPort, spec.dram.write_error > 0.0 || spec.dram.read_error > 0.0 || spec.dram.rewrite_error > 0.0),
      background_spec_(background_of(spec)),
      background_(background_spec_, tb::seed_hash(spec.seed + "/background")),
      crossbar_(kGrants) {
  xbar_ = tb::XbarConfig(kGrants);
  grant_delay_ = spec.grant_delay;
  fault_rng_.seed(tb::seed_hash(spec.seed + "/faults"));

  // links of the scheduler ports, the card's from the case
  for (int p = 0; p < kPorts; ++p) {
    int grant = spec.grant_link;
    int ingress = spec.ingress_link;
    if (p != kCardPort) {
      const int rtt = 1 + static_cast<int>(rng_() % spec.rtt);
      grant = static_cast<int>(rng_() % (rtt + 1));
      ingress = rtt - grant;
    }
    grant_links_.emplace_back(grant, tb::seed_hash(spec.seed + "/grant/" + std::to_string(p)));
    ingress_links_.emplace_back(ingress, tb::seed_hash(spec.seed + "/ingress/" + std::to_string(p)));
    data_lines_.emplace_back(ingress);
    if (p != kCardPort) cards_.emplace_back(p, kGrants, static_cast<uint8_t>(rng_()));
    egress_.emplace_back(tb::PauseSpec{}, spec.xoff_threshold,
                         tb::seed_hash(spec.seed + "/egress/" + std::to_string(p)));
  }

  // DUT with both resets asserted before the first edge
  top_ = std::make_unique<Vtop>(&context_, "top");
  top_->clk = 0;
  top_->pclk = 0;
  top_->rst_n = 1;
  top_->presetn = 1;
  top_->card_port = kCardPort;
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pstrb = 0;
  top_->pprot = 0;
  top_->grant_valid = 0;
  top_->grant_word = 0;
  top_->eg_freed = 0;
  top_->eg_empty = 0xF;
  top_->eg_xoff = 0;
  drive_packet(PacketBeat{});
  drive_axi(AxiDrive{});
  top_->eval();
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
  now_ = time;
  context_.time(time);
  const bool clk_edge = next_clk_ == time;
  const bool pclk_edge = next_pclk_ == time;

  if (pclk_edge && !pclk_ && !apb_in_reset_) apb_.rising_edge(top_->pready, top_->prdata, top_->pslverr, time);
  if (clk_edge && !clk_) clk_rise();

  if (clk_edge) {
    clk_ = !clk_;
    top_->clk = clk_;
    next_clk_ += kClkHalf;
  }
  if (pclk_edge) {
    pclk_ = !pclk_;
    top_->pclk = pclk_;
    next_pclk_ += spec_.pclk_half;
    if (pclk_) ++pclk_rises_;
  }
  top_->eval();

  // inputs change on falling edges
  const bool clk_fell = clk_edge && !clk_;
  const bool pclk_fell = pclk_edge && !pclk_;
  if (clk_fell) clk_fall();
  if (pclk_fell) {
    if (apb_release_pending_) {
      apb_release_pending_ = false;
      apb_in_reset_ = false;
      top_->presetn = 1;
    }
    const tb::ApbPins& pins = apb_.pins();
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
    fail("assert", "RTL assertion failed in cycle " + std::to_string(cycle_));
  }
}

void Bench::run_slots(long slots) {
  const long until = grid_slot_ + slots;
  while (grid_slot_ < until && !stop_) advance();
}

// A reset changed now. The pclk edges after it are counted from 1, and a
// change just before an edge may be seen one edge later.
Bench::ResetEdge Bench::reset_edge() const {
  const uint64_t next_rise = pclk_ ? next_pclk_ + spec_.pclk_half : next_pclk_;
  return {pclk_rises_, next_rise - now_ < kPclkSetup};
}

void Bench::wait_edges_after(const ResetEdge& change, long edges) {
  while (edges_after(change) < edges && !stop_) advance();
}

void Bench::reset_both() {
  for (int k = 0; k < 80; ++k) advance();
  apb_release_pending_ = true;
  while (apb_in_reset_) advance();
  for (int k = 0; k < 10; ++k) advance();
  release_pending_ = true;
  while (core_in_reset_) advance();
}

// The free list walk ends with STATUS.ready, and the packet source waits
// for it.
void Bench::wait_ready() {
  const long ready_by = grid_slot_ + kReadyLimit;
  while (!stop_ && grid_slot_ < ready_by && !(reg_read(kStatus) & 1)) run_slots(spec_.walk_reads ? 1 : 4);
  if (grid_slot_ >= ready_by) fail("ready", "STATUS.ready not set after " + std::to_string(kReadyLimit) + " slots");
  card_ready_ = true;
}

// A core reset alone during traffic. The card loses every cell and count, so
// the testbench forgets the card's state and its packets in flight, and the
// scheduler brings the card's link up again after the new marker.
void Bench::reset_core() {
  figure("core reset at slot", std::to_string(grid_slot_));

  // access waiting for the core, with rst_n asserted one clk edge into its
  // access phase
  const std::vector<ResetAccess>& accesses = spec_.core_reset_accesses;
  if (!accesses.empty()) {
    apb_.start(accesses[0].write, accesses[0].address, accesses[0].data);
    while (!(top_->psel && top_->penable) && !stop_) advance();
    for (const long until = cycle_ + 1; cycle_ < until && !stop_;) advance();
  }
  top_->rst_n = 0;
  top_->eval();
  const ResetEdge fall = reset_edge();
  core_in_reset_ = true;
  card_ready_ = false;
  cycle_ = -1;
  slot_ = -1;
  source_.abandon();
  dram_.reset();
  packets_lost_ += source_.packets_started() - packets_base_ - checker_.packets_delivered();
  packets_base_ = source_.packets_started();
  write_errors_base_ = dram_.write_errors();
  read_errors_base_ = dram_.read_errors();
  writes_good_base_ = dram_.writes_good();
  irq_base_ = IrqBase{dram_.write_errors(), dram_.read_errors(), 0, 0};
  class_taken_.fill(ClassTally{});
  if (spec_.core_reset_delay > 0) grant_delay_ = spec_.core_reset_delay;
  checker_ = CellChecker(kCardPort, checker_.errors_expected());
  records_.clear();
  occupancy_.fill(0);
  expect_seq_.fill(0);
  grants_in_.clear();
  lock_ = Lock{};
  card_enabled_ = false;
  ing_valid_ = false;
  beat_valid_.fill(false);
  card_dispatched_.clear();
  last_silent_slot_ = -1;
  drops_seen_ = -1;
  stats_.nulls = 0;
  stats_.phantom = 0;
  stats_.discarded = 0;
  stats_.lock_losses = 0;
#ifdef LPS_ITM_MODEL
  model_report();
  candidates_.clear();
  model_log_.clear();
  model_logging_ = true;
  select_at_ = -1;
  model_ids_.clear();
  model_packets_ = 0;
#endif

  const long held_from = grid_slot_;
  if (!accesses.empty()) core_reset_accesses(fall);
  run_slots(held_from + kCoreResetSlots - grid_slot_);
  release_pending_ = true;
  while (core_in_reset_) advance();
  if (!accesses.empty()) core_release_accesses();
  configure();
  wait_ready();

  // a refused write must not reach the core later
  for (const ResetAccess& access : accesses) reg_read(access.address);
}

// The APB side shows the core in reset from the third pclk edge after rst_n
// falls. The access waiting then ends with pslverr on the fourth edge, unless
// the core answered it before, and every later one ends with pslverr and no
// wait state.
void Bench::core_reset_accesses(const ResetEdge& fall) {
  const uint64_t period = 2 * spec_.pclk_half;
  const std::vector<ResetAccess>& accesses = spec_.core_reset_accesses;
  const long cut_edge = kCoreSeenFrom + 1;
  long wait_max = 0;
  for (size_t k = 0; k < accesses.size() && !stop_; ++k) {
    const ResetAccess& access = accesses[k];
    if (k > 0) apb_.start(access.write, access.address, access.data);
    while (!apb_.result().done && !stop_) advance();
    const tb::ApbResult result = apb_.result();
    const long edge = edges_after(fall);
    const std::string what = (access.write ? "write of " + hex(access.data) + " to " : std::string("read of ")) +
                             hex(access.address) + (k == 0 ? " waiting at the core reset" : " during the core reset");
    if (result.timeout) {
      fail("apb", what + " timed out");
      continue;
    }
    if (k == 0) {
      const bool on_time = edge == cut_edge || (fall.near_edge && edge == cut_edge + 1);
      const bool answered = !result.error && edge <= cut_edge + (fall.near_edge ? 1 : 0);
      figure("access cut by the core reset", std::string(result.error ? "pslverr" : "no pslverr") + " on pclk edge " +
                                                 std::to_string(edge) + " after rst_n fell");
      if (result.error && !on_time)
        fail("apb", what + " answered pslverr on pclk edge " + std::to_string(edge) + " after rst_n fell, not " +
                        std::to_string(cut_edge));
      else if (!result.error && !answered)
        fail("apb", what + " completed without pslverr on pclk edge " + std::to_string(edge) + " after rst_n fell");
    } else {
      const long waits = static_cast<long>((result.ready_edge - result.setup_edge) / period) - 1;
      wait_max = std::max(wait_max, waits);
      if (!result.error) fail("apb", what + " completed without pslverr");
      if (waits > 0) fail("apb", what + " took " + std::to_string(waits) + " wait states");
    }
  }
  if (accesses.size() > 1)
    figure("accesses during the core reset", std::to_string(accesses.size() - 1) + ", at most " +
                                                 std::to_string(wait_max) + " wait states");
}

// The APB side shows the core out of reset from the fourth pclk edge after
// the release, so the first access has its setup phase sampled by the fifth.
// It and a read of every register the refused accesses named must give the
// reset values that the reference model holds.
void Bench::core_release_accesses() {
  wait_edges_after(core_release_, kCoreSeenUntil + (core_release_.near_edge ? 1 : 0));
  const uint32_t address = spec_.core_reset_accesses[0].address;
  apb_.start_now(false, address, 0);
  const long first = cycle_;
  while (!apb_.result().done && !stop_) advance();
  const tb::ApbResult result = apb_.result();
  if (result.error || result.timeout)
    fail("apb", "read of " + hex(address) + " in the first cycle after the core reset " +
                    (result.timeout ? "timed out" : "answered with pslverr"));
  else
    figure("first access after the core reset", "read of " + hex(address) + " gave " + hex(result.rdata));
#ifdef LPS_ITM_MODEL
  const long last = cycle_;
  const uint32_t value = result.rdata;
  if (!result.error && !result.timeout)
    model_call([=](itm::CardModel& model) {
      model.observe_register(static_cast<uint64_t>(first), static_cast<uint64_t>(last), address, value);
    });
#else
  (void)first;
#endif
  for (const ResetAccess& access : spec_.core_reset_accesses) reg_read(access.address);
}

// A core reset of the scheduler alone. Its image, links and crossbar start
// again from reset while the card keeps its cells, so the card must lock on
// the new marker and the snapshots must repair the image. Cells granted
// before the reset carry the old epoch and are dropped at the crossbar.
void Bench::reset_scheduler() {
  figure("scheduler reset at slot", std::to_string(grid_slot_));
  rtt_errors_base_ -= scheduler_->counter(kCardPort, lps::EVENT_RTT_ERR);
  ++epoch_;
  scheduler_ = std::make_unique<lps::Model>(scheduler_cfg_);
  tx_valid_.fill(false);
  tx_word_.fill(0);
  for (auto& row : xbar_)
    for (tb::XbarEntry& entry : row) entry = tb::XbarEntry{};
}

// Registers written during traffic. The testbench's own copies of
// LOCK_LOSS, IRQ_ENABLE and the interrupt events follow the write.
void Bench::traffic_write(const RegisterWrite& write) {
  const Lock lock_before = lock_;
  const long losses_before = stats_.lock_losses;
  const long received_before = grants_in_.empty() ? -1 : grants_in_.back().slot;
  const int loss_before = lock_loss_;
#ifdef LPS_ITM_MODEL
  const bool model_ready = model_on() && !model_logging_ && candidates_.size() == 1;
  const uint32_t model_losses_before = model_ready ? candidates_[0].model->counter(itm::CNT_LOCK_LOST) : 0;
#endif
  reg_write(write.address, write.data);
  if (write.address == kLockLoss) lock_loss_ = static_cast<int>(write.data & 0xFF);

  // LOCK_LOSS write during traffic
  // Either value may count a sequence error from the first cycle of the
  // access, so every switch point is replayed and the outcome the reference
  // model settled on is kept.
  if (write.address == kLockLoss && lock_loss_ != loss_before) {
    size_t access_end = 0;
    auto replay = [&](size_t switch_at, std::vector<bool>& accepted, Lock& lock, long& losses) {
      const Lock lock_now = lock_;
      const long losses_now = stats_.lock_losses;
      const int loss_now = lock_loss_;
      lock_ = lock_before;
      stats_.lock_losses = losses_before;
      accepted.clear();
      size_t index = 0;
      for (const GrantIn& entry : grants_in_) {
        if (entry.slot <= received_before) continue;
        lock_loss_ = index < switch_at ? loss_before : loss_now;
        accepted.push_back(receive(entry.slot, entry.valid, entry.word));
        ++index;
      }
      lock = lock_;
      losses = stats_.lock_losses;
      lock_ = lock_now;
      stats_.lock_losses = losses_now;
      lock_loss_ = loss_now;
    };
    for (const GrantIn& entry : grants_in_) access_end += entry.slot > received_before;

    std::vector<bool> first_accepted;
    Lock first_lock;
    long first_losses = 0;
    replay(0, first_accepted, first_lock, first_losses);
    bool ambiguous = false;
    for (size_t switch_at = 1; switch_at <= access_end; ++switch_at) {
      std::vector<bool> accepted;
      Lock lock;
      long losses = 0;
      replay(switch_at, accepted, lock, losses);
      ambiguous |= accepted != first_accepted || lock.locked != first_lock.locked || losses != first_losses;
    }

#ifdef LPS_ITM_MODEL
    if (ambiguous && model_ready) {
      itm::CardModel& model = *candidates_[0].model;
      const uint64_t settled = static_cast<uint64_t>(grants_in_.back().slot + 3) * kPhases;
      for (int k = 0; k < 8 && !stop_ && (model.processed_cycle() < settled || model.branches() > 1); ++k)
        run_slots(1);
      const long model_losses = static_cast<long>(model.counter(itm::CNT_LOCK_LOST) - model_losses_before);
      for (size_t switch_at = 0; switch_at <= access_end; ++switch_at) {
        std::vector<bool> accepted;
        Lock lock;
        long losses = 0;
        replay(switch_at, accepted, lock, losses);
        if (lock.locked != model.locked() || losses - losses_before != model_losses) continue;
        size_t index = 0;
        for (GrantIn& entry : grants_in_)
          if (entry.slot > received_before) entry.accepted = accepted[index++];
        lock_ = lock;
        stats_.lock_losses = losses;
        break;
      }
    }
#endif
    (void)ambiguous;
  }
  if (write.address == kIrqEnable) irq_enable_ = write.data & kIrqBits;
  if (write.address == kIrqStatus) {
    if (write.data & 1) irq_base_.write_errors = dram_.write_errors();
    if (write.data & 2) {
      irq_base_.read_errors = dram_.read_errors();
      irq_base_.discarded = stats_.discarded;
    }
    if (write.data & 4) irq_base_.lock_losses = stats_.lock_losses;
  }
}

// An APB reset alone during traffic: pready and irq low while presetn is
// low, and an access in the first cycle after it completes normally. The
// port takes that access no earlier than the sixth pclk edge after the
// release, so pready is sampled high on the seventh at the earliest.
void Bench::reset_apb() {
  figure("APB reset at slot", std::to_string(grid_slot_));

  // write waiting for the core
  const RegisterWrite& write = spec_.apb_reset_access;
  const long write_first = cycle_;
  long write_end = -1;
  bool write_done = false;
  if (spec_.apb_reset_write) {
#ifdef LPS_ITM_MODEL
    if (spec_.apb_reset_late)
      model_call([=](itm::CardModel& model) {
        model.observe_write_start(static_cast<uint64_t>(write_first), write.address, write.data);
      });
#endif
    wait_edges_after({pclk_rises_, false}, kApbQuiet);
    apb_.start(true, write.address, write.data);
    while (!(top_->psel && top_->penable) && !stop_) advance();
    if (spec_.apb_reset_late) {
      const long rises = pclk_rises_;
      while ((pclk_rises_ == rises || pclk_) && !stop_) advance();
    }
    write_done = apb_.result().done;
    write_end = cycle_;
  } else {
    while (pclk_) advance();
  }

  top_->presetn = 0;
  top_->eval();
  apb_in_reset_ = true;
  apb_.reset();
  bool pready_seen = false;
  bool irq_seen = false;
  for (int k = 0; k < 200; ++k) {
    advance();
    pready_seen |= top_->pready;
    irq_seen |= top_->irq;
  }
  if (pready_seen) fail("apb", "pready high while presetn is low");
  if (irq_seen) fail("irq", "irq high while presetn is low");

  // the setup phase goes on the pins with the release
  apb_.start_now(false, kStatus, 0);
  apb_release_pending_ = true;
  while (apb_in_reset_) advance();
  const ResetEdge release{pclk_rises_, false};
  const long first = cycle_;
  do advance();
  while (!apb_.result().done && !stop_);
  const tb::ApbResult result = apb_.result();
  const long edge = edges_after(release);
  if (result.error || result.timeout) fail("apb", "STATUS read in the first cycle after the APB reset failed");
  figure("first access after the APB reset", "pready on pclk edge " + std::to_string(edge) + " after the release");
  if (edge <= kApbTakeFrom)
    fail("apb", "STATUS read in the first cycle after the APB reset completed on pclk edge " + std::to_string(edge) +
                    " after the release");
  const long last = cycle_;
#ifdef LPS_ITM_MODEL
  const uint32_t value = result.rdata;
  if (!result.error && !result.timeout)
    model_call([=](itm::CardModel& model) {
      model.observe_register(static_cast<uint64_t>(first), static_cast<uint64_t>(last), kStatus, value);
    });
#else
  (void)first;
#endif
  if (!spec_.apb_reset_write) return;

  // A write taken on the last pclk edge before presetn fell is dropped, and
  // one taken earlier is carried out before the port takes the next access.
  const bool carried = spec_.apb_reset_late;
  figure("write cut by the APB reset", std::string(write_done ? "completed before presetn fell" :
                                                    carried   ? "taken before the last edge, carried out" :
                                                                "taken on the last edge, dropped"));
  if (!model_on()) fail("model", "the write cut by the APB reset is judged by the reference model only");
#ifdef LPS_ITM_MODEL
  const long write_last = write_done ? write_end : last;
  if (carried || write_done)
    model_call([=](itm::CardModel& model) {
      model.observe_write(static_cast<uint64_t>(write_first), static_cast<uint64_t>(write_last), write.address,
                          write.data);
    });
#else
  (void)last;
  (void)write_first;
  (void)write_end;
#endif
  if ((carried || write_done) && write.address == kIrqEnable) irq_enable_ = write.data & kIrqBits;
  reg_read(write.address);
}

tb::ApbResult Bench::transfer(bool write, uint32_t address, uint32_t data) {
  apb_.start(write, address, data);
  do advance();
  while (!apb_.result().done);
  if (apb_.result().timeout) fail("apb", "access to " + hex(address) + " timed out");
  return apb_.result();
}

uint32_t Bench::reg_read(uint32_t address, bool to_model) {
  const long first = cycle_;
  const tb::ApbResult result = transfer(false, address, 0);
  const long last = cycle_;
  if (result.error) fail("apb", "read of " + hex(address) + " answered with pslverr");
#ifdef LPS_ITM_MODEL
  if (to_model && first >= 0) {
    const uint32_t value = result.rdata;
    model_call([=](itm::CardModel& model) {
      model.observe_register(static_cast<uint64_t>(first), static_cast<uint64_t>(last), address, value);
    });
  }
#else
  (void)first;
  (void)last;
  (void)to_model;
#endif
  return result.rdata;
}

void Bench::reg_write(uint32_t address, uint32_t data) {
  const tb::ApbResult result = model_write(address, data);
  if (result.error) fail("apb", "write of " + hex(data) + " to " + hex(address) + " answered with pslverr");
}

// A write access with its start and end given to the reference model, so
// that events during the access may see either value.
tb::ApbResult Bench::model_write(uint32_t address, uint32_t data) {
  const long first = cycle_;
#ifdef LPS_ITM_MODEL
  if (first >= 0)
    model_call([=](itm::CardModel& model) { model.observe_write_start(static_cast<uint64_t>(first), address, data); });
#endif
  const tb::ApbResult result = transfer(true, address, data);
  const long last = cycle_;
#ifdef LPS_ITM_MODEL
  const bool refused = result.error;
  if (first >= 0 && !result.timeout)
    model_call([=](itm::CardModel& model) {
      if (refused)
        model.observe_write_refused(static_cast<uint64_t>(first), static_cast<uint64_t>(last), address, data);
      else
        model.observe_write(static_cast<uint64_t>(first), static_cast<uint64_t>(last), address, data);
    });
#else
  (void)first;
  (void)last;
#endif
  return result;
}

void Bench::configure() {
  // core out of reset on the APB side
  wait_edges_after(core_release_, kCoreSeenUntil + (core_release_.near_edge ? 1 : 0));

  reg_write(kGrantDelay, static_cast<uint32_t>(grant_delay_));
  reg_write(kDramBaseLo, static_cast<uint32_t>(spec_.dram_base) & 0xFFFFF000u);
  reg_write(kDramBaseHi, static_cast<uint32_t>(spec_.dram_base >> 32) & 0xFF);
  reg_write(kDramPages, static_cast<uint32_t>(pages_));
  for (const RegisterWrite& write : spec_.writes) {
    reg_write(write.address, write.data);
    if (write.address == kLockLoss) lock_loss_ = static_cast<int>(write.data & 0xFF);
    if (write.address == kIrqEnable) irq_enable_ = write.data & kIrqBits;
  }

  const uint32_t build_id = reg_read(kBuildId, false) & 0xFFFF;
  const uint32_t build_expected = (0x40u + kGrants) << 8 | (kOutputs / 10) << 4 | kOutputs % 10;
  if (build_id != build_expected)
    fail("registers", "BUILD_ID bits 15:0 " + hex(build_id) + ", expected " + hex(build_expected));

  // packets may be offered from the enable on, into the free list walk
  if (spec_.early_packets > 0) early_until_ = source_.packets_started() + spec_.early_packets;
  enable_first_cycle_ = cycle_;
  reg_write(kCtrl, 1);
  enable_last_cycle_ = cycle_;
  card_enabled_ = true;

  // writes refused while enabled leave the register as it was, and an
  // unmapped address refuses reads as well
  for (const RegisterWrite& write : spec_.refused) {
    const tb::ApbResult before = transfer(false, write.address, 0);
    const tb::ApbResult result = model_write(write.address, write.data);
    const tb::ApbResult after = transfer(false, write.address, 0);
    if (!result.error) fail("registers", "write of " + hex(write.data) + " to " + hex(write.address) + " not refused");
    if (before.error != after.error || before.rdata != after.rdata)
      fail("registers", "refused write of " + hex(write.data) + " to " + hex(write.address) + " changed it from " +
                            hex(before.rdata) + " to " + hex(after.rdata));
  }
#ifdef LPS_ITM_MODEL
  if (model_on()) model_candidates(enable_first_cycle_ / kPhases, enable_last_cycle_ / kPhases + 1);
#endif
}

// =============================================================================
// Cycle work
// =============================================================================

// Everything the card drives and takes is sampled before the rising edge
// that ends the cycle, so a handshake is seen in the cycle it happens.
void Bench::clk_rise() {
  if (core_in_reset_) {
    if (top_->pkt_ready || top_->ing_valid || top_->cell_valid)
      dram_.reset_errors().push_back("pkt_ready, ing_valid or cell_valid high during core reset");
    AxiSample sample;
    sample_axi(sample);
    dram_.edge(sample, axi_, cycle_, true);
    reset_pins();
    return;
  }

  const int phase = static_cast<int>(cycle_ % kPhases);
  if (static_cast<bool>(top_->slot_start) != (phase == 0))
    fail("timing", "slot_start " + std::to_string(top_->slot_start) + " in phase " + std::to_string(phase) +
                       " of slot " + std::to_string(slot_));
  if (phase == 0) {
    ing_valid_ = top_->ing_valid;
    ing_word_ = top_->ing_word;
  } else if (top_->ing_valid) {
    fail("timing", "ing_valid high in phase " + std::to_string(phase) + " of slot " + std::to_string(slot_));
  }
  capture_cell_beat(phase);

  // packet input
  const bool valid = beat_.valid;
  const bool ready = top_->pkt_ready;
  measure_cycle(valid, ready);
  if (valid && ready) {
    if (beat_.sop) {
      stats_.last_start = cycle_;
      ClassTally& tally = class_taken_[beat_.tclass & 3];
      ++tally.packets;
      tally.bytes += static_cast<uint32_t>(beat_.length);
    }
    ++stats_.progress;
    source_.taken(cycle_, slot_);
  }

  // DRAM port
  AxiSample sample;
  sample_axi(sample);
  dram_.edge(sample, axi_, cycle_, false);
  reset_pins();
  handle_axi_events();
}

// Pins at the reset boundary are checked by the cases that ask for it, so
// that one finding there does not hide the rest of every case.
void Bench::reset_pins() {
  for (const std::string& text : dram_.reset_errors())
    if (reset_reported_.insert(text).second) {
      if (spec_.reset_pins) fail("reset", text);
      else std::printf("  note: %s (checked by the reset pin cases)\n", text.c_str());
    }
  dram_.reset_errors().clear();
}

void Bench::clk_fall() {
  if (grid_started_) ++grid_cycle_;

  // A core reset is released in phase 0 of the slot grid, so that the card's
  // slots stay in step with the scheduler's.
  if (release_pending_ && (!grid_started_ || grid_cycle_ % kPhases == 0)) {
    release_pending_ = false;
    top_->rst_n = 1;
    core_in_reset_ = false;
    core_release_ = reset_edge();
    cycle_ = -1;
    slot_ = -1;
    if (!grid_started_) {
      grid_started_ = true;
      grid_cycle_ = 0;
      lps::ModelConfig cfg;
      cfg.ports = kPorts;
      cfg.engines = kGrants;
      cfg.enable = true;
      cfg.rtt_max = spec_.rtt;
      cfg.port_enable.assign(kPorts, true);
      cfg.force_down.assign(kPorts, false);
      cfg.quantum.assign(kPorts, {1, 1, 1, 1});
      scheduler_cfg_ = cfg;
      scheduler_ = std::make_unique<lps::Model>(cfg);
    }
    card_base_slot_ = grid_cycle_ / kPhases;
  }
  if (!grid_started_) return;

  if (!core_in_reset_) ++cycle_;
  if (grid_cycle_ % kPhases == 0) {
    ++grid_slot_;
    if (!core_in_reset_) ++slot_;
    slot_work();
  }
  if (core_in_reset_) {
    drive_packet(PacketBeat{});
    axi_ = AxiDrive{};
    drive_axi(axi_);
    return;
  }

  const bool early = source_.packets_started() < early_until_;
  const bool generating =
      (generating_ && (card_ready_ || early) && grid_slot_ >= traffic_start_ && grid_slot_ < traffic_end_) ||
      (early && !generating_);
  beat_ = source_.offer(cycle_, generating);
  drive_packet(beat_);
  axi_ = dram_.drive(cycle_);
  drive_axi(axi_);
}

void Bench::drive_packet(const PacketBeat& beat) {
  top_->pkt_valid = beat.valid;
  top_->pkt_sop = beat.sop;
  top_->pkt_eop = beat.eop;
  top_->pkt_empty = static_cast<uint8_t>(beat.empty);
  top_->pkt_err = beat.err;
  top_->pkt_out_port = static_cast<uint8_t>(beat.out_port);
  top_->pkt_class = static_cast<uint8_t>(beat.tclass);
  top_->pkt_length = static_cast<uint16_t>(beat.length);
  for (int w = 0; w < kBeatBytes / 4; ++w)
    top_->pkt_data[w] = static_cast<uint32_t>(beat.data[4 * w]) | static_cast<uint32_t>(beat.data[4 * w + 1]) << 8 |
                        static_cast<uint32_t>(beat.data[4 * w + 2]) << 16 |
                        static_cast<uint32_t>(beat.data[4 * w + 3]) << 24;
}

void Bench::sample_axi(AxiSample& s) const {
  s.awvalid = top_->awvalid;
  s.aw = {top_->awid, top_->awaddr, top_->awlen, top_->awsize, top_->awburst,
          top_->awlock, top_->awcache, top_->awprot, top_->awqos};
  s.wvalid = top_->wvalid;
  if (s.wvalid) {
    for (int k = 0; k < kAxiBytes; ++k) {
      s.wdata[k] = static_cast<uint8_t>(top_->wdata[k / 4] >> (8 * (k % 4)));
      s.wstrb[k] = (top_->wstrb[k / 32] >> (k % 32)) & 1;
    }
  }
  s.wlast = top_->wlast;
  s.bready = top_->bready;
  s.arvalid = top_->arvalid;
  s.ar = {top_->arid, top_->araddr, top_->arlen, top_->arsize, top_->arburst,
          top_->arlock, top_->arcache, top_->arprot, top_->arqos};
  s.rready = top_->rready;
}

void Bench::drive_axi(const AxiDrive& d) {
  top_->awready = d.awready;
  top_->wready = d.wready;
  top_->bvalid = d.bvalid;
  top_->bid = static_cast<uint8_t>(d.bid);
  top_->bresp = static_cast<uint8_t>(d.bresp);
  top_->arready = d.arready;
  top_->rvalid = d.rvalid;
  top_->rid = static_cast<uint8_t>(d.rid);
  top_->rresp = static_cast<uint8_t>(d.rresp);
  top_->rlast = d.rlast;
  for (int w = 0; w < 32; ++w)
    top_->rdata[w] = static_cast<uint32_t>(d.rdata[4 * w]) | static_cast<uint32_t>(d.rdata[4 * w + 1]) << 8 |
                     static_cast<uint32_t>(d.rdata[4 * w + 2]) << 16 | static_cast<uint32_t>(d.rdata[4 * w + 3]) << 24;
}

void Bench::capture_cell_beat(int phase) {
  beat_valid_[phase] = top_->cell_valid;
  beat_first_[phase] = top_->cell_first;
  if (!top_->cell_valid) return;
  uint8_t* bytes = cells_[phase / 4].data() + (phase % 4) * kBeatBytes;
  for (int k = 0; k < kBeatBytes; ++k) bytes[k] = static_cast<uint8_t>(top_->cell_data[k / 4] >> (8 * (k % 4)));
}

void Bench::measure_cycle(bool valid, bool ready) {
  if (!valid || ready) return;
  ++stats_.held;
  // the card may hold a start beat for two cycles after the one before it
  const bool start_hold = cycle_ - stats_.last_start <= 2;
  const long pending = dram_.writes_outstanding() + (top_->awvalid ? 1 : 0);
  if (!start_hold && pending < kWriteCells && stats_.held_with_room++ == 0) stats_.first_held_with_room = cycle_;

}

void Bench::handle_axi_events() {
  for (const std::string& text : dram_.errors()) fail("axi", text);
  dram_.errors().clear();

  for (const WriteBurst& burst : dram_.bursts()) {
    ++stats_.progress;
    if (grid_slot_ >= stats_.window_first && grid_slot_ < stats_.window_last) ++stats_.written_in_window;
#ifdef LPS_ITM_MODEL
    model_call([burst](itm::CardModel& model) {
      model.write(static_cast<uint64_t>(burst.cycle), burst.addr, burst.cell.data());
    });
#endif
  }
  dram_.bursts().clear();

  for (const WriteDone& done : dram_.writes_done()) {
    checker_.written(done.cell, done.error);
    const Header header = parse_header(done.cell.data());
    records_.push_back({header.voq(), done.cycle, records_.empty()});
#ifdef LPS_ITM_MODEL
    model_call([done](itm::CardModel& model) { model.write_response(static_cast<uint64_t>(done.cycle), done.error); });
#endif
  }
  dram_.writes_done().clear();

  for (const ReadIssue& issue : dram_.reads_issued()) {
    ++stats_.progress;
#ifdef LPS_ITM_MODEL
    model_call([issue](itm::CardModel& model) { model.read_issue(static_cast<uint64_t>(issue.cycle), issue.addr); });
#else
    (void)issue;
#endif
  }
  dram_.reads_issued().clear();

  for (const ReadDone& done : dram_.reads_done()) {
#ifdef LPS_ITM_MODEL
    model_call([done](itm::CardModel& model) {
      model.read_landed(static_cast<uint64_t>(done.cycle), done.error, done.cell.data());
    });
#else
    (void)done;
#endif
  }
  dram_.reads_done().clear();

  for (const Packet& packet : source_.ended()) {
    checker_.packet(packet);
#ifdef LPS_ITM_MODEL
    itm::Packet observed;
    observed.start_cycle = static_cast<uint64_t>(packet.start_cycle);
    observed.end_cycle = static_cast<uint64_t>(packet.end_cycle);
    observed.out_port = packet.out_port;
    observed.tclass = packet.tclass;
    observed.length = packet.length;
    observed.err = packet.err;
    observed.bytes.resize(static_cast<size_t>(packet.delivered));
    for (int k = 0; k < packet.delivered; ++k) observed.bytes[k] = packet_byte(packet.id, k);
    model_ids_[packet.id] = model_packets_++;
    model_call([observed](itm::CardModel& model) { model.packet(observed); });
#endif
  }
  source_.ended().clear();
}

// =============================================================================
// Slot work
// =============================================================================

// Runs on the falling edge of phase 0. The card's outputs of the slot before
// are complete, and the grant word of this slot is driven now.
void Bench::slot_work() {
  if (grid_slot_ > 0) {
    if (card_slots_ > 0 && !core_in_reset_) card_outputs(slot_ - 1);
    scheduler_slot(grid_slot_ - 1);
    track_progress(grid_slot_ - 1);
  }
  card_slots_ = core_in_reset_ ? 0 : card_slots_ + 1;
  if (core_in_reset_) return;

  // grant word and egress status of this slot
  top_->grant_valid = grant_valid_next_;
  top_->grant_word = grant_word_next_;
  grants_in_.push_back({slot_, grant_valid_next_, grant_word_next_, receive(slot_, grant_valid_next_, grant_word_next_),
                        grant_scheduled_next_, grant_epoch_next_});
  while (grants_in_.size() > 64) grants_in_.pop_front();

  const tb::EgressReport report = egress_[kCardPort].report();
  uint32_t freed = 0;
  unsigned empty = 0;
  std::array<int, 4> freed_classes{};
  for (int c = 0; c < kClasses; ++c) {
    freed_classes[c] = report.freed[c] & 0xFF;
    freed |= static_cast<uint32_t>(freed_classes[c]) << (8 * c);
    empty |= (report.empty[c] ? 1u : 0u) << c;
  }
  top_->eg_freed = freed;
  top_->eg_empty = empty;
  top_->eg_xoff = report.xoff;

#ifdef LPS_ITM_MODEL
  const long slot = slot_;
  const bool valid = grant_valid_next_;
  const uint64_t word = grant_word_next_;
  const bool xoff = report.xoff;
  model_call([=](itm::CardModel& model) {
    model.grant(static_cast<uint64_t>(slot), valid, word);
    model.egress(static_cast<uint64_t>(slot), freed_classes, empty, xoff);
    if (slot > 0) model.advance(static_cast<uint64_t>(slot * kPhases - 1));
  });
  model_select(slot_);
  model_report();
  count_full_slot();
#endif
}

// Receipt checks and lock of the card, from the words driven to it. A word
// in the slots of the CTRL write is taken as not received.
bool Bench::receive(long slot, bool valid, uint64_t word) {
  lock_.count = lock_.ever_locked ? (lock_.count + 1) & 0xFF : static_cast<int>(slot & 0xFF);
  if (!card_enabled_ || slot * kPhases <= enable_last_cycle_ || !valid) return false;
  if (slot <= lock_.withhold_until) return false;
  if (!tb::crc_ok(word)) return false;
  const tb::GrantWord fields = tb::decode_grant(word);
  if (fields.marker) {
    lock_.locked = true;
    lock_.ever_locked = true;
    lock_.count = fields.seq;
    lock_.errors = 0;
    return true;
  }
  // an unlocked card takes no grants but a marker's
  if (!lock_.locked) return false;
  if (fields.seq == lock_.count) {
    lock_.errors = 0;
    return true;
  }
  if (++lock_.errors >= lock_loss_) {
    lock_.locked = false;
    lock_.errors = 0;
    lock_.withhold_until = slot + 256;
    ++stats_.lock_losses;
  }
  return false;
}

// Cells and the ingress word of one card slot, checked against the grants
// the card received, the DRAM writes and the packets taken.
void Bench::card_outputs(long slot) {
#ifdef LPS_ITM_MODEL
  {
    const bool valid = ing_valid_;
    const uint64_t word = ing_word_;
    std::array<bool, 2> present{};
    for (int sub = 0; sub < 2; ++sub) present[sub] = beat_valid_[4 * sub] && beat_first_[4 * sub];
    const std::array<CellBytes, 2> cells = cells_;
    model_call([=](itm::CardModel& model) {
      model.observe_ingress(static_cast<uint64_t>(slot), valid, word);
      for (int sub = 0; sub < kGrants; ++sub)
        model.observe_cell(static_cast<uint64_t>(slot), sub, present[sub], cells[sub].data());
    });
  }
#endif

  // grant word received D slots before
  const long received = slot - grant_delay_;
  tb::GrantWord grant_word;
  tb::GrantWord scheduled_word;
  unsigned epoch = epoch_;
  bool accepted = false;
  for (const GrantIn& entry : grants_in_)
    if (entry.slot == received && entry.accepted) {
      grant_word = tb::decode_grant(entry.word);
      scheduled_word = tb::decode_grant(entry.scheduled);
      epoch = entry.epoch;
      accepted = true;
    }
  if (accepted && kGrants == 2 && grant_word.grant[0].valid && grant_word.grant[1].valid &&
      grant_word.grant[0].out_port == grant_word.grant[1].out_port &&
      grant_word.grant[0].tclass == grant_word.grant[1].tclass)
    ++stats_.double_grants;

  std::vector<tb::Cell> dispatched;
  std::array<int, kVoqs> departed{};
  for (int sub = 0; sub < 2; ++sub) {
    int valid_beats = 0;
    for (int k = 0; k < 4; ++k) valid_beats += beat_valid_[4 * sub + k];
    const bool present = valid_beats > 0;
    if (present && (valid_beats != 4 || !beat_first_[4 * sub] || beat_first_[4 * sub + 1] ||
                    beat_first_[4 * sub + 2] || beat_first_[4 * sub + 3]))
      fail("cells", "slot " + std::to_string(slot) + " sub-slot " + std::to_string(sub) +
                        " cell_valid or cell_first out of step with the four beats");
    if (sub >= kGrants) {
      if (present) fail("cells", "slot " + std::to_string(slot) + " cell in sub-slot B of a one-grant build");
      continue;
    }

    const tb::Grant& grant = grant_word.grant[sub];
    const bool expected = accepted && grant.valid;
    if (!present) {
      if (expected)
        fail("cells", "slot " + std::to_string(slot) + " sub-slot " + std::to_string(sub) +
                          " no cell for the grant to output " + std::to_string(grant.out_port) + " class " +
                          std::to_string(grant.tclass));
      continue;
    }
    if (!expected && received * kPhases > enable_last_cycle_ + kPhases) {
      fail("cells", "slot " + std::to_string(slot) + " sub-slot " + std::to_string(sub) + " cell without a grant");
      continue;
    }

    const int voq = grant.out_port * kClasses + grant.tclass;
    const bool data = checker_.cell(slot, sub, voq, cells_[sub]);

    ++stats_.progress;
    const long grid = slot + card_base_slot_;
    const bool in_window = grid >= stats_.window_first && grid < stats_.window_last;
    if (data) {
      if (in_window) ++stats_.departed_in_window;
      if (voq < kVoqs) {
        const Header header = parse_header(cells_[sub].data());
        const int skipped = (header.seq - expect_seq_[voq] + 65536) % 65536;
        if (skipped < 32768) {
          stats_.discarded += skipped;
          departed[voq] += skipped;
        }
        expect_seq_[voq] = (header.seq + 1) % 65536;
        ++departed[voq];
      }
    } else {
      ++stats_.nulls;
      if (voq < kVoqs && occupancy_[voq] - departed[voq] <= 0) ++stats_.phantom;
    }

    // the fabric sees the grant it scheduled, also when the link changed it
    tb::Cell cell;
    cell.id = (uint64_t{1} << 40) + next_cell_id_++;
    cell.in_port = kCardPort;
    cell.out_port = scheduled_word.grant[sub].valid ? scheduled_word.grant[sub].out_port : grant.out_port;
    cell.tclass = scheduled_word.grant[sub].valid ? scheduled_word.grant[sub].tclass : grant.tclass;
    cell.null = !data;
    cell.engine = sub;
    cell.epoch = epoch;
    dispatched.push_back(cell);
  }
  int slot_cells = 0;
  for (const tb::Cell& cell : dispatched) slot_cells += cell.null ? 0 : 1;
  if (slot_cells == 2) ++stats_.two_cell_slots;
  for (int v = 0; v < kVoqs; ++v) occupancy_[v] -= departed[v];

  // ingress word
  if (!ing_valid_) last_silent_slot_ = slot;
  if (ing_valid_) {
    if (!tb::crc_ok(ing_word_)) fail("link", "slot " + std::to_string(slot) + " ingress word CRC wrong " + hex(ing_word_));
    const tb::IngressWord word = tb::decode_ingress(ing_word_);
    check_records(slot, word);
  }

  card_dispatched_ = std::move(dispatched);
}

// Records leave in write response order, at the latest in the word of the
// slot after the one whose phase 5 first saw them.
void Bench::check_records(long slot, const tb::IngressWord& word) {
  const long cutoff = (slot - 1) * kPhases + 4;   // responses up to phase 4 of the slot before
  int ready = 0;
  for (const Record& record : records_)
    if (record.cycle <= cutoff) ++ready;
  const int expected = std::min(ready, 2);
  if (word.arr_count != expected)
    fail("link", "slot " + std::to_string(slot) + " arr_count " + std::to_string(word.arr_count) + ", expected " +
                     std::to_string(expected) + " of " + std::to_string(ready) + " write responses waiting");

  for (int a = 0; a < word.arr_count && a < 2; ++a) {
    if (records_.empty()) {
      fail("link", "slot " + std::to_string(slot) + " arrival record without a write response");
      break;
    }
    const Record record = records_.front();
    records_.pop_front();
    const int voq = word.arr[a].out_port * kClasses + word.arr[a].tclass;
    if (voq != record.voq)
      fail("link", "slot " + std::to_string(slot) + " arrival of VOQ " + std::to_string(voq) + ", write response was VOQ " +
                       std::to_string(record.voq));
    if (record.voq < kVoqs) ++occupancy_[record.voq];

    const long response_slot = record.cycle / kPhases;
    const long latency = slot - response_slot;
    ++stats_.records;
    stats_.record_max = std::max(stats_.record_max, latency);
    // a withheld word takes no records
    const bool sent_since = last_silent_slot_ <= response_slot;
    if (record.queue_empty && sent_since && latency > (record.cycle % kPhases <= 4 ? 1 : 2)) ++stats_.record_late;
  }

  // snapshot after this slot's departures and before its own records
  if (!checker_.errors_expected()) {
    const int out_port = word.seq >> 2;
    const int tclass = word.seq & 3;
    int announced = 0;
    if (out_port < kOutputs) {
      announced = occupancy_[out_port * kClasses + tclass];
      for (int a = 0; a < word.arr_count && a < 2; ++a)
        if (word.arr[a].out_port == out_port && word.arr[a].tclass == tclass) --announced;
    }
    if (word.snap_count != std::min(announced, 511))
      fail("link", "slot " + std::to_string(slot) + " snap_count " + std::to_string(word.snap_count) + " for VOQ " +
                       std::to_string(word.seq) + ", announced cells " + std::to_string(announced));
  }
}

// One slot of the scheduler with the card on port 0 and testbench line cards
// on the others. The card's slot k is the scheduler's slot k, and the grant
// word delivered in it reaches the card in phase 0 of slot k + 1.
void Bench::scheduler_slot(long slot) {
  std::vector<tb::Cell> arriving;
  std::vector<bool> valid(kPorts);
  std::vector<uint64_t> words(kPorts);

  for (int p = 0; p < kPorts; ++p) {
    const tb::LinkWord sent{tx_valid_[p], tx_word_[p], tx_epoch_[p]};
    const long traffic_slot = traffic_start_ < 0 ? -1 : slot - traffic_start_;
    tb::LinkWord delivered = grant_links_[p].transfer(sent, traffic_slot);

    // grant side slip: every word from the slip on comes one slot later
    if (p == kCardPort && slip_at_ >= 0 && traffic_slot >= slip_at_) std::swap(delivered, slip_held_);

    tb::LinkWord ingress;
    std::vector<tb::Cell> dispatched;
    if (p == kCardPort) {
      grant_valid_next_ = delivered.valid;
      grant_word_next_ = delivered.valid ? fault_grant(delivered.word) : 0;
      grant_scheduled_next_ = delivered.valid ? delivered.word : 0;
      grant_epoch_next_ = delivered.epoch;
      ingress = {ing_valid_, ing_word_, 0};
      dispatched = std::move(card_dispatched_);
      card_dispatched_.clear();
    } else {
      std::vector<tb::Destination> destinations;
      if (generating_ && slot >= traffic_start_ && slot < traffic_end_) background_.generate(p, slot, destinations);
      for (const tb::Destination& destination : destinations) {
        tb::Cell cell;
        cell.id = next_cell_id_++;
        cell.in_port = p;
        cell.out_port = destination.out_port;
        cell.tclass = destination.tclass;
        cards_[p - 1].accept(cell);
      }
      const tb::GrantDelivery delivery{delivered.valid, delivered.word, delivered.epoch};
      ingress = {true, cards_[p - 1].step(delivery, egress_[p].report(), dispatched), 0};
    }
    std::vector<tb::Cell> arrived = data_lines_[p].transfer(std::move(dispatched));
    arriving.insert(arriving.end(), arrived.begin(), arrived.end());
    const tb::LinkWord sampled = ingress_links_[p].transfer(ingress, traffic_slot);
    valid[p] = sampled.valid;
    words[p] = sampled.valid ? sampled.word : 0;
  }

  // crossbar and egress
  std::vector<std::string> errors;
  crossbar_.switch_cells(slot, epoch_, xbar_, arriving, egress_, errors);
  for (const std::string& text : errors) fail("xbar", text);
  for (int o = 0; o < kPorts; ++o) {
    bool held = false;
    for (const HoldSpec& hold : spec_.holds)
      held |= traffic_start_ >= 0 && hold.output == o && slot - traffic_start_ >= hold.from &&
              slot - traffic_start_ < hold.from + hold.length;
    for (int k = 0; k < spec_.egress_drain && !held; ++k) {
      tb::Cell cell;
      egress_[o].drain(cell);
    }
  }

  // scheduler step, giving the grant words and configuration of the next slot
  try {
    scheduler_->step(valid, words);
  } catch (const std::exception& error) {
    fail("scheduler", std::string("scheduler model stopped: ") + error.what());
    return;
  }
  for (int p = 0; p < kPorts; ++p) {
    tx_valid_[p] = scheduler_->tx_valid(p);
    tx_word_[p] = tx_valid_[p] ? scheduler_->tx_word(p) : 0;
    tx_epoch_[p] = epoch_;
  }
  for (int e = 0; e < kGrants; ++e)
    for (int o = 0; o < kPorts; ++o) {
      const lps::Xbar entry = scheduler_->xbar(e, o);
      xbar_[e][o] = {entry.valid, entry.in_port};
    }

  const int card_state = scheduler_->link_state(kCardPort);
  if (links_up_ && card_state != card_link_state_) {
    if (card_link_state_ == kLinkUp) ++card_link_downs_;
    if (card_state == kLinkUp) ++card_relinks_;
    figure("card link state " + std::to_string(card_state) + " at slot", std::to_string(slot));
  }
  card_link_state_ = card_state;

  if (!links_up_) {
    bool all = true;
    for (int p = 0; p < kPorts; ++p) all &= scheduler_->link_state(p) == kLinkUp;
    links_up_ = all;
  }
}

// Grant words to the card changed on the link with a good CRC. A phantom
// moves each grant to a class without packets, of the same output so that
// the crossbar configuration still holds. An unlocked word gains grants to
// VOQs of the case while the card is not locked, and no cell may answer.
uint64_t Bench::fault_grant(uint64_t word) {
  if (phantom_rate_ == 0.0 && unlocked_rate_ == 0.0) return word;
  if (!tb::crc_ok(word)) return word;
  tb::GrantWord fields = tb::decode_grant(word);
  if (fields.marker) return word;
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  if (unlocked_rate_ > 0.0 && card_enabled_ && !lock_.locked && unit(fault_rng_) < unlocked_rate_) {
    const int first = spec_.output_first;
    const int last = std::min(spec_.output_last < 0 ? kSchedulerPorts - 1 : spec_.output_last, kSchedulerPorts - 1);
    for (int g = 0; g < kGrants; ++g) {
      int tclass = 0;
      for (int c = 0; c < kClasses; ++c)
        if (spec_.class_mix[c] > 0.0) tclass = c;
      fields.grant[g].valid = true;
      fields.grant[g].out_port = first + static_cast<int>(fault_rng_() % (last - first + 1));
      fields.grant[g].tclass = tclass;
    }
    ++unlocked_injected_;
    return tb::encode(fields);
  }

  if (phantom_rate_ > 0.0 && lock_.locked && unit(fault_rng_) < phantom_rate_) {
    bool changed = false;
    for (int g = 0; g < kGrants; ++g) {
      if (!fields.grant[g].valid) continue;
      for (int c = 0; c < kClasses; ++c)
        if (spec_.class_mix[c] == 0.0) fields.grant[g].tclass = c;
      changed = true;
    }
    if (!changed) return word;
    ++phantom_injected_;
    return tb::encode(fields);
  }
  return word;
}

// Slots in which every VOQ holds a page while the free pages are down to
// the reserve, as the reference model sees them
void Bench::count_full_slot() {
#ifdef LPS_ITM_MODEL
  if (model_logging_ || candidates_.empty() || !generating_) return;
  const itm::CardModel& model = *candidates_[0].model;
  for (int v = 0; v < kVoqs; ++v)
    if (model.voq(v).pages < 1) return;
  if (model.free_pages() <= model.settings().adm_reserve + 2) ++stats_.full_slots;
#endif
}

// A case that stops moving while work is left fails.
void Bench::track_progress(long slot) {
  if (stats_.progress != stats_.progress_seen) {
    stats_.progress_seen = stats_.progress;
    stats_.progress_slot = slot;
    return;
  }
  if (generating_ && !stop_ && !spec_.stranded && slot - stats_.progress_slot > spec_.watchdog && !drained()) {
    std::string waiting;
    if (source_.busy()) waiting += ", a packet to send";
    if (!dram_.idle()) waiting += ", DRAM accesses open";
    if (!records_.empty()) waiting += ", " + std::to_string(records_.size()) + " records to send";
    const long open = open_packets();
    if (open > 0) waiting += ", " + std::to_string(open) + " packets to deliver";
    fail("watchdog", "no progress in " + std::to_string(spec_.watchdog) + " slots up to slot " + std::to_string(slot) +
                         waiting);
    stop_ = true;
  }
}

// Every read goes to the reference model. CNT_CELL_DEPARTED is also held to
// the cells seen, which it leads by up to two slots, because a departure is
// decided in the slot before its cell leaves.
void Bench::watch_read() {
  const uint32_t address = spec_.watches[stats_.watch_reads % spec_.watches.size()];
  if (address == kVoqOcc || address == kVoqCells || address == kVoqPages)
    reg_write(kVoqSel, static_cast<uint32_t>((stats_.watch_reads / spec_.watches.size()) % kVoqs));
  const long before = checker_.data_cells();
  const long first_slot = slot_;
  const uint32_t value = reg_read(address);
  const long after = checker_.data_cells();
  ++stats_.watch_reads;
  if (address != kCounterBase + 4u * kDeparted) return;
  if (static_cast<long>(value) < before || static_cast<long>(value) > after + 2 * kGrants) {
    if (++stats_.watch_wrong <= 5)
      fail("counters", "CNT_CELL_DEPARTED read " + std::to_string(value) + " in slots " + std::to_string(first_slot) +
                           " to " + std::to_string(slot_) + ", cells seen " + std::to_string(before) + " to " +
                           std::to_string(after));
  }
}

// Dropped packets never leave the card, so a quiet card is drained when the
// drop counters account for every packet not delivered.
void Bench::read_drops() {
  long drops = 0;
  for (const int counter : {kDropMeta, kDropNotReady, kDropAdmission}) drops += reg_read(kCounterBase + 4u * counter);
  drops_seen_ = drops;
}

bool Bench::drained() const {
  if (source_.busy() || !dram_.idle() || !records_.empty()) return false;
  if (checker_.packets_delivered() + checker_.skipped_count() >= source_.packets_started() - packets_base_)
    return true;
  if (static_cast<long>(checker_.undelivered().size()) == drops_seen_) return true;
#ifdef LPS_ITM_MODEL
  // Packets lost to DRAM errors are never delivered, so the card is empty
  // when the model holds no cell and no claim.
  if (checker_.errors_expected() && !model_logging_ && !candidates_.empty()) {
    for (int v = 0; v < kVoqs; ++v) {
      const itm::VoqState voq = candidates_[0].model->voq(v);
      if (voq.claim || voq.occupancy) return false;
    }
    return true;
  }
#endif
  return open_packets() == 0;
}

// Packets not delivered that the reference model has not dropped
long Bench::open_packets() const {
  long open = 0;
  for (const Packet& packet : checker_.undelivered()) {
    bool dropped = false;
#ifdef LPS_ITM_MODEL
    if (!model_logging_ && !candidates_.empty()) {
      const itm::Verdict verdict = candidates_[0].model->verdict(model_id(packet.id));
      dropped = verdict != itm::VERDICT_ADMIT && verdict != itm::VERDICT_PENDING;
    }
#endif
    open += dropped ? 0 : 1;
  }
  return open;
}

// =============================================================================
// Card reference model
// =============================================================================

#ifdef LPS_ITM_MODEL
// Packet ids of the reference model count from its core reset.
int Bench::model_id(uint64_t packet_id) const {
  const auto found = model_ids_.find(packet_id);
  return found == model_ids_.end() ? -1 : found->second;
}
#endif

bool Bench::model_on() const {
#ifdef LPS_ITM_MODEL
  return spec_.model;
#else
  return false;
#endif
}

#ifdef LPS_ITM_MODEL
itm::Settings Bench::model_settings() const {
  itm::Settings settings = kGrants == 1 ? itm::iq8_settings() : itm::cioq8_settings();
  if (kOutputs != 8) {
    settings.outputs = kOutputs;
    settings.pages = kBuildPages;
    settings.head_cells = kHeadCells;
    settings.record_depth = 128;
  }
  settings.card_port = kCardPort;
  settings.write_cells = kWriteCells;
  settings.grant_delay = grant_delay_;
  settings.dram_base = spec_.dram_base;
  settings.dram_pages = pages_;
  for (const RegisterWrite& write : spec_.writes) {
    const uint32_t data = write.data;
    switch (write.address) {
      case 0x010: settings.flush_timeout = data & 0xFFFF; break;
      case 0x024: settings.adm_reserve = data & 0x7FFF; break;
      case 0x028: settings.lock_loss = data & 0xFF; break;
      case 0x050:
      case 0x054:
      case 0x058:
      case 0x05C: {
        const int tclass = static_cast<int>((write.address - 0x050) / 4);
        settings.cap[tclass] = data & 0x7FFFF;
        settings.alpha[tclass] = (data >> 24) & 0xF;
        break;
      }
      default: break;
    }
  }
  return settings;
}

// Calls are logged until the enable slot is chosen, so that every candidate
// sees the whole run from reset.
void Bench::model_call(const ModelCall& call) {
  if (!model_on()) return;
  if (model_logging_) model_log_.push_back(call);
  for (Candidate& candidate : candidates_) call(*candidate.model);
}

// The core sees CTRL.enable in some slot of the APB write, so every slot of
// the access is tried and the run that matches the card is kept.
void Bench::model_candidates(long first_slot, long last_slot) {
  if (last_slot - first_slot >= kCandidates) {
    fail("apb", "CTRL write spans slots " + std::to_string(first_slot) + " to " + std::to_string(last_slot));
    first_slot = last_slot - kCandidates + 1;
  }
  // Packets in the free list walk need its last cycle, which the testbench
  // cannot see, so runs either side of the model's own are tried as well.
  const int spread = spec_.early_packets > 0 ? kReadySpread : 0;
  try {
    for (long slot = first_slot; slot <= last_slot; ++slot)
      for (int offset = -spread; offset <= spread; ++offset) {
        Candidate candidate{slot, std::make_unique<itm::CardModel>(model_settings())};
        candidate.model->enable(static_cast<uint64_t>(slot));
        if (spread)
          candidate.model->set_ready_cycle(static_cast<uint64_t>(
              static_cast<long>(candidate.model->ready_cycle()) + offset));
        for (const ModelCall& call : model_log_) call(*candidate.model);
        candidates_.push_back(std::move(candidate));
      }
  } catch (const std::exception& error) {
    fail("model", std::string("card model cannot be built: ") + error.what());
    candidates_.clear();
  }
  select_at_ = last_slot + grant_delay_ + kSelectSlack + (spread ? 4 * grant_delay_ : 0);
}

void Bench::model_select(long slot) {
  if (!model_logging_ || candidates_.empty() || slot < select_at_) return;
  size_t best = 0;
  for (size_t k = 1; k < candidates_.size(); ++k)
    if (candidates_[k].model->errors().size() < candidates_[best].model->errors().size()) best = k;
  Candidate chosen = std::move(candidates_[best]);
  candidates_.clear();
  candidates_.push_back(std::move(chosen));
  model_enable_slot_ = candidates_[0].enable_slot;
  model_logging_ = false;
  model_log_.clear();
  model_log_.shrink_to_fit();
  figure("card model enable slot", std::to_string(model_enable_slot_));
  if (spec_.early_packets > 0)
    figure("card model ready cycle", std::to_string(candidates_[0].model->ready_cycle()));
}

void Bench::model_report() {
  if (model_logging_ || candidates_.empty()) return;
  Candidate& candidate = candidates_[0];
  const std::vector<std::string>& errors = candidate.model->errors();
  for (; candidate.errors_seen < errors.size(); ++candidate.errors_seen)
    fail("model", errors[candidate.errors_seen]);
}
#endif

// =============================================================================
// Results
// =============================================================================

void Bench::fail(const std::string& check, const std::string& text) { verdict_.fail(check, text); }

void Bench::figure(const std::string& label, const std::string& value) { print_figure(label, value); }

void Bench::target(const std::string& name, double value, bool minimum, double limit) {
  const bool pass = minimum ? value >= limit : value <= limit;
  std::printf("  target %-10s %-12s %s %-10s %s\n", name.c_str(), fixed(value).c_str(), minimum ? ">=" : "<=",
              fixed(limit).c_str(), pass ? "pass" : "FAIL");
  if (!pass) fail("target", name + " " + fixed(value) + (minimum ? " below " : " above ") + fixed(limit));
}

// The VOQ status window after the drain, against the testbench's own
// occupancy. Every read also goes to the reference model. With every packet
// out, a VOQ keeps at most its tail page. A selection above the build's
// outputs reads zero.
void Bench::check_voq_window() {
  long pages = 0;
  const int selections = std::min(kVoqs + kClasses, 256);
  for (int v = 0; v < selections; ++v) {
    reg_write(kVoqSel, static_cast<uint32_t>(v));
    const uint32_t occupancy = reg_read(kVoqOcc) & 0x7FFFF;
    const uint32_t cells = reg_read(kVoqCells) & 0x7FFFF;
    const uint32_t held = reg_read(kVoqPages) & 0x7FFF;
    const std::string where = "VOQ " + std::to_string(v) + " after the drain: ";
    if (v >= kVoqs) {
      if (occupancy || cells || held)
        fail("registers", where + "VOQ_OCC, VOQ_CELLS or VOQ_PAGES not zero above the build's outputs");
      continue;
    }
    pages += held;
    if (!checker_.errors_expected() && static_cast<int>(occupancy) != occupancy_[v])
      fail("registers", where + "VOQ_OCC " + std::to_string(occupancy) + ", announced cells left " +
                            std::to_string(occupancy_[v]));
    if (held > 1) fail("registers", where + "VOQ_PAGES " + std::to_string(held) + " beyond its tail page");
  }
  const long free = (reg_read(kStatus, false) >> 16) & 0x7FFF;
  if (free + pages != pages_)
    fail("registers", "STATUS.free_pages " + std::to_string(free) + " and VOQ_PAGES " + std::to_string(pages) +
                          " after the drain do not add up to DRAM_PAGES " + std::to_string(pages_));
}

// The scheduler's image of the card after the drain, against the cells
// announced and not departed, with no grant left in flight
void Bench::check_image() {
  if (card_link_state_ != kLinkUp) return;
  long wrong = 0;
  for (int v = 0; v < kVoqs && v / kClasses < kSchedulerPorts; ++v) {
    const int image = scheduler_->image(kCardPort, v / kClasses, v % kClasses);
    const int inflight = scheduler_->inflight(kCardPort, v / kClasses, v % kClasses);
    if ((image != std::min(occupancy_[v], 511) || inflight != 0) && ++wrong <= 5)
      fail("image", "VOQ " + std::to_string(v) + " image " + std::to_string(image) + " with " +
                        std::to_string(inflight) + " grants in flight after the drain, announced cells left " +
                        std::to_string(occupancy_[v]));
  }
}

// IRQ_STATUS after the drain holds the events of the run, and irq follows
// it under IRQ_ENABLE until the bits are cleared.
void Bench::check_irq() {
  const bool write_errors = dram_.write_errors() > irq_base_.write_errors;
  const bool read_errors = dram_.read_errors() > irq_base_.read_errors;
  const uint32_t expected = (write_errors ? 1u : 0u) |
                            (stats_.discarded > irq_base_.discarded || read_errors ? 2u : 0u) |
                            (stats_.lock_losses > irq_base_.lock_losses ? 4u : 0u);
  const uint32_t status = reg_read(kIrqStatus) & kIrqBits;
  if (status != expected)
    fail("irq", "IRQ_STATUS " + hex(status) + " after the drain, events give " + hex(expected));
  for (int k = 0; k < 16; ++k) advance();
  if (static_cast<bool>(top_->irq) != ((status & irq_enable_) != 0))
    fail("irq", "irq " + std::to_string(top_->irq) + " with IRQ_STATUS " + hex(status) + " and IRQ_ENABLE " +
                    hex(irq_enable_));
  if (!status) return;

  reg_write(kIrqStatus, status);
  const uint32_t cleared = reg_read(kIrqStatus) & kIrqBits;
  if (cleared) fail("irq", "IRQ_STATUS " + hex(cleared) + " after writing ones to clear " + hex(status));
  for (int k = 0; k < 16; ++k) advance();
  if (top_->irq) fail("irq", "irq high after IRQ_STATUS was cleared");
}

void Bench::finish() {
  // counters, read after the drain
  std::array<uint32_t, kCounters> counters{};
  for (int k = 0; k < kCounters; ++k) counters[k] = reg_read(kCounterBase + 4u * k);
  std::array<std::array<uint32_t, 4>, kClasses> class_counters{};
  for (int c = 0; c < kClasses; ++c)
    for (int k = 0; k < 4; ++k) class_counters[c][k] = reg_read(kClassCounterBase + 16u * c + 4u * k);

#ifdef LPS_ITM_MODEL
  if (model_on() && !candidates_.empty()) {
    if (model_logging_) model_select(select_at_);
    try {
      candidates_[0].model->advance(static_cast<uint64_t>(cycle_ > 0 ? cycle_ - 1 : 0));
      candidates_[0].model->finish();
    } catch (const std::exception& error) {
      fail("model", std::string("card model stopped: ") + error.what());
    }
    model_report();
    figure("card model checks", std::to_string(candidates_[0].model->checks()));
    for (int k = 0; k < std::min(kCounters, static_cast<int>(itm::CNT_COUNT)); ++k) {
      const uint32_t expected = candidates_[0].model->counter(static_cast<itm::Counter>(k));
      if (expected != counters[k])
        figure(std::string(kCounterNames[k]) + " in the model", std::to_string(expected) + ", read " +
                                                                    std::to_string(counters[k]));
    }
    for (int c = 0; c < kClasses; ++c)
      for (int k = 0; k < 4; ++k) {
        const uint32_t expected = candidates_[0].model->class_counter(c, static_cast<itm::ClassCounter>(k));
        if (expected != class_counters[c][k])
          figure("CNT_C" + std::to_string(c) + "_" + kClassCounterNames[k] + " in the model",
                 std::to_string(expected) + ", read " + std::to_string(class_counters[c][k]));
      }
  }
#endif

  // After the drain an announced cell still counted was discarded without a
  // later cell of its VOQ to show the gap.
  if (drained())
    for (int v = 0; v < kVoqs; ++v) stats_.discarded += std::max(0, occupancy_[v]);
  check_irq();
  if (drained()) check_voq_window();

#ifdef LPS_ITM_MODEL
  // the reads above go to the model as well
  if (model_on() && !candidates_.empty()) {
    try {
      candidates_[0].model->advance(static_cast<uint64_t>(cycle_ > 0 ? cycle_ - 1 : 0));
      candidates_[0].model->finish();
    } catch (const std::exception& error) {
      fail("model", std::string("card model stopped: ") + error.what());
    }
    model_report();
  }
#endif

  // packets against the cells that left
  for (const std::string& text : checker_.errors()) fail("cells", text);
  const std::vector<Packet> missing = checker_.undelivered();
  long dropped = 0;
  const long drops = static_cast<long>(counters[kDropMeta]) + counters[kDropNotReady] + counters[kDropAdmission];
  std::array<long, kClasses> missing_packets{};
  std::array<uint32_t, kClasses> missing_bytes{};
  for (const Packet& packet : missing) {
    bool admitted = true;
#ifdef LPS_ITM_MODEL
    if (model_on() && !candidates_.empty()) {
      const itm::Verdict verdict = candidates_[0].model->verdict(model_id(packet.id));
      admitted = verdict == itm::VERDICT_ADMIT || verdict == itm::VERDICT_PENDING;
    }
#endif
    if (!admitted || !model_on()) {
      ++missing_packets[packet.tclass];
      missing_bytes[packet.tclass] += static_cast<uint32_t>(packet.length & 0x3FFF);
    }
    if (admitted && !checker_.errors_expected() && !spec_.stranded) {
      if (++dropped <= 5)
        fail("packets", "packet " + std::to_string(packet.id) + " to VOQ " + std::to_string(packet.voq()) + " of " +
                            std::to_string(packet.length) + " bytes taken in slot " + std::to_string(packet.start_slot) +
                            " never left the card");
    }
  }
  if (!checker_.errors_expected() && !spec_.stranded && static_cast<long>(missing.size()) != drops)
    fail("packets", std::to_string(missing.size()) + " packets never left the card, drop counters give " +
                        std::to_string(drops));
  const long taken = source_.packets_started() - packets_base_;
  if (static_cast<long>(counters[kAccepted]) + drops != taken)
    fail("counters", "accepted " + std::to_string(counters[kAccepted]) + " plus dropped " + std::to_string(drops) +
                         ", packets taken " + std::to_string(taken));
  if (static_cast<long>(counters[kNullPhantom]) != stats_.phantom)
    fail("counters", "CNT_NULL_PHANTOM " + std::to_string(counters[kNullPhantom]) + ", phantom null cells seen " +
                         std::to_string(stats_.phantom));
  if (static_cast<long>(counters[kLockLost]) != stats_.lock_losses)
    fail("counters", "CNT_LOCK_LOST " + std::to_string(counters[kLockLost]) + ", losses of lock expected " +
                         std::to_string(stats_.lock_losses));
  const long late_nulls = stats_.nulls - stats_.phantom - stats_.discarded;
  if (static_cast<long>(counters[kNullLate]) != late_nulls)
    fail("counters", "CNT_NULL_LATE " + std::to_string(counters[kNullLate]) + ", late null cells seen " +
                         std::to_string(late_nulls));
  const long write_errors = dram_.write_errors() - write_errors_base_;
  if (drained() && spec_.dram.read_error == 0.0 && write_errors != stats_.discarded)
    fail("cells", std::to_string(write_errors) + " writes failed, " + std::to_string(stats_.discarded) +
                      " cells discarded as null cells");
  if (static_cast<long>(counters[kNullReadErr]) != stats_.discarded)
    fail("counters", "CNT_NULL_READ_ERR " + std::to_string(counters[kNullReadErr]) + ", cells discarded " +
                         std::to_string(stats_.discarded));
  if (!checker_.errors_expected() && static_cast<long>(counters[kAbort]) != checker_.packets_aborted())
    fail("counters", "CNT_ABORT " + std::to_string(counters[kAbort]) + ", aborted packets delivered " +
                         std::to_string(checker_.packets_aborted()));
  if (static_cast<long>(counters[kDeparted]) != checker_.data_cells())
    fail("counters", "CNT_CELL_DEPARTED " + std::to_string(counters[kDeparted]) + ", cells seen " +
                         std::to_string(checker_.data_cells()));
  const long written = dram_.writes_good() - writes_good_base_;
  if (static_cast<long>(counters[kWritten]) != written)
    fail("counters", "CNT_CELL_WRITTEN " + std::to_string(counters[kWritten]) + ", good write responses " +
                         std::to_string(written));

  // class counters against the start beats taken and the packets not delivered
  uint32_t accepted_sum = 0;
  uint32_t dropped_sum = 0;
  for (int c = 0; c < kClasses; ++c) {
    const std::array<uint32_t, 4>& count = class_counters[c];
    const std::string name = "CNT_C" + std::to_string(c) + "_";
    accepted_sum += count[0];
    dropped_sum += count[2];
    if (count[0] + count[2] != static_cast<uint32_t>(class_taken_[c].packets))
      fail("counters", name + "PKT_ACCEPTED " + std::to_string(count[0]) + " plus " + name + "PKT_DROPPED " +
                           std::to_string(count[2]) + ", packets of the class taken " +
                           std::to_string(class_taken_[c].packets));
    if (count[1] + count[3] != class_taken_[c].bytes)
      fail("counters", name + "BYTE_ACCEPTED " + std::to_string(count[1]) + " plus " + name + "BYTE_DROPPED " +
                           std::to_string(count[3]) + ", length fields of the class taken " +
                           std::to_string(class_taken_[c].bytes));
    if (!checker_.errors_expected() && !spec_.stranded &&
        (count[2] != static_cast<uint32_t>(missing_packets[c]) || count[3] != missing_bytes[c]))
      fail("counters", name + "PKT_DROPPED " + std::to_string(count[2]) + " and " + name + "BYTE_DROPPED " +
                           std::to_string(count[3]) + ", packets of the class dropped and not delivered " +
                           std::to_string(missing_packets[c]) + " of " + std::to_string(missing_bytes[c]) +
                           " bytes");
  }
  if (accepted_sum != counters[kAccepted] || dropped_sum != static_cast<uint32_t>(drops))
    fail("counters", "class counters give " + std::to_string(accepted_sum) + " accepted and " +
                         std::to_string(dropped_sum) + " dropped, CNT_PKT_ACCEPTED " +
                         std::to_string(counters[kAccepted]) + " and drop counters " + std::to_string(drops));

  // measurements
  const long cells = checker_.data_cells();
  const double use = cells ? static_cast<double>(checker_.payload_bytes()) / (cells * kPayloadBytes) : 0.0;
  const long window = std::max(1L, stats_.window_last - stats_.window_first);
  const double written_rate = static_cast<double>(stats_.written_in_window) / window;
  const double departed_rate = static_cast<double>(stats_.departed_in_window) / window;
  const long late = late_nulls;
  figure("packets taken", std::to_string(source_.packets_started()) + " (" + std::to_string(source_.bytes_started()) +
                              " bytes)");
  figure("packets delivered", std::to_string(checker_.packets_delivered()) + " (" +
                                  std::to_string(checker_.packets_aborted()) + " aborted)");
  figure("packets not delivered", std::to_string(missing.size()));
  if (spec_.core_reset_at >= 0) figure("packets lost at the core reset", std::to_string(packets_lost_));
  figure("payload use", fixed(use));
  figure("input held back", std::to_string(stats_.held) + " cycles, " + std::to_string(stats_.held_with_room) +
                                " with room in the write buffer" +
                                (stats_.first_held_with_room >= 0
                                     ? ", first in card slot " + std::to_string(stats_.first_held_with_room / kPhases)
                                     : std::string()));
  figure("cells written per slot", fixed(written_rate) + " in slots " + std::to_string(stats_.window_first) + " to " +
                                       std::to_string(stats_.window_last - 1));
  figure("cells departed per slot", fixed(departed_rate));
  figure("cells and null cells", std::to_string(cells) + " and " + std::to_string(stats_.nulls));
  figure("null cells phantom, late or bad", std::to_string(stats_.phantom) + ", " + std::to_string(late) +
                                                " (" + std::to_string(stats_.discarded) + " cells discarded)");
  figure("losses of lock", std::to_string(stats_.lock_losses));
  const long rtt_errors = scheduler_->counter(kCardPort, lps::EVENT_RTT_ERR) - rtt_errors_base_;
  figure("card link downs and returns", std::to_string(card_link_downs_) + " and " + std::to_string(card_relinks_) +
                                            ", " + std::to_string(rtt_errors) + " RTT errors");
  figure("slots with two cells", std::to_string(stats_.two_cell_slots));
  figure("two grants to one VOQ", std::to_string(stats_.double_grants) + " grant words");
  figure("record latency", "at most " + std::to_string(stats_.record_max) + " slots over " +
                               std::to_string(stats_.records) + " records, " + std::to_string(stats_.record_late) +
                               " late on an empty queue");
  if (!spec_.watches.empty())
    figure("registers watched", std::to_string(stats_.watch_reads) + " reads, " + std::to_string(stats_.watch_wrong) +
                                    " of CNT_CELL_DEPARTED wrong");
  const long cycles = std::max(1L, cycle_ - stats_.cycle_start);
  figure("read channel use", fixed(static_cast<double>(dram_.r_busy_cycles() - stats_.r_busy_start) / cycles));
  figure("DRAM read latency", "at most " + std::to_string(dram_.read_latency_max()) + " cycles");
  figure("DRAM errors injected", std::to_string(dram_.write_errors()) + " write, " +
                                     std::to_string(dram_.read_errors()) + " read");
  if (spec_.dram.rewrite_error > 0.0)
    figure("writes failed over a good cell", std::to_string(dram_.rewrites_failed()) + ", " +
                                                 std::to_string(dram_.rewrites_other_voq()) + " of another VOQ");
  figure("AXI writes and reads open", "at most " + std::to_string(dram_.writes_open_max()) + " and " +
                                          std::to_string(dram_.reads_open_max()));
  if (!spec_.faults.empty())
    figure("card link faults made", std::to_string(grant_links_[kCardPort].faults_applied()) + " grant, " +
                                        std::to_string(ingress_links_[kCardPort].faults_applied()) + " ingress");
  if (phantom_rate_ > 0.0) figure("phantom grants made", std::to_string(phantom_injected_));
  if (unlocked_rate_ > 0.0) figure("grants to the unlocked card", std::to_string(unlocked_injected_));
  if (stats_.full_slots) figure("slots with every VOQ holding a page", std::to_string(stats_.full_slots) +
                                                                        " at a full buffer");
  for (int k = 0; k < kCounters; ++k)
    if (counters[k]) figure(kCounterNames[k], std::to_string(counters[k]));
  for (int c = 0; c < kClasses; ++c)
    for (int k = 0; k < 4; ++k)
      if (class_counters[c][k])
        figure("CNT_C" + std::to_string(c) + "_" + kClassCounterNames[k], std::to_string(class_counters[c][k]));

  if (stats_.record_late) fail("link", std::to_string(stats_.record_late) + " records later than the latency table");
  for (const TargetSpec& spec : spec_.targets) {
    const std::string& name = spec.name;
    if (name == "use") target(name, use, true, spec.value);
    else if (name == "held") target(name, static_cast<double>(stats_.held_with_room), false, spec.value);
    else if (name == "cellrate") target(name, written_rate, false, spec.value);
    else if (name == "departs") target(name, departed_rate, true, spec.value);
    else if (name == "late") target(name, static_cast<double>(late), false, spec.value);
    else if (name == "phantom") target(name, static_cast<double>(stats_.phantom), false, spec.value);
    else if (name == "readerr") target(name, static_cast<double>(stats_.discarded), false, spec.value);
    else if (name == "record") target(name, static_cast<double>(stats_.record_max), false, spec.value);
    else if (name == "double") target(name, static_cast<double>(stats_.double_grants), true, spec.value);
    else if (name == "drops") target(name, static_cast<double>(drops), false, spec.value);
    else if (name == "packets") target(name, static_cast<double>(checker_.packets_delivered()), true, spec.value);
    else if (name == "nulls") target(name, static_cast<double>(stats_.nulls), false, spec.value);
    else if (name == "lockloss") target(name, static_cast<double>(stats_.lock_losses), true, spec.value);
    else if (name == "relink") target(name, static_cast<double>(card_relinks_), true, spec.value);
    else if (name == "relinkmax") target(name, static_cast<double>(card_relinks_), false, spec.value);
    else if (name == "rtterr") target(name, static_cast<double>(rtt_errors), true, spec.value);
    else if (name == "downs") target(name, static_cast<double>(card_link_downs_), true, spec.value);
    else if (name == "latemin") target(name, static_cast<double>(late), true, spec.value);
    else if (name == "phantommin") target(name, static_cast<double>(stats_.phantom), true, spec.value);
    else if (name == "readerrmin") target(name, static_cast<double>(stats_.discarded), true, spec.value);
    else if (name == "writesopen") target(name, static_cast<double>(dram_.writes_open_max()), true, spec.value);
    else if (name == "readsopen") target(name, static_cast<double>(dram_.reads_open_max()), true, spec.value);
    else if (name == "rewrites") target(name, static_cast<double>(dram_.rewrites_failed()), true, spec.value);
    else if (name == "rewritesother")
      target(name, static_cast<double>(dram_.rewrites_other_voq()), true, spec.value);
    else if (name == "otherdrops")
      target(name, static_cast<double>(counters[kDropMeta]) + counters[kDropNotReady], false, spec.value);
    else if (name == "notready") target(name, static_cast<double>(counters[kDropNotReady]), true, spec.value);
    else if (name == "admdrops") target(name, static_cast<double>(counters[kDropAdmission]), true, spec.value);
    else if (name.size() == 6 && name.compare(0, 5, "drops") == 0)
      target(name, static_cast<double>(class_counters[name[5] - '0'][2]), true, spec.value);
    else if (name == "unlocked") target(name, static_cast<double>(unlocked_injected_), true, spec.value);
    else if (name == "fullslots") target(name, static_cast<double>(stats_.full_slots), true, spec.value);
  }
}

bool Bench::run() {
  std::printf("%s: seed %s, build %s, D %d, card link %d + %d slots\n", spec_.name.c_str(), spec_.seed.c_str(),
              spec_.build.c_str(), spec_.grant_delay, spec_.grant_link, spec_.ingress_link);
#ifndef LPS_ITM_MODEL
  if (spec_.model) fail("model", "card reference model not built into this testbench");
#endif

  reset_both();
  configure();

  // free list
  wait_ready();

  // every scheduler port up, the card's included
  const long up_by = grid_slot_ + kBringUpLimit;
  while (!stop_ && !links_up_ && grid_slot_ < up_by) run_slots(1);
  if (!links_up_) {
    std::string down;
    for (int p = 0; p < kPorts; ++p)
      if (scheduler_->link_state(p) != kLinkUp) down += " " + std::to_string(p);
    fail("bringup", "scheduler ports not up after " + std::to_string(kBringUpLimit) + " slots:" + down);
  }
  figure("links up at slot", std::to_string(grid_slot_));
  figure("card link RTT", std::to_string(scheduler_->rtt(kCardPort)) + " slots, R " + std::to_string(spec_.rtt));
  rtt_errors_base_ = scheduler_->counter(kCardPort, lps::EVENT_RTT_ERR);

  // traffic, then the drain
  traffic_start_ = grid_slot_ + 1;
  traffic_end_ = traffic_start_ + spec_.slots;
  stats_.window_first = traffic_start_ + spec_.warmup;
  stats_.window_last = spec_.window > 0 ? stats_.window_first + spec_.window : traffic_end_;
  stats_.progress_slot = grid_slot_;
  for (const FaultSpec& fault : spec_.faults) {
    tb::LinkFaults& faults = (fault.grant ? grant_links_ : ingress_links_)[kCardPort].faults();
    if (fault.kind == "corrupt") faults.corrupt = fault.rate;
    if (fault.kind == "drop") faults.drop = fault.rate;
    if (fault.kind == "duplicate") faults.duplicate = fault.rate;
    if (fault.kind == "stale") {
      faults.stale = fault.rate;
      faults.stale_age = fault.length;
    }
    if (fault.kind == "loss") faults.losses.push_back({fault.at, fault.at + fault.length - 1});
    if (fault.kind == "slip") slip_at_ = fault.at;
    if (fault.kind == "phantom") phantom_rate_ = fault.rate;
    if (fault.kind == "unlocked") unlocked_rate_ = fault.rate;
  }
  stats_.r_busy_start = dram_.r_busy_cycles();
  stats_.cycle_start = cycle_;
  generating_ = !stop_ && links_up_;
  // resets of one domain at their traffic slots, in slot order
  std::vector<std::pair<long, int>> resets;
  if (spec_.apb_reset_at >= 0) resets.push_back({traffic_start_ + spec_.apb_reset_at, 0});
  if (spec_.core_reset_at >= 0) resets.push_back({traffic_start_ + spec_.core_reset_at, 1});
  if (spec_.scheduler_reset_at >= 0) resets.push_back({traffic_start_ + spec_.scheduler_reset_at, 2});
  std::sort(resets.begin(), resets.end());
  resets.push_back({traffic_end_, -1});
  size_t next_write = 0;
  for (const auto& [until, domain] : resets) {
    while (generating_ && !stop_ && grid_slot_ < until) {
      for (; next_write < spec_.traffic_writes.size() &&
             grid_slot_ >= traffic_start_ + spec_.traffic_writes[next_write].first;
           ++next_write)
        traffic_write(spec_.traffic_writes[next_write].second);
      if (!spec_.watches.empty()) watch_read();
      else run_slots(1);
    }
    if (stop_ || domain < 0) continue;
    if (domain == 0) reset_apb();
    if (domain == 1) reset_core();
    if (domain == 2) reset_scheduler();
  }
  for (tb::Link& link : grant_links_) link.faults() = tb::LinkFaults{};
  for (tb::Link& link : ingress_links_) link.faults() = tb::LinkFaults{};
  const long drain_by = grid_slot_ + spec_.drain;
  while (!stop_ && grid_slot_ < drain_by && !drained()) {
    if (!spec_.watches.empty()) watch_read();
    else run_slots(8);
    if (grid_slot_ - stats_.progress_slot > kQuietSlots) read_drops();
  }
  if (!stop_ && generating_ && !drained())
    figure("drain", "incomplete after " + std::to_string(spec_.drain) + " slots");
  run_slots(std::max(8, grant_delay_ + 8));

  // one snapshot rotation after the drain, so that the image is exact
  if (!stop_ && generating_ && drained() && !spec_.stranded && !checker_.errors_expected()) {
    run_slots(kSnapshotRotation + spec_.rtt);
    check_image();
  }

  finish();
  const bool pass = verdict_.failed.empty();
  std::string checks;
  for (const std::string& check : verdict_.failed) checks += (checks.empty() ? "" : ", ") + check;
  std::printf("%s: %s%s\n", spec_.name.c_str(), pass ? "PASS" : "FAIL", pass ? "" : (" (" + checks + ")").c_str());
  return pass;
}

}  // namespace itm_tb
