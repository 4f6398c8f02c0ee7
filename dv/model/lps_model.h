// =============================================================================
// lps_model.h : slot-level reference model of the scheduler
// =============================================================================
#pragma once

#include <array>
#include <memory>
#include <cstdint>
#include <vector>

namespace lps {

// ---------------------------------------------------------------------------
// Controls as written through the registers
// ---------------------------------------------------------------------------
struct ModelConfig {
  int ports = 64;
  int classes = 4;
  int engines = 1;
  bool enable = false;
  int rtt_max = 64;        // R as written
  int up_thresh = 8;
  int down_thresh = 4;
  int down_window = 32;
  int credit_cap = 128;
  std::vector<bool> port_enable;                // default all true
  std::vector<bool> force_down;                 // default all false
  std::vector<std::array<int, 4>> quantum;      // [output][class], 1..3 used
};

struct Xbar {
  bool valid = false;
  int in_port = 0;
};

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------
class Model {
 public:
  explicit Model(const ModelConfig& cfg);

  // New controls, in effect from the next step().
  void set_config(const ModelConfig& cfg);

  // Advance one slot. rx_valid and rx_word are the ingress words sampled in
  // the slot being stepped (slot() before the call). Afterwards tx_valid(),
  // tx_word() and xbar() give what the block drives in the next slot.
  void step(const std::vector<bool>& rx_valid,
            const std::vector<uint64_t>& rx_word);

  uint64_t slot() const;                        // next slot to be stepped
  bool tx_valid(int port) const;
  uint64_t tx_word(int port) const;
  Xbar xbar(int engine, int out_port) const;

  // Introspection for invariant checks and tests
  int image(int in_port, int out_port, int tclass) const;      // I
  int inflight(int in_port, int out_port, int tclass) const;   // N
  int link_state(int port) const;               // lps_link_state_e value
  int rtt(int port) const;
  int delay(int port) const;
  bool suspect(int port) const;
  // grants of the matching committed during the last step (engine A, then B)
  // as (input, output, class), for invariant checks
  struct Grant { int engine, in_port, out_port, tclass; };
  const std::vector<Grant>& last_commits() const;

 private:
  struct Impl;
  std::shared_ptr<Impl> impl_;
};

}  // namespace lps
