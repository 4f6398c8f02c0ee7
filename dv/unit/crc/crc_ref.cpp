// =============================================================================
// crc_ref.cpp : table-driven CRC-16 CCITT reference
// =============================================================================
#include <array>
#include <cstdint>

#include "svdpi.h"

namespace {

// byte table for polynomial 0x1021, MSB first
std::array<uint16_t, 256> make_table() {
  std::array<uint16_t, 256> table{};
  for (int byte = 0; byte < 256; ++byte) {
    uint16_t value = static_cast<uint16_t>(byte << 8);
    for (int bit = 0; bit < 8; ++bit)
      value = (value & 0x8000) ? static_cast<uint16_t>((value << 1) ^ 0x1021)
                               : static_cast<uint16_t>(value << 1);
    table[byte] = value;
  }
  return table;
}

const std::array<uint16_t, 256> kTable = make_table();

}  // namespace

// CRC of word bits 63:16, taken as six bytes from the most significant one
extern "C" int crc_ref_word(long long word) {
  uint16_t crc = 0xFFFF;
  const uint64_t bits = static_cast<uint64_t>(word);
  for (int shift = 56; shift >= 16; shift -= 8) {
    const uint8_t byte = static_cast<uint8_t>(bits >> shift);
    crc = static_cast<uint16_t>((crc << 8) ^ kTable[((crc >> 8) ^ byte) & 0xFF]);
  }
  return crc;
}

// check value of the catalogue, over the ASCII bytes "123456789"
extern "C" int crc_ref_check() {
  uint16_t crc = 0xFFFF;
  for (const char* text = "123456789"; *text; ++text)
    crc = static_cast<uint16_t>((crc << 8) ^
                                kTable[((crc >> 8) ^ static_cast<uint8_t>(*text)) & 0xFF]);
  return crc;
}
