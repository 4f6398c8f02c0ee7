// =============================================================================
// lps_grant_tx.sv : grant word encoding and history ring writes
// =============================================================================

module lps_grant_tx
  import lps_pkg::*;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ64,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned E = CFG.engines
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic         [PHASE_W-1:0]             phase,
    // The sequence number needs only the low bits of the slot number, and the
    // marker request is the only link field used.
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [ SLOT_W-1:0]             slot,
    // verilator lint_on UNUSEDSIGNAL
    input  lps_grant_t   [      E-1:0][     P-1:0] tx_rec,
    // verilator lint_off UNUSEDSIGNAL
    input  lps_link_t    [      P-1:0]             link,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [      P-1:0]             tx_valid,
    output logic         [      P-1:0][WORD_W-1:0] tx_word,
    output lps_ring_wr_t [      P-1:0]             ring_wr
);

  localparam logic [PHASE_W-1:0] PH_BUILD = PHASE_W'(SLOT_CYCLES - 1);

  localparam logic [CRC_W-1:0] CRC_OF_ZERO = lps_crc16('0);

  function automatic lps_grant_t clean(input lps_grant_t rec);
    return rec.valid ? rec : '0;
  endfunction

  // ===========================================================================
  // Word encoding
  // ===========================================================================

  // Grant B of a zero-delay port arrives late in phase 7 from engine B's
  // commit. Because the CRC is affine in the data, grant B gets its own short
  // XOR tree, which is folded into the CRC of the rest of the word.
  lps_grant_word_t [    P-1:0] word_next;
  logic            [SEQ_W-1:0] next_seq;

  assign next_seq = SEQ_W'(slot) + 1'b1;

  for (genvar p = 0; p < P; p++) begin : g_encode
    lps_grant_word_t early;
    lps_grant_word_t late;

    always_comb begin
      early         = '0;
      early.seq     = next_seq;
      early.marker  = link[p].marker_req;
      early.grant_a = clean(tx_rec[0][p]);

      late          = '0;
      late.grant_b  = (E > 1) ? clean(tx_rec[E-1][p]) : '0;
    end

    always_comb begin
      word_next[p] = early | late;
      word_next[p].crc = lps_crc16(early[WORD_W-1:CRC_W]) ^ lps_crc16(late[WORD_W-1:CRC_W]) ^
          CRC_OF_ZERO;
    end
  end

  // ===========================================================================
  // Word register
  // ===========================================================================

  lps_grant_word_t [P-1:0] word_q;
  logic                    word_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_q     <= '0;
    end else begin
      word_valid <= (phase == PH_BUILD);
      if (phase == PH_BUILD) word_q <= word_next;
    end
  end

  assign tx_valid = {P{word_valid}};

  // ===========================================================================
  // History ring writes
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < P; p++) begin
      tx_word[p]         = word_q[p];
      ring_wr[p].valid   = word_valid;
      ring_wr[p].pos     = word_q[p].seq[POS_W-1:0];
      ring_wr[p].grant_a = word_q[p].grant_a;
      ring_wr[p].grant_b = word_q[p].grant_b;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_tx_in_drive_phase :
  assert property (@(posedge clk) disable iff (!rst_n) |tx_valid |-> phase == PH_TX_DRIVE);

  for (genvar p = 0; p < P; p++) begin : g_assert_port
    a_tx_crc :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid[p] |-> tx_word[p][CRC_W-1:0] == lps_crc16(
        tx_word[p][WORD_W-1:CRC_W]
    ));

    a_tx_reserved_zero :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid[p] |-> word_q[p].reserved == '0);
  end
`endif

endmodule
