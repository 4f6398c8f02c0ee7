// =============================================================================
// cell_check.cpp : cell header checks and per-VOQ packet reassembly
// =============================================================================
#include "cell_check.h"

#include <algorithm>

namespace itm_tb {

namespace {

constexpr size_t kErrorLimit = 20;
constexpr int kSeqWrap = 65536;

uint64_t cell_key(int voq, int seq) { return static_cast<uint64_t>(voq) << 16 | static_cast<uint64_t>(seq); }

}  // namespace

// -----------------------------------------------------------------------------
// Header
// -----------------------------------------------------------------------------

uint16_t header_crc(const uint8_t* bytes) {
  uint16_t crc = 0xFFFF;
  for (int i = 127; i >= 16; --i) {
    const int bit = (bytes[i / 8] >> (i % 8)) & 1;
    const bool feedback = ((crc >> 15) & 1) ^ bit;
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

Header parse_header(const uint8_t* bytes) {
  Header header;
  header.crc = bytes[0] | bytes[1] << 8;
  header.used = bytes[2];
  header.seq = bytes[3] | bytes[4] << 8;
  header.tclass = bytes[5] & 0x3;
  header.out_port = bytes[5] >> 2;
  header.source = bytes[6] & 0x3F;
  header.null_cell = (bytes[6] >> 6) & 1;
  header.reserved_zero = (bytes[6] >> 7) == 0;
  for (int i = 7; i < kHeaderBytes; ++i) header.reserved_zero &= bytes[i] == 0;
  return header;
}

// -----------------------------------------------------------------------------
// Checker
// -----------------------------------------------------------------------------

CellChecker::CellChecker(int card_port, bool errors_expected)
    : card_port_(card_port), errors_expected_(errors_expected) {}

void CellChecker::error(long slot, const std::string& text) {
  if (errors_.size() < kErrorLimit) errors_.push_back("slot " + std::to_string(slot) + " " + text);
}

void CellChecker::packet(const Packet& packet) {
  // a packet to an output above the build never leaves the card
  if (packet.voq() < kVoqs) voqs_[packet.voq()].queue.push_back(packet);
  else skipped_.push_back(packet);
}

void CellChecker::written(const CellBytes& cell, bool write_error) {
  const Header header = parse_header(cell.data());
  if (header.voq() >= kVoqs) return;
  written_[cell_key(header.voq(), header.seq)] = {cell, write_error};
}

bool CellChecker::cell(long slot, int sub, int voq, const CellBytes& cell) {
  const Header header = parse_header(cell.data());
  const std::string where = "sub-slot " + std::to_string(sub) + " VOQ " + std::to_string(voq) + ": ";

  if (header_crc(cell.data()) != header.crc) error(slot, where + "header CRC wrong");
  if (!header.reserved_zero) error(slot, where + "reserved header bits set");
  if (header.source != card_port_)
    error(slot, where + "source " + std::to_string(header.source) + ", card port " + std::to_string(card_port_));
  if (header.voq() != voq)
    error(slot, where + "cell of VOQ " + std::to_string(header.voq()) + " answers the grant");

  if (header.null_cell) {
    ++null_cells_;
    bool zero = header.seq == 0 && header.used == 0;
    for (int i = kHeaderBytes; i < kCellBytes; ++i) zero &= cell[i] == 0;
    if (!zero) error(slot, where + "null cell with seq, used or payload not zero");
    return false;
  }

  ++data_cells_;
  if (voq >= kVoqs) return true;
  Voq& state = voqs_[voq];
  if (header.used < 1 || header.used > kPayloadBytes) error(slot, where + "used " + std::to_string(header.used));

  // per-VOQ sequence, with gaps only for cells discarded after DRAM errors
  const int ahead = (header.seq - state.expect_seq + kSeqWrap) % kSeqWrap;
  if (ahead != 0) {
    if (ahead < kSeqWrap / 2) {
      if (!errors_expected_)
        error(slot, where + "seq " + std::to_string(header.seq) + ", expected " + std::to_string(state.expect_seq));
      if (state.in_packet) state.broken = true;
    } else {
      error(slot, where + "seq " + std::to_string(header.seq) + " repeats an earlier cell, expected " +
                      std::to_string(state.expect_seq));
    }
  }
  state.expect_seq = (header.seq + 1) % kSeqWrap;

  // the same bytes as written to DRAM
  const auto found = written_.find(cell_key(voq, header.seq));
  if (found == written_.end()) {
    error(slot, where + "seq " + std::to_string(header.seq) + " was never written to DRAM");
  } else {
    if (found->second.second) error(slot, where + "seq " + std::to_string(header.seq) + " departed after a failed write");
    if (found->second.first != cell) {
      int first = 0;
      while (first < kCellBytes && found->second.first[first] == cell[first]) ++first;
      error(slot, where + "seq " + std::to_string(header.seq) + " differs from its DRAM write at byte " +
                      std::to_string(first));
    }
    written_.erase(found);
  }

  for (int i = kHeaderBytes + std::min(header.used, kPayloadBytes); i < kCellBytes; ++i)
    if (cell[i] != 0) {
      error(slot, where + "payload byte " + std::to_string(i - kHeaderBytes) + " beyond used not zero");
      break;
    }
  segments(slot, state, voq, cell, header);
  return true;
}

void CellChecker::segments(long slot, Voq& state, int index, const CellBytes& cell, const Header& header) {
  const std::string where = "VOQ " + std::to_string(index) + " seq " + std::to_string(header.seq) + ": ";
  const int used = std::min(header.used, kPayloadBytes);
  int offset = 0;
  while (offset < used) {
    if (used - offset < kSegmentHeader) {
      error(slot, where + "segment header split at payload byte " + std::to_string(offset));
      return;
    }
    const uint8_t* at = cell.data() + kHeaderBytes + offset;
    const uint32_t value = at[0] | at[1] << 8 | at[2] << 16 | static_cast<uint32_t>(at[3]) << 24;
    const int length = value & 0xFF;
    const bool first = (value >> 8) & 1;
    const bool last = (value >> 9) & 1;
    const bool aborted = (value >> 10) & 1;
    const int pkt_len = (value >> 16) & 0x3FFF;
    if ((value >> 11) & 0x1F || value >> 30) error(slot, where + "reserved segment header bits set");
    if (length < 1 || length > kSegmentMax || offset + kSegmentHeader + length > used) {
      error(slot, where + "segment length " + std::to_string(length) + " at payload byte " + std::to_string(offset));
      return;
    }
    if (aborted && !last) error(slot, where + "abort flag on a segment that is not the last");
    if (!first && offset != 0) error(slot, where + "continuation segment at payload byte " + std::to_string(offset));
    if (!first && pkt_len != 0) error(slot, where + "pkt_len set on a continuation segment");
    if (!last && offset + kSegmentHeader + length != kPayloadBytes)
      error(slot, where + "segment ends before payload byte 239 and is not the last");

    payload_bytes_ += length;
    if (first) {
      if (state.in_packet && !state.broken) error(slot, where + "first segment inside an unfinished packet");
      state.in_packet = true;
      state.broken = false;
      state.pkt_len = pkt_len;
      state.bytes.clear();
    }
    if (state.in_packet) {
      state.bytes.insert(state.bytes.end(), at + kSegmentHeader, at + kSegmentHeader + length);
      if (last) complete(slot, state, index, aborted);
    } else if (!errors_expected_) {
      error(slot, where + "continuation segment without a first segment");
    }
    offset += kSegmentHeader + length;
  }
}

void CellChecker::complete(long slot, Voq& state, int index, bool aborted) {
  state.in_packet = false;
  const bool broken = state.broken;
  state.broken = false;

  const auto matches = [&](const Packet& packet) {
    if (static_cast<int>(state.bytes.size()) != packet.stored() || state.pkt_len != (packet.length & 0x3FFF))
      return false;
    for (int k = 0; k < packet.stored(); ++k)
      if (state.bytes[k] != packet_byte(packet.id, k)) return false;
    return true;
  };

  auto& queue = state.queue;
  const auto found = std::find_if(queue.begin(), queue.end(), matches);
  if (found == queue.end()) {
    if (broken) return;
    std::string text = "VOQ " + std::to_string(index) + ": packet of " + std::to_string(state.bytes.size()) +
                       " bytes, pkt_len " + std::to_string(state.pkt_len) + " matches no packet taken";
    if (!queue.empty())
      text += ", next is packet " + std::to_string(queue.front().id) + " of " + std::to_string(queue.front().stored()) +
              " bytes, pkt_len " + std::to_string(queue.front().length);
    error(slot, text);
    return;
  }
  if (found->aborted() != aborted)
    error(slot, "VOQ " + std::to_string(index) + ": packet " + std::to_string(found->id) + " abort flag " +
                    (aborted ? "set" : "clear"));
  skipped_.insert(skipped_.end(), queue.begin(), found);
  ++packets_delivered_;
  if (aborted) ++packets_aborted_;
  queue.erase(queue.begin(), found + 1);
}

std::vector<Packet> CellChecker::undelivered() const {
  std::vector<Packet> packets = skipped_;
  for (const Voq& state : voqs_) packets.insert(packets.end(), state.queue.begin(), state.queue.end());
  std::sort(packets.begin(), packets.end(), [](const Packet& a, const Packet& b) { return a.id < b.id; });
  return packets;
}

}  // namespace itm_tb
