// =============================================================================
// case_file.cpp : top-level test case parser
// =============================================================================
#include "case_file.h"

#include <algorithm>
#include <fstream>
#include <map>
#include <sstream>
#include <stdexcept>

#include "words.h"

namespace tb {

namespace {

const std::set<std::string> kCheckNames = {"compare", "onetoone", "image",    "xbar",
                                           "cells",   "status",   "imgport",  "ports",
                                           "counters", "irq",      "credits"};

// register names accepted in case files, port registers as NAME.PORT
const std::map<std::string, uint32_t> kRegisters = {
    {"BUILD_ID", 0x0000},   {"CTRL", 0x0004},      {"LINK_CFG", 0x0008},
    {"CREDIT_CFG", 0x000C}, {"IRQ_STATUS", 0x0010}, {"IRQ_ENABLE", 0x0014},
    {"IMG_SEL", 0x0018},    {"IMG_DATA", 0x001C},  {"SLOT", 0x0020}};
const std::map<std::string, uint32_t> kPortRegisters = {
    {"PORT_CTRL", 0x00},    {"PORT_STATUS", 0x04}, {"QUANTUM", 0x08},
    {"CREDIT", 0x0C},       {"CNT_CRC", 0x10},     {"CNT_RANGE", 0x14},
    {"CNT_SEQ", 0x18},      {"CNT_LINKDOWN", 0x1C}, {"CNT_MISSED", 0x20},
    {"CNT_AMBIG", 0x24},    {"CNT_FORCED", 0x28},  {"CNT_RTTERR", 0x2C},
    {"CNT_CREDIT", 0x30}};

struct LineReader {
  std::string where;
  std::istringstream in;

  [[noreturn]] void fail(const std::string& what) const {
    throw std::runtime_error(where + ": " + what);
  }

  std::string word() {
    std::string text;
    if (!(in >> text)) fail("missing argument");
    return text;
  }

  bool more() {
    in >> std::ws;
    return !in.eof();
  }

  long integer() { return to_integer(word()); }

  long to_integer(const std::string& text) {
    try {
      size_t used = 0;
      const long value = std::stol(text, &used, 0);
      if (used != text.size()) fail("bad number " + text);
      return value;
    } catch (const std::logic_error&) {
      fail("bad number " + text);
    }
  }

  double real() {
    const std::string text = word();
    try {
      size_t used = 0;
      const double value = std::stod(text, &used);
      if (used != text.size()) fail("bad number " + text);
      return value;
    } catch (const std::logic_error&) {
      fail("bad number " + text);
    }
  }

  int port() {
    const long value = integer();
    if (value < 0 || value >= kPorts) fail("port out of range");
    return static_cast<int>(value);
  }

  uint32_t address() {
    const std::string text = word();
    const size_t dot = text.find('.');
    const std::string name = text.substr(0, dot);
    if (dot == std::string::npos) {
      const auto found = kRegisters.find(name);
      if (found != kRegisters.end()) return found->second;
      return static_cast<uint32_t>(to_integer(text));
    }
    const auto found = kPortRegisters.find(name);
    if (found == kPortRegisters.end()) fail("unknown port register " + name);
    const long port = to_integer(text.substr(dot + 1));
    if (port < 0 || port >= kPorts) fail("port out of range");
    return 0x1000u + 0x40u * static_cast<uint32_t>(port) + found->second;
  }

  int tclass() {
    const long value = integer();
    if (value < 0 || value >= kClasses) fail("class out of range");
    return static_cast<int>(value);
  }

  PortRange ports() {
    const std::string text = word();
    if (text == "all") return {0, kPorts - 1};
    PortRange range;
    try {
      const size_t dash = text.find('-');
      range.first = std::stoi(text.substr(0, dash));
      range.last = dash == std::string::npos ? range.first : std::stoi(text.substr(dash + 1));
    } catch (const std::logic_error&) {
      fail("bad port range " + text);
    }
    if (range.first < 0 || range.last >= kPorts || range.first > range.last)
      fail("bad port range " + text);
    return range;
  }
};

void parse_delay(LineReader& line, CaseSpec& spec) {
  const std::string kind = line.word();
  if (kind == "random") {
    spec.delay.kind = DelaySpec::kRandom;
  } else if (kind == "mixed") {
    spec.delay.kind = DelaySpec::kMixed;
  } else if (kind == "all") {
    spec.delay.kind = DelaySpec::kAll;
    spec.delay.grant = static_cast<int>(line.integer());
    spec.delay.ingress = static_cast<int>(line.integer());
  } else if (kind == "port") {
    DelaySpec::Override entry{};
    entry.port = line.port();
    entry.grant = static_cast<int>(line.integer());
    entry.ingress = static_cast<int>(line.integer());
    spec.delay.overrides.push_back(entry);
  } else {
    line.fail("unknown delay pattern " + kind);
  }
}

void parse_inject(LineReader& line, CaseSpec& spec) {
  InjectSpec inject;
  const std::string direction = line.word();
  if (direction == "grant") inject.direction = InjectSpec::kGrant;
  else if (direction == "ingress") inject.direction = InjectSpec::kIngress;
  else if (direction == "both") inject.direction = InjectSpec::kBoth;
  else line.fail("unknown link direction " + direction);
  inject.ports = line.ports();

  const std::string kind = line.word();
  if (kind == "corrupt") {
    inject.kind = InjectSpec::kCorrupt;
    inject.rate = line.real();
  } else if (kind == "drop") {
    inject.kind = InjectSpec::kDrop;
    inject.rate = line.real();
  } else if (kind == "duplicate") {
    inject.kind = InjectSpec::kDuplicate;
    inject.rate = line.real();
  } else if (kind == "stale") {
    inject.kind = InjectSpec::kStale;
    inject.rate = line.real();
    inject.length = line.integer();
  } else if (kind == "loss") {
    inject.kind = InjectSpec::kLoss;
    inject.at = line.integer();
    inject.length = line.integer();
  } else if (kind == "runs") {
    inject.kind = InjectSpec::kRuns;
    inject.rate = line.real();
    inject.length = line.integer();
    inject.longest = line.integer();
    if (inject.length < 1 || inject.longest < inject.length) line.fail("loss run lengths out of order");
  } else if (kind == "range") {
    inject.kind = InjectSpec::kRange;
    inject.rate = line.real();
    if (inject.direction != InjectSpec::kIngress) line.fail("range is an ingress fault");
  } else if (kind == "stale_marker") {
    inject.kind = InjectSpec::kStaleMarker;
    inject.length = line.integer();
    if (inject.direction != InjectSpec::kIngress) line.fail("stale_marker is an ingress fault");
  } else if (kind == "seq") {
    inject.kind = InjectSpec::kSeqLoss;
    inject.seq = static_cast<int>(line.integer());
    inject.at = line.integer();
    inject.length = line.integer();
    if (inject.direction != InjectSpec::kIngress) line.fail("seq is an ingress fault");
    if (inject.seq < 0 || inject.seq > 255) line.fail("seq outside 0 to 255");
    if (inject.length < 1) line.fail("seq loss count below 1");
  } else {
    line.fail("unknown fault " + kind);
  }
  spec.injections.push_back(inject);
}

void parse_target(LineReader& line, CaseSpec& spec) {
  TargetSpec target;
  const std::string kind = line.word();
  if (kind == "throughput") {
    target.kind = TargetSpec::kThroughput;
    target.value = line.real();
  } else if (kind == "latency") {
    target.kind = TargetSpec::kLatency;
    target.port = line.port();
    target.value = line.real();
  } else if (kind == "served") {
    target.kind = TargetSpec::kServed;
    target.port = line.port();
    target.out_port = line.port();
    target.tclass = line.tclass();
    target.within = line.integer();
  } else if (kind == "share") {
    target.kind = TargetSpec::kShare;
    target.out_port = line.port();
    target.tclass = line.tclass();
    target.other_class = line.tclass();
    target.value = line.real();
    target.tolerance = line.real();
  } else if (kind == "egress") {
    target.kind = TargetSpec::kEgress;
  } else if (kind == "errorfree") {
    target.kind = TargetSpec::kErrorFree;
    target.value = line.real();
  } else if (kind == "image") {
    target.kind = TargetSpec::kImage;
    target.within = line.integer();
  } else if (kind == "streak" || kind == "first" || kind == "snapshot" || kind == "snapinflight") {
    target.kind = kind == "streak"     ? TargetSpec::kStreak
                  : kind == "first"    ? TargetSpec::kFirst
                  : kind == "snapshot" ? TargetSpec::kSnapshot
                                       : TargetSpec::kSnapInFlight;
    target.port = line.port();
    target.out_port = line.port();
    target.tclass = line.tclass();
    target.within = line.integer();
  } else if (kind == "downgrant") {
    target.kind = TargetSpec::kDownGrant;
    target.port = line.port();
  } else if (kind == "counted") {
    target.kind = TargetSpec::kCounted;
    target.port = line.port();
    const std::string name = line.word();
    const auto found = kPortRegisters.find("CNT_" + name);
    if (found == kPortRegisters.end()) line.fail("unknown counter " + name);
    target.out_port = static_cast<int>(found->second);
    target.within = line.integer();
  } else if (kind == "peak") {
    target.kind = TargetSpec::kPeak;
    target.out_port = line.port();
    target.within = line.integer();
  } else if (kind == "stranded") {
    target.kind = TargetSpec::kStranded;
    target.port = line.port();
    target.within = line.integer();
  } else if (kind == "nulls") {
    target.kind = TargetSpec::kNulls;
    target.within = line.integer();
  } else {
    line.fail("unknown target " + kind);
  }
  spec.targets.push_back(target);
}

ResetSpec parse_reset(LineReader& line) {
  ResetSpec reset;
  const std::string domain = line.word();
  if (domain == "core") reset.domain = ResetSpec::kCore;
  else if (domain == "apb") reset.domain = ResetSpec::kApb;
  else if (domain == "both") reset.domain = ResetSpec::kBoth;
  else line.fail("unknown reset " + domain);
  const bool core = reset.domain != ResetSpec::kApb;
  reset.at = line.integer();

  // length and placement
  bool during = false;
  bool waits = false;
  while (line.more() && !during) {
    const std::string option = line.word();
    if (option == "during") {
      during = true;
    } else if (option == "pulse" || option == "cycles") {
      if (reset.pulse > 0 || reset.cycles > 0) line.fail("reset takes one of pulse and cycles");
      const long value = line.integer();
      if (value <= 0) line.fail(option + " must be positive");
      (option == "pulse" ? reset.pulse : reset.cycles) = value;
    } else if (option == "phase") {
      if (!core) line.fail("phase is given for core and both resets only");
      reset.phase = static_cast<int>(line.integer());
      if (reset.phase < 0 || reset.phase > 7) line.fail("phase outside 0 to 7");
    } else if (option == "wait") {
      if (!core) line.fail("wait is given for core and both resets only");
      reset.wait = line.integer();
      if (reset.wait < 1) line.fail("wait below 1");
      waits = true;
    } else if (option == "early") {
      if (reset.domain != ResetSpec::kCore) line.fail("early is given for a core reset alone only");
      reset.early = true;
    } else {
      line.fail("reset takes pulse, cycles, phase, wait, early or during after its slot");
    }
  }
  if (!during) {
    if (waits) line.fail("wait needs during");
    return reset;
  }

  // access cut by the reset
  const std::string kind = line.word();
  if (kind != "write" && kind != "read") line.fail("reset during takes write or read");
  reset.during = true;
  reset.write = kind == "write";
  reset.address = line.address();
  if (reset.write) reset.data = static_cast<uint32_t>(line.integer());
  if (reset.domain == ResetSpec::kApb && reset.address == 0x0004)
    line.fail("the access after an APB reset reads CTRL, so CTRL cannot be written during it");
  if (reset.write && line.more()) {
    if (line.word() != "late") line.fail("reset during write takes late or nothing after its value");
    if (reset.domain != ResetSpec::kApb) line.fail("late is given for an APB reset alone only");
    if (reset.pulse > 0) line.fail("late places the fall of presetn, so it cannot follow pulse");
    reset.late = true;
  }

  // The access cut by a short core reset can hold the bus past the first
  // pclk cycle after the release.
  if (reset.early && (reset.pulse > 0 || reset.cycles > 0))
    line.fail("early cannot follow an access cut by a pulse or a reset of set cycles");

  // The testbench carries out a cut write in the model for the controls only.
  const uint32_t offset = reset.address & 0x3F;
  const bool control = reset.address == 0x0008 || reset.address == 0x000C ||
                       (reset.address >= 0x1000 && (offset == 0x00 || offset == 0x08));
  if (reset.domain == ResetSpec::kApb && reset.write && (reset.late || reset.pulse > 0) && !control)
    line.fail("an APB reset that may carry out its write takes LINK_CFG, CREDIT_CFG, PORT_CTRL or QUANTUM");
  return reset;
}

}  // namespace

uint64_t seed_hash(const std::string& text) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (const unsigned char c : text) {
    hash ^= c;
    hash *= 0x100000001B3ull;
  }
  return hash;
}

CaseSpec load_case(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error(path + ": cannot open");

  CaseSpec spec;
  const size_t slash = path.find_last_of('/');
  spec.name = path.substr(slash == std::string::npos ? 0 : slash + 1);
  spec.name = spec.name.substr(0, spec.name.find('.'));

  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    text = text.substr(0, text.find('#'));
    LineReader line{path + ":" + std::to_string(number), std::istringstream(text)};
    if (!line.more()) continue;
    const std::string key = line.word();

    if (key == "seed") {
      spec.seed = line.word();
    } else if (key == "build") {
      spec.build = line.word();
      if (spec.build != LPS_BUILD_NAME)
        line.fail("case is for build " + spec.build + ", this testbench is " + LPS_BUILD_NAME);
    } else if (key == "delay") {
      parse_delay(line, spec);
    } else if (key == "load") {
      spec.load = line.real();
    } else if (key == "burst") {
      spec.burst = line.real();
      if (spec.burst < 1.0) line.fail("mean burst length below 1");
    } else if (key == "hotspot") {
      spec.hotspot = line.real();
    } else if (key == "classes") {
      for (double& weight : spec.class_mix) weight = line.real();
    } else if (key == "flow") {
      FlowSpec flow;
      flow.inputs = line.ports();
      flow.out_port = line.port();
      flow.tclass = line.tclass();
      flow.load = line.real();
      while (line.more()) {
        const std::string option = line.word();
        if (option == "cells") flow.cells = line.integer();
        else if (option == "at") flow.start = line.integer();
        else if (option == "every") flow.period = line.integer();
        else line.fail("unknown flow option " + option);
      }
      if (flow.period < 1) line.fail("flow period below 1");
      spec.flows.push_back(flow);
    } else if (key == "probe") {
      while (line.more()) spec.probes.push_back(line.port());
    } else if (key == "quantum") {
      QuantumSpec quantum;
      quantum.outputs = line.ports();
      const std::string first = line.word();
      if (first == "random") {
        quantum.random = true;
      } else {
        quantum.quantum[1] = static_cast<int>(line.to_integer(first));
        quantum.quantum[2] = static_cast<int>(line.integer());
        quantum.quantum[3] = static_cast<int>(line.integer());
      }
      spec.quanta.push_back(quantum);
    } else if (key == "pause") {
      PauseSpec pause;
      pause.outputs = line.ports();
      pause.fraction = line.real();
      pause.mean_length = line.real();
      spec.pauses.push_back(pause);
    } else if (key == "hold") {
      HoldSpec hold;
      hold.outputs = line.ports();
      hold.at = line.integer();
      hold.length = line.integer();
      if (hold.length < 1) line.fail("hold length below 1");
      spec.holds.push_back(hold);
    } else if (key == "xoff") {
      spec.xoff_threshold = static_cast<int>(line.integer());
    } else if (key == "inject") {
      parse_inject(line, spec);
    } else if (key == "reset") {
      spec.resets.push_back(parse_reset(line));
      if (spec.resets.size() > 1 && spec.resets.back().at <= spec.resets[spec.resets.size() - 2].at)
        line.fail("resets must be in slot order");
    } else if (key == "rtt") {
      spec.rtt = static_cast<int>(line.integer());
      if (spec.rtt < 1 || spec.rtt > 64) line.fail("R outside 1 to 64");
    } else if (key == "down") {
      spec.down = line.ports();
    } else if (key == "silent") {
      SilentSpec silent;
      silent.ports = line.ports();
      if (line.more()) {
        if (line.word() != "until") line.fail("silent takes until after its ports");
        silent.until = line.integer();
        if (silent.until < 0) line.fail("silent until a negative slot");
      }
      spec.silent.push_back(silent);
    } else if (key == "assertions") {
      const std::string state = line.word();
      if (state != "on" && state != "off") line.fail("assertions takes on or off");
      spec.assertions = state == "on";
    } else if (key == "config" || key == "write" || key == "read") {
      AccessSpec access;
      access.write = key != "read";
      if (key != "config") access.at = line.integer();
      access.address = line.address();
      const std::string value = line.word();
      if (value == "model" && key == "read")
        access.from_model = true;
      else
        access.data = static_cast<uint32_t>(line.to_integer(value));
      while (line.more()) {
        const std::string option = line.word();
        if (option == "error") access.error = true;
        else if (option == "mask" && !access.write) access.mask = static_cast<uint32_t>(line.integer());
        else if (option == "strobe" && access.write) access.strobe = static_cast<uint32_t>(line.integer()) & 0xF;
        else line.fail("unknown access option " + option);
      }
      spec.accesses.push_back(access);
    } else if (key == "watch") {
      WatchSpec watch;
      const std::string name = line.word();
      const auto found = kPortRegisters.find(name);
      if (found == kPortRegisters.end()) line.fail("watch takes a port register, not " + name);
      watch.offset = found->second;
      watch.ports = line.ports();
      watch.from = line.integer();
      watch.until = line.integer();
      if (watch.until <= watch.from) line.fail("watch ends before it starts");
      spec.watches.push_back(watch);
    } else if (key == "force") {
      const PortRange ports = line.ports();
      const long at = line.integer();
      const std::string state = line.word();
      if (state != "on" && state != "off") line.fail("force takes on or off");
      for (int p = ports.first; p <= ports.last; ++p) {
        AccessSpec access;
        access.at = at;
        access.address = 0x1000u + 0x40u * static_cast<uint32_t>(p);
        access.data = state == "on" ? 3u : 1u;
        spec.accesses.push_back(access);
      }
    } else if (key == "slots") {
      spec.slots = line.integer();
    } else if (key == "drain") {
      spec.drain = line.integer();
    } else if (key == "measure") {
      spec.warmup = line.integer();
      spec.window = line.integer();
    } else if (key == "target") {
      parse_target(line, spec);
    } else if (key == "check") {
      while (line.more()) {
        const std::string name = line.word();
        if (!kCheckNames.count(name)) line.fail("unknown check " + name);
        spec.checks.insert(name);
      }
    } else {
      line.fail("unknown keyword " + key);
    }
    if (line.more()) line.fail("extra text after " + key);
  }

  if (spec.seed.empty()) throw std::runtime_error(path + ": no seed");
  if (spec.build.empty()) throw std::runtime_error(path + ": no build");
  std::stable_sort(spec.accesses.begin(), spec.accesses.end(),
                   [](const AccessSpec& a, const AccessSpec& b) { return a.at < b.at; });
  if (spec.check("cells") && spec.drain == 0)
    throw std::runtime_error(path + ": the cells check needs a drain");
  return spec;
}

}  // namespace tb
