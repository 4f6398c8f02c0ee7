// =============================================================================
// words.cpp : control word fields and CRC-16
// =============================================================================
#include "words.h"

namespace tb {

namespace {

uint64_t field(uint64_t word, int high, int low) {
  return (word >> low) & ((uint64_t{1} << (high - low + 1)) - 1);
}

uint64_t place(uint64_t value, int high, int low) {
  return (value & ((uint64_t{1} << (high - low + 1)) - 1)) << low;
}

}  // namespace

// ---------------------------------------------------------------------------
// CRC
// ---------------------------------------------------------------------------
uint16_t crc16(uint64_t word) {
  uint16_t crc = 0xFFFF;
  for (int bit = 63; bit >= 16; --bit) {
    const bool feedback = ((crc >> 15) ^ (word >> bit)) & 1;
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

uint64_t seal(uint64_t word) {
  return (word & ~uint64_t{0xFFFF}) | crc16(word);
}

bool crc_ok(uint64_t word) { return crc16(word) == (word & 0xFFFF); }

// ---------------------------------------------------------------------------
// Ingress word
// ---------------------------------------------------------------------------
uint64_t encode(const IngressWord& word) {
  uint64_t bits = place(word.seq, 63, 56) | place(word.arr_count, 55, 54);
  if (word.arr_count > 0)
    bits |= place(word.arr[0].out_port, 53, 48) | place(word.arr[0].tclass, 47, 46);
  if (word.arr_count > 1)
    bits |= place(word.arr[1].out_port, 45, 40) | place(word.arr[1].tclass, 39, 38);
  bits |= place(word.snap_count, 37, 29) | place(word.status, 28, 26);
  bits |= place(word.egress_fc, 25, 18) | place(word.egress_empty, 17, 17);
  bits |= place(word.marker_echo, 16, 16);
  return seal(bits);
}

IngressWord decode_ingress(uint64_t word) {
  IngressWord out;
  out.seq = static_cast<int>(field(word, 63, 56));
  out.arr_count = static_cast<int>(field(word, 55, 54));
  out.arr[0] = {static_cast<int>(field(word, 53, 48)), static_cast<int>(field(word, 47, 46))};
  out.arr[1] = {static_cast<int>(field(word, 45, 40)), static_cast<int>(field(word, 39, 38))};
  out.snap_count = static_cast<int>(field(word, 37, 29));
  out.status = static_cast<int>(field(word, 28, 26));
  out.egress_fc = static_cast<int>(field(word, 25, 18));
  out.egress_empty = field(word, 17, 17);
  out.marker_echo = field(word, 16, 16);
  return out;
}

// ---------------------------------------------------------------------------
// Grant word
// ---------------------------------------------------------------------------
uint64_t encode(const GrantWord& word) {
  uint64_t bits = place(word.seq, 63, 56) | place(word.marker, 55, 55);
  const Grant& a = word.grant[0];
  const Grant& b = word.grant[1];
  if (a.valid) bits |= place(1, 54, 54) | place(a.out_port, 53, 48) | place(a.tclass, 47, 46);
  if (b.valid) bits |= place(1, 45, 45) | place(b.out_port, 44, 39) | place(b.tclass, 38, 37);
  bits |= place(word.reserved, 36, 16);
  return seal(bits);
}

GrantWord decode_grant(uint64_t word) {
  GrantWord out;
  out.seq = static_cast<int>(field(word, 63, 56));
  out.marker = field(word, 55, 55);
  out.grant[0] = {field(word, 54, 54) != 0, static_cast<int>(field(word, 53, 48)),
                  static_cast<int>(field(word, 47, 46))};
  out.grant[1] = {field(word, 45, 45) != 0, static_cast<int>(field(word, 44, 39)),
                  static_cast<int>(field(word, 38, 37))};
  out.reserved = static_cast<uint32_t>(field(word, 36, 16));
  return out;
}

}  // namespace tb
