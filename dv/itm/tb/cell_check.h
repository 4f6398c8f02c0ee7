// =============================================================================
// cell_check.h : cell header checks and per-VOQ packet reassembly
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "itm_case.h"
#include "packet_source.h"

namespace itm_tb {

using CellBytes = std::array<uint8_t, kCellBytes>;

struct Header {
  bool null_cell = false;
  int source = 0;
  int out_port = 0;
  int tclass = 0;
  int seq = 0;
  int used = 0;
  int crc = 0;
  bool reserved_zero = true;

  int voq() const { return out_port * kClasses + tclass; }
};

uint16_t header_crc(const uint8_t* bytes);
Header parse_header(const uint8_t* bytes);

// Every cell that leaves the card, checked against its grant, the cell
// written to DRAM and the packets taken at the input.
class CellChecker {
 public:
  CellChecker(int card_port, bool errors_expected);

  // Input packets in start order, and cells as written to DRAM
  void packet(const Packet& packet);
  void written(const CellBytes& cell, bool write_error);

  // Returns false when the cell was a null cell.
  bool cell(long slot, int sub, int voq, const CellBytes& cell);

  // Undelivered packets at the end, each with its id
  std::vector<Packet> undelivered() const;
  long skipped_count() const { return static_cast<long>(skipped_.size()); }

  std::vector<std::string>& errors() { return errors_; }
  long data_cells() const { return data_cells_; }
  long null_cells() const { return null_cells_; }
  long packets_delivered() const { return packets_delivered_; }
  long packets_aborted() const { return packets_aborted_; }
  long payload_bytes() const { return payload_bytes_; }
  bool errors_expected() const { return errors_expected_; }

 private:
  struct Voq {
    int expect_seq = 0;
    bool in_packet = false;
    bool broken = false;            // a cell of the packet in progress was lost
    int pkt_len = 0;
    std::vector<uint8_t> bytes;
    std::deque<Packet> queue;
  };

  void error(long slot, const std::string& text);
  void segments(long slot, Voq& voq, int index, const CellBytes& cell, const Header& header);
  void complete(long slot, Voq& voq, int index, bool aborted);

  int card_port_;
  bool errors_expected_;
  std::array<Voq, kVoqs> voqs_;
  std::map<uint64_t, std::pair<CellBytes, bool>> written_;  // (voq, seq) to cell and write error
  std::vector<Packet> skipped_;
  std::vector<std::string> errors_;
  long data_cells_ = 0;
  long null_cells_ = 0;
  long packets_delivered_ = 0;
  long packets_aborted_ = 0;
  long payload_bytes_ = 0;
};

}  // namespace itm_tb
