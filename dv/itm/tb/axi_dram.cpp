// =============================================================================
// axi_dram.cpp : AXI4 DRAM model with latency, stalls and response errors
// =============================================================================
#include "axi_dram.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>

namespace itm_tb {

namespace {

constexpr int kWriteId = 0;
constexpr int kReadId = 1;
constexpr int kIncr = 1;
constexpr int kCache = 0x3;
constexpr int kRespError = 2;   // SLVERR
constexpr size_t kErrorLimit = 20;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

}  // namespace

AxiDram::AxiDram(const CaseSpec& spec, uint64_t seed, uint64_t base, int pages)
    : spec_(spec), rng_(seed), base_(base), size_(static_cast<uint64_t>(pages) * 4096) {
  // Old contents are random, so that a lost write shows as a bad header.
  memory_.resize(size_);
  for (uint8_t& byte : memory_) byte = static_cast<uint8_t>(rng_());
  good_cell_.assign(size_ / kCellBytes, false);
}

void AxiDram::error(long cycle, const std::string& text) {
  if (errors_.size() < kErrorLimit) errors_.push_back("cycle " + std::to_string(cycle) + " " + text);
}

void AxiDram::check_address(const AxiAddress& a, int id, const char* channel, long cycle) {
  const std::string name = channel;
  if (a.id != id) error(cycle, name + " id " + std::to_string(a.id));
  if (a.len != kBeatsPerBurst - 1) error(cycle, name + " len " + std::to_string(a.len));
  if (a.size != kAxiSize) error(cycle, name + " size " + std::to_string(a.size));
  if (a.burst != kIncr) error(cycle, name + " burst " + std::to_string(a.burst));
  if (a.cache != kCache) error(cycle, name + " cache " + std::to_string(a.cache));
  if (a.lock || a.prot || a.qos) error(cycle, name + " lock, prot or qos not zero");
  if (a.addr % kCellBytes) error(cycle, name + " address " + hex(a.addr) + " not cell aligned");
  if (a.addr < base_ || a.addr + kCellBytes > base_ + size_)
    error(cycle, name + " address " + hex(a.addr) + " outside the DRAM region");
}

void AxiDram::edge(const AxiSample& s, const AxiDrive& d, long cycle, bool in_reset) {
  if (in_reset) {
    std::string high;
    if (s.awvalid) high += " awvalid";
    if (s.wvalid) high += " wvalid";
    if (s.bready) high += " bready";
    if (s.arvalid) high += " arvalid";
    if (s.rready) high += " rready";
    if (!high.empty()) reset_errors_.push_back("AXI signals high during core reset:" + high);
    return;
  }
  if (!s.rready && cycle == 0) reset_errors_.push_back("rready low in the first cycle after core reset");
  else if (!s.rready) error(cycle, "rready low outside core reset");

  // valid held with a stable payload until taken
  if (aw_held_ && (!s.awvalid || !(s.aw == aw_last_))) error(cycle, "AW dropped or changed before awready");
  if (ar_held_ && (!s.arvalid || !(s.ar == ar_last_))) error(cycle, "AR dropped or changed before arready");
  if (w_held_ && (!s.wvalid || s.wdata != w_last_)) error(cycle, "W dropped or changed before wready");
  aw_held_ = s.awvalid && !d.awready;
  aw_last_ = s.aw;
  ar_held_ = s.arvalid && !d.arready;
  ar_last_ = s.ar;
  w_held_ = s.wvalid && !d.wready;
  w_last_ = s.wdata;
  b_held_ = d.bvalid && !s.bready;
  r_held_ = d.rvalid && !s.rready;

  // write address
  if (s.awvalid && d.awready) {
    check_address(s.aw, kWriteId, "AW", cycle);
    aw_open_.push_back(Write{s.aw.addr});
    writes_open_max_ = std::max(writes_open_max_, writes_outstanding());
    if (writes_outstanding() > kWriteCells)
      error(cycle, "more than " + std::to_string(kWriteCells) + " writes outstanding");
  }

  // write data
  if (s.wvalid && d.wready) {
    Write* write = nullptr;
    for (Write& open : aw_open_)
      if (open.beats < kBeatsPerBurst) {
        write = &open;
        break;
      }
    if (!write) {
      error(cycle, "W beat before its AW");
    } else {
      for (int k = 0; k < kAxiBytes; ++k)
        if (!s.wstrb[k]) {
          error(cycle, "W strobe " + std::to_string(k) + " low");
          break;
        }
      const bool last = write->beats == kBeatsPerBurst - 1;
      if (s.wlast != last) error(cycle, std::string("wlast ") + (s.wlast ? "high" : "low") + " on beat " +
                                            std::to_string(write->beats));
      std::memcpy(write->data.data() + write->beats * kAxiBytes, s.wdata.data(), kAxiBytes);
      ++write->beats;
    }
    // a finished burst waits for its response in order
    while (!aw_open_.empty() && aw_open_.front().beats == kBeatsPerBurst) {
      const Write& done = aw_open_.front();
      bursts_.push_back({done.addr, cycle, done.data});
      Response response;
      response.ready = cycle + uniform(spec_.dram.write_min, spec_.dram.write_max);
      response.done.addr = done.addr;
      response.done.cell = done.data;
      response.done.error = spec_.dram.write_error > 0.0 && unit_(rng_) < spec_.dram.write_error;
      if (!b_queue_.empty()) response.ready = std::max(response.ready, b_queue_.back().ready);
      const uint64_t offset = done.addr - base_;
      const bool inside = done.addr >= base_ && offset + kCellBytes <= size_;

      // A write over a cell location that already holds a good cell of the
      // run fails, so that the card reads the older cell back.
      if (inside && !response.done.error && spec_.dram.rewrite_error > 0.0 && good_cell_[offset / kCellBytes] &&
          unit_(rng_) < spec_.dram.rewrite_error) {
        response.done.error = true;
        ++rewrites_failed_;
        const uint8_t* old = memory_.data() + offset;
        if (old[5] != done.data[5]) ++rewrites_other_voq_;
      }
      if (!response.done.error && inside) {
        std::memcpy(memory_.data() + offset, done.data.data(), kCellBytes);
        good_cell_[offset / kCellBytes] = true;
      }
      b_queue_.push_back(response);
      aw_open_.pop_front();
    }
  }

  // write response
  if (d.bvalid && s.bready) {
    Response& response = b_queue_.front();
    response.done.cycle = cycle;
    if (response.done.error) ++write_errors_;
    else ++writes_good_;
    writes_done_.push_back(response.done);
    b_queue_.pop_front();
  }

  // read address
  if (s.arvalid && d.arready) {
    check_address(s.ar, kReadId, "AR", cycle);
    Read read{s.ar.addr, cycle, 0};
    long latency = uniform(spec_.dram.read_min, spec_.dram.read_max);
    if (spec_.dram.read_tail > 0.0 && unit_(rng_) < spec_.dram.read_tail) latency += spec_.dram.read_tail_extra;
    read.ready = cycle + latency;
    if (!reads_.empty()) read.ready = std::max(read.ready, reads_.back().ready);
    if (spec_.dram.read_error > 0.0 && unit_(rng_) < spec_.dram.read_error)
      read.error_beat = static_cast<int>(rng_() % kBeatsPerBurst);
    const uint64_t offset = s.ar.addr - base_;
    if (s.ar.addr >= base_ && offset + kCellBytes <= size_)
      std::memcpy(read.data.data(), memory_.data() + offset, kCellBytes);
    reads_.push_back(read);
    reads_open_max_ = std::max(reads_open_max_, static_cast<long>(reads_.size()));
    reads_issued_.push_back({s.ar.addr, cycle});
    if (static_cast<long>(reads_.size()) > kHeadCells)
      error(cycle, "more than " + std::to_string(kHeadCells) + " reads outstanding");
  }

  // read data
  if (d.rvalid) ++r_busy_cycles_;
  if (d.rvalid && s.rready) {
    Read& read = reads_.front();
    ++read.beat;
    if (read.beat == kBeatsPerBurst) {
      ReadDone done{read.addr, read.issued, cycle, read.error_beat >= 0, read.data};
      if (done.error) ++read_errors_;
      read_latency_max_ = std::max(read_latency_max_, cycle - read.issued);
      reads_done_.push_back(done);
      reads_.pop_front();
    }
  }
}

void AxiDram::reset() {
  out_ = AxiDrive{};
  aw_open_.clear();
  b_queue_.clear();
  reads_.clear();
  aw_held_ = false;
  ar_held_ = false;
  w_held_ = false;
  b_held_ = false;
  r_held_ = false;
  bursts_.clear();
  writes_done_.clear();
  reads_issued_.clear();
  reads_done_.clear();
}

const AxiDrive& AxiDram::drive(long cycle) {
  out_ = AxiDrive{};
  out_.awready = !stall(kAw);
  out_.wready = !stall(kW);
  out_.arready = !stall(kAr);

  // a valid already shown stays until taken
  if (!b_queue_.empty() && b_queue_.front().ready <= cycle && (b_held_ || !stall(kB))) {
    out_.bvalid = true;
    out_.bid = kWriteId;
    out_.bresp = b_queue_.front().done.error ? kRespError : 0;
  }

  if (!reads_.empty() && reads_.front().ready <= cycle) {
    const Read& read = reads_.front();
    if (r_held_ || !stall(kR)) {
      out_.rvalid = true;
      out_.rid = kReadId;
      out_.rlast = read.beat == kBeatsPerBurst - 1;
      out_.rresp = read.beat == read.error_beat ? kRespError : 0;
      std::memcpy(out_.rdata.data(), read.data.data() + read.beat * kAxiBytes, kAxiBytes);
    }
  }
  return out_;
}

}  // namespace itm_tb
