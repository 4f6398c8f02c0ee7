// =============================================================================
// traffic.cpp : on-off bursty traffic with a hot spot at port 0
// =============================================================================
#include "traffic.h"

#include <numeric>

#include "words.h"

namespace tb {

TrafficGenerator::TrafficGenerator(const CaseSpec& spec, uint64_t seed) : spec_(spec) {
  // A burst starts in an idle slot with this probability, so that bursts of
  // mean length b and geometric idle gaps give the offered load. With b = 1
  // every slot carries a cell with probability load (Bernoulli).
  const double load = spec.load;
  const double burst = spec.burst;
  if (load > 0.0) start_probability_ = load / (burst * (1.0 - load) + load);

  for (int port = 0; port < kPorts; ++port)
    sources_.push_back(Source{std::mt19937_64(seed ^ (0x9E3779B97F4A7C15ull * (port + 1)))});
  flow_sent_.assign(spec.flows.size(), std::vector<long>(kPorts, 0));
}

int TrafficGenerator::pick_class(std::mt19937_64& rng) {
  const double total = std::accumulate(spec_.class_mix.begin(), spec_.class_mix.end(), 0.0);
  double draw = unit_(rng) * total;
  for (int c = 0; c < kClasses; ++c) {
    if (draw < spec_.class_mix[c]) return c;
    draw -= spec_.class_mix[c];
  }
  return kClasses - 1;
}

void TrafficGenerator::generate(int in_port, long traffic_slot, std::vector<Destination>& cells) {
  Source& source = sources_[in_port];
  const bool random_input = !spec_.never_up(in_port);

  // random traffic
  if (random_input && source.burst_left == 0 && start_probability_ > 0.0 &&
      unit_(source.rng) < start_probability_) {
    // geometric burst length with mean b, at least one cell
    long length = 1;
    if (spec_.burst > 1.0) {
      std::geometric_distribution<long> extra(1.0 / spec_.burst);
      length += extra(source.rng);
    }
    source.burst_left = length;
    const bool hot = unit_(source.rng) < spec_.hotspot;
    source.burst.out_port = hot ? 0 : static_cast<int>(source.rng() % kPorts);
    // Ports that never come up get no traffic, so draw again past them.
    while (spec_.never_up(source.burst.out_port))
      source.burst.out_port = static_cast<int>(source.rng() % kPorts);
    source.burst.tclass = pick_class(source.rng);
  }
  if (source.burst_left > 0) {
    cells.push_back(source.burst);
    --source.burst_left;
  }

  // directed flows
  for (size_t f = 0; f < spec_.flows.size(); ++f) {
    const FlowSpec& flow = spec_.flows[f];
    if (!flow.inputs.contains(in_port)) continue;
    long& sent = flow_sent_[f][in_port];
    if (flow.cells > 0 && sent >= flow.cells) continue;
    if (traffic_slot < flow.start || (traffic_slot - flow.start) % flow.period != 0) continue;
    if (flow.load < 1.0 && unit_(source.rng) >= flow.load) continue;
    cells.push_back({flow.out_port, flow.tclass});
    ++sent;
  }

  // latency probes on an idle switch
  for (size_t k = 0; k < spec_.probes.size(); ++k) {
    if (spec_.probes[k] != in_port) continue;
    const long offset = traffic_slot - 8 - static_cast<long>(k) * 7;
    if (offset < 0 || offset % spec_.probe_gap != 0) continue;
    const long index = offset / spec_.probe_gap;
    if (index >= spec_.probe_cells) continue;
    cells.push_back({static_cast<int>((in_port + 1 + index) % kPorts), 0});
  }
}

}  // namespace tb
