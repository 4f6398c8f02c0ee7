// =============================================================================
// sys_case.cpp : system testbench case parser
// =============================================================================
#include "sys_case.h"

#include <map>
#include <set>
#include <stdexcept>

#include "case_line.h"

namespace sys_tb {

namespace {

const std::map<std::string, uint32_t> kCardRegisters = {
    {"FLUSH_TIMEOUT", 0x010}, {"BUCKET", 0x014},     {"ADM_RESERVE", 0x024},
    {"LOCK_LOSS", 0x028},     {"ADM_CLASS0", 0x050}, {"ADM_CLASS1", 0x054},
    {"ADM_CLASS2", 0x058},    {"ADM_CLASS3", 0x05C}};

const std::set<std::string> kTargets = {"packets", "drops", "cellrate", "nulls", "missed", "dropped"};

}  // namespace

SysSpec load_sys_case(const std::string& path) {
  SysSpec spec;
  spec.name = itm_tb::case_name(path);
  itm_tb::CaseSpec& card = spec.card;
  card.class_mix = {1.0, 1.0, 1.0, 1.0};

  itm_tb::read_case_file(path, [&](itm_tb::CaseLine& line, const std::string& key) {
    if (key == "seed") {
      spec.seed = line.word();
    } else if (key == "build") {
      spec.build = line.word();
    } else if (key == "rtt") {
      spec.rtt = static_cast<int>(line.integer());
      if (spec.rtt < 1 || spec.rtt > 64) line.fail("R outside 1 to 64");
    } else if (key == "delay") {
      spec.grant_delay = static_cast<int>(line.integer());
      if (spec.grant_delay < 4 || spec.grant_delay > 48) line.fail("grant delay outside 4 to 48");
    } else if (key == "links") {
      spec.links_max = static_cast<int>(line.integer());
      if (spec.links_max < 1) line.fail("links below 1");
    } else if (key == "link") {
      LinkSpec link;
      link.port = static_cast<int>(line.integer());
      link.grant = static_cast<int>(line.integer());
      link.ingress = static_cast<int>(line.integer());
      if (link.port < 0 || link.port >= kCards) line.fail("port outside 0 to 7");
      if (link.grant < 0 || link.ingress < 1) line.fail("grant link below 0 or ingress link below 1");
      spec.links.push_back(link);
    } else if (key == "offset") {
      spec.offset_max = static_cast<int>(line.integer());
      if (spec.offset_max < 0 || spec.offset_max > 64) line.fail("offset outside 0 to 64");
    } else if (key == "egress") {
      spec.egress_drain = static_cast<int>(line.integer());
      if (spec.egress_drain < 1) line.fail("egress drain below 1");
    } else if (key == "xoff") {
      spec.xoff_threshold = static_cast<int>(line.integer());
      if (spec.xoff_threshold < 1) line.fail("XOFF threshold below 1");
    } else if (key == "pause") {
      PauseSpec pause;
      pause.output = static_cast<int>(line.integer());
      pause.fraction = line.probability();
      pause.length = line.real();
      if (pause.output < 0 || pause.output >= kCards || pause.fraction >= 1.0 || pause.length < 1.0)
        line.fail("bad pause");
      spec.pauses.push_back(pause);
    } else if (key == "credit") {
      spec.credit_capacity = static_cast<int>(line.integer());
      if (spec.credit_capacity < 1 || spec.credit_capacity > 255) line.fail("credit capacity outside 1 to 255");
    } else if (key == "apb") {
      const std::string mode = line.word();
      if (mode != "shared" && mode != "selected") line.fail("apb is shared or selected");
      spec.apb_shared = mode == "shared";
    } else if (key == "corrupt") {
      spec.grant_corrupt = line.probability();
    } else if (key == "reset") {
      ResetSpec reset;
      reset.slot = line.integer();
      reset.length = line.integer();
      if (reset.slot < 0 || reset.length < 1) line.fail("reset slot below 0 or length below 1");
      if (!spec.resets.empty() && reset.slot <= spec.resets.back().slot) line.fail("resets out of order");
      spec.resets.push_back(reset);
    } else if (key == "load") {
      card.load = line.real();
      if (card.load < 0.0 || card.load > 1.0) line.fail("load outside 0 to 1");
    } else if (key == "burst") {
      card.burst = line.real();
      if (card.burst < 1.0) line.fail("burst below 1");
    } else if (key == "hotspot") {
      card.hotspot = line.probability();
    } else if (key == "size") {
      itm_tb::read_sizes(line, itm_tb::kPacketMin, itm_tb::kPacketMax, "64 to 9,216", card.sizes);
    } else if (key == "classes") {
      for (double& weight : card.class_mix) weight = line.real();
    } else if (key == "outputs") {
      card.output_first = static_cast<int>(line.integer());
      card.output_last = static_cast<int>(line.integer());
      if (card.output_first < 0 || card.output_last < card.output_first || card.output_last >= kCards)
        line.fail("bad output range");
    } else if (key == "dram") {
      if (!itm_tb::read_latency(line, line.word(), card.dram)) line.fail("dram setting is write or read");
      itm_tb::check_latency(line, card.dram);
    } else if (key == "pages") {
      card.pages = static_cast<int>(line.integer());
      if (card.pages < 1 || card.pages > itm_tb::kBuildPages) line.fail("pages outside the build's");
    } else if (key == "config") {
      const std::string name = line.word();
      const auto entry = kCardRegisters.find(name);
      if (entry == kCardRegisters.end()) line.fail("unknown card register " + name);
      card.writes.push_back({entry->second, static_cast<uint32_t>(line.integer())});
    } else if (key == "slots") {
      spec.slots = line.integer();
    } else if (key == "drain") {
      spec.drain = line.integer();
    } else if (key == "watchdog") {
      spec.watchdog = line.integer();
    } else if (key == "target") {
      SysTarget target;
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
  if (spec.build != LPS_SYS_BUILD_NAME)
    throw std::runtime_error(path + ": case of build " + spec.build + ", testbench of " + LPS_SYS_BUILD_NAME);

  for (const ResetSpec& reset : spec.resets)
    if (reset.slot >= spec.slots)
      throw std::runtime_error(path + ": reset in slot " + std::to_string(reset.slot) + ", after the traffic");

  // card RTT plus one slot of margin within R
  const int room = spec.rtt - 1 - spec.grant_delay;
  if (spec.links_max < 0) spec.links_max = room;
  if (spec.links_max < 1 || spec.links_max > room)
    throw std::runtime_error(path + ": links up to " + std::to_string(spec.links_max) + " slots, R - 1 - D is " +
                             std::to_string(room));
  for (const LinkSpec& link : spec.links)
    if (link.grant + link.ingress > room)
      throw std::runtime_error(path + ": port " + std::to_string(link.port) + " links above R - 1 - D");
  return spec;
}

}  // namespace sys_tb
