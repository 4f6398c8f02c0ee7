// =============================================================================
// bench.cpp : top-level testbench around the scheduler
// =============================================================================
#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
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
constexpr int kVoqs = kPorts * kPorts * kClasses;
constexpr long kBringUpLimit = 600;
constexpr int kXbarBits = 7;
// BUILD_ID holds the engine count and the port count in decimal digits
constexpr uint32_t kBuildId = 0x4C500000u | (kEngines << 8) | ((kPorts / 10) << 4) | (kPorts % 10);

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

XbarConfig empty_xbar() { return XbarConfig(kEngines); }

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
    if (grant_delay_[p] < 0 || ingress_delay_[p] < 0 || rtt < 1 || rtt > kRtt)
      throw std::runtime_error("port " + std::to_string(p) + " has an RTT outside 1 to 64");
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
        }
      }
    }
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

  // register values after core reset
  model_cfg_.ports = kPorts;
  model_cfg_.engines = kEngines;
  model_cfg_.port_enable.assign(kPorts, true);
  model_cfg_.force_down.assign(kPorts, false);
  model_cfg_.quantum.assign(kPorts, {1, 1, 1, 1});

  // reference bookkeeping
  xbar_ = empty_xbar();
  expected_.xbar = empty_xbar();
  if (spec.check("image")) image_ring_.assign(kRing, std::vector<uint16_t>(kVoqs, 0));
  outputs_used_.assign(kRing, std::vector<uint64_t>(kEngines, 0));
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

  // DUT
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
  now_ = time;
  context_.time(time);
  const bool clk_edge = next_clk_ == time;
  const bool pclk_edge = next_pclk_ == time;

  // APB outputs are sampled before the edge that ends the access cycle
  if (pclk_edge && !pclk_ && !apb_in_reset_)
    apb_.rising_edge(top_->pready, top_->prdata, top_->pslverr);

  if (clk_edge) {
    clk_ = !clk_;
    top_->clk = clk_;
    next_clk_ += kClkHalf;
    if (clk_) phase_ = (phase_ + 1) % kPhases;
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
  if (clk_fell) clk_fall();
  if (pclk_fell) {
    if (apb_release_pending_) {
      apb_release_pending_ = false;
      apb_in_reset_ = false;
      top_->presetn = 1;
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
    fail("assert", "RTL assertion failed at " + std::to_string(now_) + " ps");
  }
}

void Bench::clk_fall() {
  if (release_pending_) {
    // The release cycle is phase 0 of slot 0: its rising edge samples rx_word.
    release_pending_ = false;
    top_->rst_n = 1;
    core_in_reset_ = false;
    phase_ = 0;
    release_core();
  }
  if (phase_ == 0) {
    slot_work();
  } else {
    drive_idle();
    if (!core_in_reset_ && spec_.check("compare")) phase_checks();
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

void Bench::reset_both() {
  run_cycles(40);
  apb_release_pending_ = true;
  while (apb_in_reset_) advance();
  run_cycles(5);
  release_pending_ = true;
  while (core_in_reset_) advance();
}

void Bench::reset_core() {
  top_->rst_n = 0;
  top_->eval();
  core_in_reset_ = true;
  had_core_reset_ = true;
  ++epoch_;
  model_.reset();
  run_cycles(40 + static_cast<long>(rng_() % 8));
  release_pending_ = true;
  while (core_in_reset_) advance();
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

  model_cfg_.enable = false;
  model_cfg_.quantum.assign(kPorts, {1, 1, 1, 1});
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

bool Bench::reg_access(bool write, uint32_t address, uint32_t data, uint32_t& rdata) {
  apb_.start(write, address, data);
  do advance();
  while (!apb_.result().done);
  const ApbResult& result = apb_.result();
  rdata = result.rdata;
  if (result.timeout || result.error) {
    std::ostringstream text;
    text << (write ? "write " : "read ") << hex(address) << (result.timeout ? " timed out" : " got pslverr");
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

void Bench::configure() {
  // the APB side sees the core leave reset through a synchronizer
  run_cycles(32);

  for (int o = 0; o < kPorts; ++o) {
    if (!quantum_written_[o]) continue;
    reg_write(LPS_PORT_REG(o, LPS_QUANTUM), quantum_field(quantum_[o]));
    model_cfg_.quantum[o] = quantum_[o];
    if (model_) model_->set_config(model_cfg_);
  }

  reg_write(LPS_CTRL, LPS_CTRL_ENABLE_MASK | kRtt << LPS_CTRL_R_SHIFT);
  model_cfg_.enable = true;
  if (model_) model_->set_config(model_cfg_);
}

bool Bench::wait_links_up(long limit) {
  const long until = bench_slot_ + limit;
  while (all_up_slot_ < 0 && bench_slot_ < until && !stop_) advance();
  if (all_up_slot_ >= 0) return true;

  std::ostringstream text;
  text << "ports not up after " << limit << " slots:";
  int listed = 0;
  for (int p = 0; p < kPorts; ++p)
    if (up_slot_[p] < 0 && listed++ < 16) text << ' ' << p;
  if (listed > 16) text << " and " << listed - 16 << " more";
  fail("bringup", text.str());
  return false;
}

// =============================================================================
// Slot work
// =============================================================================

long Bench::traffic_slot() const {
  return traffic_start_ < 0 ? -1 : bench_slot_ - traffic_start_;
}

long Bench::traffic_slot_of(long dut_slot) const {
  return traffic_start_ < 0 ? -1 : dut_slot + dut_base_ - traffic_start_;
}

void Bench::drive_idle() {
  // rx_word is only defined in phase 0, so other phases carry noise
  top_->rx_valid = 0;
  for (int k = 0; k < 2 * kPorts; ++k) {
    fill_state_ ^= fill_state_ << 13;
    fill_state_ ^= fill_state_ >> 7;
    fill_state_ ^= fill_state_ << 17;
    top_->rx_word[k] = static_cast<uint32_t>(fill_state_);
  }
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
      const int bit = (e * kPorts + o) * kXbarBits;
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
  if (core_in_reset_ && spec_.check("compare")) {
    bool active = top_->tx_valid != 0;
    for (int e = 0; e < kEngines; ++e)
      for (int o = 0; o < kPorts; ++o) {
        const int bit = (e * kPorts + o) * kXbarBits + kXbarBits - 1;
        active |= (top_->xbar_cfg[bit / 32] >> (bit % 32)) & 1;
      }
    if (active) fail("compare", "tx_valid or an xbar_cfg valid bit high during core reset");
  }
  if (!core_in_reset_) {
    if (spec_.check("compare")) compare_outputs();
    observe_grants();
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

    std::vector<Cell> dispatched;
    const uint64_t word = cards_[p].step(delivery, egress_[p].report(), dispatched);
    std::vector<Cell> arrived = data_lines_[p].transfer(std::move(dispatched));
    arriving.insert(arriving.end(), arrived.begin(), arrived.end());

    const LinkWord sampled = ingress_links_[p].transfer({true, word, epoch_}, tslot);
    if (sampled.valid) rx_valid_ |= uint64_t{1} << p;
    rx_word_[p] = sampled.word;
    if (!core_in_reset_) observe_sampled(p, sampled);
  }

  // crossbar and egress
  std::vector<std::string> errors;
  crossbar_.switch_cells(dut_slot_, epoch_, xbar_, arriving, egress_, errors);
  if (spec_.check("xbar"))
    for (const std::string& error : errors) fail("xbar", error);
  for (Egress& buffer : egress_) {
    Cell cell;
    if (!buffer.drain(cell)) continue;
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
    std::vector<std::string> violations;
    crossbar_.check_credits(dut_slot_, epoch_, model_cfg_.credit_cap & 0xFF, *model_, egress_,
                            violations);
    for (const std::string& text : violations) fail("credit", text);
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
  if (dut_slot_ > 0 && !top_->slot_start) fail("compare", "slot_start low in phase 0");
  if (dut_slot_ > 0 && !model_) return;

  for (int p = 0; p < kPorts && !stop_; ++p) {
    const bool seen = (tx_valid_ >> p) & 1;
    if (seen != expected_.tx_valid[p]) {
      mismatch(p, "tx_valid", expected_.tx_valid[p], seen);
    } else if (seen && tx_word_[p] != expected_.tx_word[p]) {
      mismatch(p, "tx_word", expected_.tx_word[p], tx_word_[p]);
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

  try {
    model_->step(valid, words);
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
    const long window_slot = traffic_slot_of(dut_slot_);
    const bool in_window = spec_.window > 0 && window_slot >= spec_.warmup &&
                           window_slot < spec_.warmup + spec_.window;
    std::vector<uint16_t>* image = image_ring_.empty() ? nullptr : &image_ring_[dut_slot_ % kRing];
    if (image)
      for (int i = 0; i < kPorts; ++i)
        for (int o = 0; o < kPorts; ++o)
          for (int c = 0; c < kClasses; ++c)
            (*image)[voq_index(i, o, c)] = static_cast<uint16_t>(model_->image(i, o, c));
    for (const lps::Model::Grant& grant : model_->last_commits()) {
      if (image) ++(*image)[voq_index(grant.in_port, grant.out_port, grant.tclass)];
      if (in_window) ++stats_.share_model[grant.out_port][grant.tclass];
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
        if (!image_ring_.empty() && model_ &&
            image_ring_[matching % kRing][voq_index(p, grant.out_port, grant.tclass)] == 0)
          fail("image", where() + " exceeds the image count");
        const long window_slot = traffic_slot_of(matching);
        if (spec_.window > 0 && window_slot >= spec_.warmup && window_slot < spec_.warmup + spec_.window)
          ++stats_.share_dut[grant.out_port][grant.tclass];
      }

      for (size_t t = 0; t < spec_.targets.size(); ++t) {
        const TargetSpec& target = spec_.targets[t];
        if (target.kind != TargetSpec::kServed || target.port != p || target.out_port != grant.out_port ||
            target.tclass != grant.tclass || tslot < 0)
          continue;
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
    if (std::all_of(up_slot_.begin(), up_slot_.end(), [](long slot) { return slot >= 0; }))
      all_up_slot_ = dut_slot_;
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

void Bench::check_status_registers() {
  const uint32_t build = reg_read(LPS_BUILD_ID);
  const uint32_t want_build = kBuildId;
  if (build != want_build) fail("status", "BUILD_ID " + hex(build) + " expected " + hex(want_build));

  int wrong = 0;
  for (int p = 0; p < kPorts && !stop_; ++p) {
    const uint32_t status = reg_read(LPS_PORT_REG(p, LPS_PORT_STATUS));
    const uint32_t state = lps_field_get(status, LPS_PORT_STATUS_STATE_MASK, LPS_PORT_STATUS_STATE_SHIFT);
    const int rtt = static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_RTT_MASK, LPS_PORT_STATUS_RTT_SHIFT));
    const int delay =
        static_cast<int>(lps_field_get(status, LPS_PORT_STATUS_DELAY_MASK, LPS_PORT_STATUS_DELAY_SHIFT));
    const int want_rtt = grant_delay_[p] + ingress_delay_[p];
    if (state != LPS_LINK_UP || rtt != want_rtt || delay != kRtt - want_rtt) {
      std::ostringstream text;
      text << "port " << p << " PORT_STATUS state " << state << " r " << rtt << " delay " << delay
           << " expected state 3 r " << want_rtt << " delay " << kRtt - want_rtt;
      fail("status", text.str());
      ++wrong;
    }
    if (model_ && (model_->link_state(p) != LPS_LINK_UP || model_->rtt(p) != want_rtt ||
                   model_->delay(p) != kRtt - want_rtt))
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

void Bench::finish_checks() {
  const bool faults = !spec_.injections.empty();
  const long lost = stats_.generated - stats_.delivered - crossbar_.reset_losses();

  figure("cells generated", std::to_string(stats_.generated));
  figure("cells delivered", std::to_string(stats_.delivered));
  figure("cells lost at core reset", std::to_string(crossbar_.reset_losses()));
  figure("null cells", std::to_string(crossbar_.null_cells()));
  figure("grants", std::to_string(stats_.grants));
  figure("model mismatches", std::to_string(mismatches_));
  if (faults) {
    long applied = 0;
    for (int p = 0; p < kPorts; ++p)
      applied += grant_links_[p].faults_applied() + ingress_links_[p].faults_applied();
    figure("link faults applied", std::to_string(applied));
  }

  if (spec_.check("cells")) {
    if (!drained()) fail("cells", "not drained after " + std::to_string(spec_.drain) + " slots");
    if (lost != 0) fail("cells", std::to_string(lost) + " cells lost");
    if (!faults && !had_core_reset_ && crossbar_.null_cells() != 0)
      fail("cells", std::to_string(crossbar_.null_cells()) + " null cells without link faults");
  }
  if (spec_.check("xbar") && !faults && !had_core_reset_ && crossbar_.unused_configs() != 0)
    fail("xbar", std::to_string(crossbar_.unused_configs()) + " configurations without a cell");
  if (spec_.check("image") && !model_) fail("image", "no reference image to check against");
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
    }
  }
}

// =============================================================================
// Case
// =============================================================================

bool Bench::run() {
  std::printf("case %s seed %s\n", spec_.name.c_str(), spec_.seed.c_str());

  reset_both();
  configure();
  if (wait_links_up(kBringUpLimit)) {
    figure("all links up at slot", std::to_string(all_up_slot_));
    if (spec_.check("status")) check_status_registers();

    run_slots(8);
    traffic_start_ = bench_slot_ + 1;

    if (spec_.core_reset_at >= 0 && !stop_) {
      run_slots(spec_.core_reset_at);
      reset_core();
      figure("core reset at traffic slot", std::to_string(spec_.core_reset_at));
      configure();
      if (wait_links_up(kBringUpLimit)) figure("links up again at slot", std::to_string(all_up_slot_));
    }
    run_slots(spec_.slots - traffic_slot() - 1);

    if (spec_.drain > 0) {
      const long until = bench_slot_ + spec_.drain;
      while (!drained() && bench_slot_ < until && !stop_) run_slots(1);
      figure("drained after slots", std::to_string(traffic_slot() - spec_.slots + 1));
    }
  }

  finish_checks();
  report_targets();
  const bool pass = errors_ == 0;
  std::printf("%s: %s\n", spec_.name.c_str(), pass ? "PASS" : "FAIL");
  return pass;
}

}  // namespace tb
