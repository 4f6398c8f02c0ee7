// =============================================================================
// itm_case.cpp : ITM testbench case parser
// =============================================================================
#include "itm_case.h"

#include <map>
#include <sstream>
#include <stdexcept>

#include "case_line.h"

namespace itm_tb {

namespace {

const std::map<std::string, uint32_t> kRegisters = {
    {"GRANT_DELAY", 0x00C},  {"FLUSH_TIMEOUT", 0x010}, {"BUCKET", 0x014},
    {"DRAM_BASE_LO", 0x018}, {"DRAM_BASE_HI", 0x01C},  {"DRAM_PAGES", 0x020},
    {"ADM_RESERVE", 0x024},  {"LOCK_LOSS", 0x028},     {"IRQ_ENABLE", 0x030},
    {"ADM_CLASS0", 0x050},   {"ADM_CLASS1", 0x054},    {"ADM_CLASS2", 0x058},
    {"ADM_CLASS3", 0x05C}};

// registers written during traffic
const std::map<std::string, uint32_t> kTrafficWritable = {
    {"FLUSH_TIMEOUT", 0x010}, {"BUCKET", 0x014},     {"ADM_RESERVE", 0x024}, {"LOCK_LOSS", 0x028},
    {"IRQ_STATUS", 0x02C},    {"IRQ_ENABLE", 0x030}, {"VOQ_SEL", 0x034},     {"ADM_CLASS0", 0x050},
    {"ADM_CLASS1", 0x054},    {"ADM_CLASS2", 0x058}, {"ADM_CLASS3", 0x05C}};

// registers the reference model checks when read
const std::map<std::string, uint32_t> kReadable = {
    {"STATUS", 0x008},
    {"IRQ_STATUS", 0x02C},
    {"CNT_PKT_ACCEPTED", 0x100},
    {"CNT_DROP_META", 0x104},
    {"CNT_DROP_NOT_READY", 0x108},
    {"CNT_DROP_ADMISSION", 0x10C},
    {"CNT_ABORT", 0x110},
    {"CNT_CELL_CLOSED", 0x114},
    {"CNT_EARLY_CLOSE", 0x118},
    {"CNT_CELL_ANNOUNCED", 0x11C},
    {"CNT_CELL_DEPARTED", 0x120},
    {"CNT_NULL_LATE", 0x124},
    {"CNT_NULL_PHANTOM", 0x128},
    {"CNT_NULL_READ_ERR", 0x12C},
    {"CNT_GRANT_CRC", 0x130},
    {"CNT_GRANT_SEQ", 0x134},
    {"CNT_GRANT_MISSING", 0x138},
    {"CNT_LOCK_LOST", 0x13C},
    {"CNT_DRAM_WRITE_ERR", 0x140},
    {"CNT_DRAM_READ_ERR", 0x144},
    {"CNT_CELL_WRITTEN", 0x148},
    {"CNT_C0_PKT_ACCEPTED", 0x180},
    {"CNT_C0_BYTE_ACCEPTED", 0x184},
    {"CNT_C0_PKT_DROPPED", 0x188},
    {"CNT_C0_BYTE_DROPPED", 0x18C},
    {"CNT_C1_PKT_ACCEPTED", 0x190},
    {"CNT_C1_BYTE_ACCEPTED", 0x194},
    {"CNT_C1_PKT_DROPPED", 0x198},
    {"CNT_C1_BYTE_DROPPED", 0x19C},
    {"CNT_C2_PKT_ACCEPTED", 0x1A0},
    {"CNT_C2_BYTE_ACCEPTED", 0x1A4},
    {"CNT_C2_PKT_DROPPED", 0x1A8},
    {"CNT_C2_BYTE_DROPPED", 0x1AC},
    {"CNT_C3_PKT_ACCEPTED", 0x1B0},
    {"CNT_C3_BYTE_ACCEPTED", 0x1B4},
    {"CNT_C3_PKT_DROPPED", 0x1B8},
    {"CNT_C3_BYTE_DROPPED", 0x1BC},
    {"VOQ_OCC", 0x038},
    {"VOQ_CELLS", 0x03C},
    {"VOQ_PAGES", 0x040}};

const std::set<std::string> kTargets = {
    "use",        "held",       "cellrate", "late",          "phantom",    "readerr",  "record",
    "departs",    "double",     "drops",    "packets",       "nulls",      "lockloss", "relink",
    "relinkmax",  "rtterr",     "downs",    "latemin",       "phantommin", "readerrmin",
    "writesopen", "readsopen",  "rewrites", "rewritesother", "otherdrops", "notready", "admdrops",
    "drops0",     "drops1",     "drops2",   "drops3",        "unlocked",   "fullslots"};

const std::map<std::string, Channel> kChannels = {
    {"aw", kAw}, {"w", kW}, {"b", kB}, {"ar", kAr}, {"r", kR}};

}  // namespace

CaseSpec load_case(const std::string& path) {
  CaseSpec spec;
  spec.name = case_name(path);

  read_case_file(path, [&](CaseLine& line, const std::string& key) {
    if (key == "seed") {
      spec.seed = line.word();
    } else if (key == "build") {
      spec.build = line.word();
    } else if (key == "delay") {
      spec.grant_delay = static_cast<int>(line.integer());
      if (spec.grant_delay < 4 || spec.grant_delay > 48) line.fail("grant delay outside 4 to 48");
    } else if (key == "rtt") {
      spec.rtt = static_cast<int>(line.integer());
      if (spec.rtt < 1 || spec.rtt > 64) line.fail("R outside 1 to 64");
    } else if (key == "link") {
      spec.grant_link = static_cast<int>(line.integer());
      spec.ingress_link = static_cast<int>(line.integer());
      if (spec.grant_link < 0 || spec.ingress_link < 0) line.fail("negative link delay");
    } else if (key == "background") {
      spec.background = line.probability();
    } else if (key == "egress") {
      spec.egress_drain = static_cast<int>(line.integer());
    } else if (key == "fault") {
      FaultSpec fault;
      const std::string direction = line.word();
      if (direction != "grant" && direction != "ingress") line.fail("fault direction is grant or ingress");
      fault.grant = direction == "grant";
      fault.kind = line.word();
      if (fault.kind == "loss") {
        fault.at = line.integer();
        fault.length = line.integer();
      } else if (fault.kind == "slip") {
        fault.at = line.integer();
        if (!fault.grant) line.fail("slip applies to the grant direction");
      } else if (fault.kind == "corrupt" || fault.kind == "drop" || fault.kind == "duplicate") {
        fault.rate = line.probability();
      } else if (fault.kind == "phantom" || fault.kind == "unlocked") {
        if (!fault.grant) line.fail(fault.kind + " applies to the grant direction");
        fault.rate = line.probability();
      } else if (fault.kind == "stale") {
        fault.rate = line.probability();
        fault.length = line.integer();
      } else {
        line.fail("unknown fault " + fault.kind);
      }
      spec.faults.push_back(fault);
    } else if (key == "xoff") {
      spec.xoff_threshold = static_cast<int>(line.integer());
      if (spec.xoff_threshold < 1) line.fail("XOFF threshold below 1");
    } else if (key == "hold") {
      HoldSpec hold;
      hold.output = static_cast<int>(line.integer());
      hold.from = line.integer();
      hold.length = line.integer();
      if (hold.output < 0 || hold.output >= kSchedulerPorts || hold.length < 1) line.fail("bad hold");
      spec.holds.push_back(hold);
    } else if (key == "load") {
      spec.load = line.real();
      if (spec.load < 0.0 || spec.load > 1.0) line.fail("load outside 0 to 1");
    } else if (key == "burst") {
      spec.burst = line.real();
      if (spec.burst < 1.0) line.fail("burst below 1");
    } else if (key == "hotspot") {
      spec.hotspot = line.probability();
    } else if (key == "size") {
      read_sizes(line, 1, 16383, "1 to 16,383", spec.sizes);
    } else if (key == "classes") {
      for (double& weight : spec.class_mix) weight = line.real();
    } else if (key == "outputs") {
      spec.output_first = static_cast<int>(line.integer());
      spec.output_last = static_cast<int>(line.integer());
      if (spec.output_first < 0 || spec.output_last < spec.output_first || spec.output_last > 63)
        line.fail("bad output range");
    } else if (key == "pace") {
      const std::string mode = line.word();
      if (mode != "wire" && mode != "off") line.fail("pace is wire or off");
      spec.paced = mode == "wire";
    } else if (key == "packets") {
      spec.packets = line.integer();
    } else if (key == "abort") {
      spec.abort_rate = line.probability();
    } else if (key == "short") {
      spec.short_rate = line.probability();
    } else if (key == "dram") {
      const std::string what = line.word();
      if (what == "stall") {
        const std::string name = line.word();
        const auto channel = kChannels.find(name);
        if (channel == kChannels.end()) line.fail("unknown channel " + name);
        spec.dram.stall[channel->second] = line.probability();
      } else if (what == "error") {
        const std::string kind = line.word();
        if (kind == "write") spec.dram.write_error = line.probability();
        else if (kind == "read") spec.dram.read_error = line.probability();
        else if (kind == "rewrite") spec.dram.rewrite_error = line.probability();
        else line.fail("error is write, read or rewrite");
      } else if (!read_latency(line, what, spec.dram)) {
        line.fail("unknown dram setting " + what);
      }
      check_latency(line, spec.dram);
    } else if (key == "pages") {
      spec.pages = static_cast<int>(line.integer());
    } else if (key == "base") {
      spec.dram_base = static_cast<uint64_t>(line.integer());
      if (spec.dram_base & 0xFFF) line.fail("base not 4 KB aligned");
    } else if (key == "config") {
      const std::string name = line.word();
      const auto entry = kRegisters.find(name);
      if (entry == kRegisters.end()) line.fail("unknown register " + name);
      spec.writes.push_back({entry->second, static_cast<uint32_t>(line.integer())});
    } else if (key == "write") {
      const long slot = line.integer();
      const std::string name = line.word();
      const auto entry = kTrafficWritable.find(name);
      if (entry == kTrafficWritable.end()) line.fail("register " + name + " is not written during traffic");
      if (!spec.traffic_writes.empty() && slot < spec.traffic_writes.back().first) line.fail("writes out of slot order");
      spec.traffic_writes.push_back({slot, {entry->second, static_cast<uint32_t>(line.integer())}});
    } else if (key == "refuse") {
      const std::string name = line.word();
      const auto entry = kRegisters.find(name);
      RegisterWrite write;
      if (entry != kRegisters.end()) {
        write.address = entry->second;
      } else if (name == "CTRL") {
        write.address = 0x004;
      } else {
        CaseLine value{line.where, std::istringstream(name)};
        write.address = static_cast<uint32_t>(value.integer());
      }
      write.data = static_cast<uint32_t>(line.integer());
      spec.refused.push_back(write);
    } else if (key == "reset") {
      const std::string domain = line.word();
      if (domain == "apb") {
        spec.apb_reset_at = line.integer();
        if (line.more()) {
          if (line.word() != "during" || line.word() != "write") line.fail("APB reset takes during write REG VALUE");
          const std::string name = line.word();
          const auto entry = kTrafficWritable.find(name);
          if (entry == kTrafficWritable.end() || name == "LOCK_LOSS" || name == "IRQ_STATUS" || name == "VOQ_SEL")
            line.fail("register " + name + " is not written at an APB reset");
          spec.apb_reset_write = true;
          spec.apb_reset_access = {entry->second, static_cast<uint32_t>(line.integer())};
          if (line.more()) {
            if (line.word() != "late") line.fail("APB reset write ends with late or nothing");
            spec.apb_reset_late = true;
          }
        }
      } else if (domain == "core") {
        spec.core_reset_at = line.integer();
        if (line.more()) {
          spec.core_reset_delay = static_cast<int>(line.integer());
          if (spec.core_reset_delay < 4 || spec.core_reset_delay > 48) line.fail("grant delay outside 4 to 48");
        }
      } else if (domain == "scheduler") {
        spec.scheduler_reset_at = line.integer();
      } else {
        line.fail("reset is apb, core or scheduler");
      }
    } else if (key == "inreset") {
      ResetAccess access;
      const std::string kind = line.word();
      if (kind != "read" && kind != "write") line.fail("inreset is read or write");
      access.write = kind == "write";
      const std::string name = line.word();
      if (access.write) {
        const auto entry = kTrafficWritable.find(name);
        if (entry == kTrafficWritable.end() || name == "IRQ_STATUS")
          line.fail("register " + name + " is not written during a core reset");
        access.address = entry->second;
        access.data = static_cast<uint32_t>(line.integer());
      } else if (kReadable.count(name)) {
        access.address = kReadable.at(name);
      } else if (kTrafficWritable.count(name)) {
        access.address = kTrafficWritable.at(name);
      } else if (kRegisters.count(name)) {
        access.address = kRegisters.at(name);
      } else {
        line.fail("register " + name + " is not read during a core reset");
      }
      spec.core_reset_accesses.push_back(access);
    } else if (key == "early") {
      spec.early_packets = line.integer();
      if (spec.early_packets < 1) line.fail("early packets below 1");
    } else if (key == "pclk") {
      const double mhz = line.real();
      if (mhz < 10.0 || mhz > 1000.0) line.fail("pclk outside 10 to 1,000 MHz");
      spec.pclk_half = static_cast<uint64_t>(500000.0 / mhz);
    } else if (key == "slots") {
      spec.slots = line.integer();
    } else if (key == "drain") {
      spec.drain = line.integer();
    } else if (key == "measure") {
      spec.warmup = line.integer();
      spec.window = line.integer();
    } else if (key == "watchdog") {
      spec.watchdog = line.integer();
    } else if (key == "model") {
      const std::string mode = line.word();
      if (mode != "on" && mode != "off") line.fail("model is on or off");
      spec.model = mode == "on";
    } else if (key == "resetpins") {
      const std::string mode = line.word();
      if (mode != "on" && mode != "off") line.fail("resetpins is on or off");
      spec.reset_pins = mode == "on";
    } else if (key == "watch") {
      while (line.more()) {
        const std::string name = line.word();
        const auto entry = kReadable.find(name);
        if (entry == kReadable.end()) line.fail("register " + name + " cannot be watched");
        spec.watches.push_back(entry->second);
      }
    } else if (key == "stranded") {
      const std::string mode = line.word();
      if (mode != "on" && mode != "off") line.fail("stranded is on or off");
      spec.stranded = mode == "on";
    } else if (key == "walkreads") {
      const std::string mode = line.word();
      if (mode != "on" && mode != "off") line.fail("walkreads is on or off");
      spec.walk_reads = mode == "on";
    } else if (key == "target") {
      TargetSpec target;
      target.name = line.word();
      if (!kTargets.count(target.name)) line.fail("unknown target " + target.name);
      target.value = line.real();
      spec.targets.push_back(target);
    } else {
      line.fail("unknown keyword " + key);
    }
  });

  if (spec.seed.empty()) throw std::runtime_error(path + ": no seed");
  if (spec.build.empty()) throw std::runtime_error(path + ": no build");
  if (spec.build != LPS_ITM_BUILD_NAME)
    throw std::runtime_error(path + ": case of build " + spec.build + ", testbench of " + LPS_ITM_BUILD_NAME);
  for (const int delay : {spec.grant_delay, spec.core_reset_delay}) {
    const int rtt = spec.grant_link + 1 + delay + spec.ingress_link;
    if (rtt > spec.rtt)
      throw std::runtime_error(path + ": card RTT " + std::to_string(rtt) + " above R = " + std::to_string(spec.rtt));
  }
  // Every inreset register is read again before the card is configured, and
  // the reference model takes the configured values from reset.
  if (!spec.core_reset_accesses.empty() && spec.core_reset_at < 0)
    throw std::runtime_error(path + ": inreset without a core reset");
  for (const ResetAccess& access : spec.core_reset_accesses) {
    bool configured = access.address == 0x00C || (access.address >= 0x018 && access.address <= 0x020);
    for (const RegisterWrite& write : spec.writes) configured |= access.address == write.address;
    if (configured) throw std::runtime_error(path + ": inreset register written when the card is configured");
  }
  bool idle_class = false;
  for (const double weight : spec.class_mix) idle_class |= weight == 0.0;
  for (const FaultSpec& fault : spec.faults)
    if (fault.kind == "phantom" && !idle_class)
      throw std::runtime_error(path + ": phantom grants need a class that the packets never use");
  return spec;
}

}  // namespace itm_tb
