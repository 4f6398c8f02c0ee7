// =============================================================================
// words.h : control word fields and CRC-16
// =============================================================================
#pragma once

#include <cstdint>

namespace tb {

#ifndef LPS_PORTS
#define LPS_PORTS 64
#endif

constexpr int kPorts = LPS_PORTS;  // ports of the build under test
constexpr int kClasses = 4;
constexpr int kSnapMax = 511;

uint16_t crc16(uint64_t word);
uint64_t seal(uint64_t word);
bool crc_ok(uint64_t word);

// ---------------------------------------------------------------------------
// Ingress word
// ---------------------------------------------------------------------------
struct Arrival {
  int out_port = 0;
  int tclass = 0;
};

struct IngressWord {
  int seq = 0;
  int arr_count = 0;
  Arrival arr[2];
  int snap_count = 0;
  int status = 0;
  int egress_fc = 0;
  bool egress_empty = false;
  bool marker_echo = false;
};

uint64_t encode(const IngressWord& word);
IngressWord decode_ingress(uint64_t word);

// ---------------------------------------------------------------------------
// Grant word
// ---------------------------------------------------------------------------
struct Grant {
  bool valid = false;
  int out_port = 0;
  int tclass = 0;
};

struct GrantWord {
  int seq = 0;
  bool marker = false;
  Grant grant[2];
  uint32_t reserved = 0;
};

uint64_t encode(const GrantWord& word);
GrantWord decode_grant(uint64_t word);

}  // namespace tb
