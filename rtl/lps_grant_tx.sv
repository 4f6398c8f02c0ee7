// =============================================================================
// lps_grant_tx.sv : grant word encoding and history ring writes
// =============================================================================

module lps_grant_tx
  import lps_pkg::*;
#(
    parameter  lps_cfg_t    CFG     = LPS_CFG_IQ64,
    parameter  type         grant_t = lps_grant_t,
    localparam int unsigned P       = CFG.ports,
    localparam int unsigned E       = CFG.engines
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic         [PHASE_W-1:0]             phase,
    // The sequence number needs only the low bits of the slot number, and the
    // marker request is the only link field used.
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [ SLOT_W-1:0]             slot,
    // verilator lint_on UNUSEDSIGNAL
    input  grant_t       [      E-1:0][     P-1:0] tx_rec,
    // verilator lint_off UNUSEDSIGNAL
    input  lps_link_t    [      P-1:0]             link,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [      P-1:0]             tx_valid,
    output logic         [      P-1:0][WORD_W-1:0] tx_word,
    output lps_ring_wr_t [      P-1:0]             ring_wr
);

  localparam logic [PHASE_W-1:0] PH_BUILD = PHASE_W'(SLOT_CYCLES - 1);

  localparam logic [CRC_W-1:0] CRC_OF_ZERO = lps_crc16('0);

  function automatic grant_t clean(input grant_t rec);
    return rec.valid ? rec : '0;
  endfunction

  // ===========================================================================
  // Word encoding
  // ===========================================================================

  // Grant B of a zero-delay port is validated in phase 7 itself. Its fields
  // settle early, so the CRC is built both with and without it and the late
  // valid bit only selects. The CRC is affine, so grant B adds its own term.
  lps_grant_word_t [    P-1:0] word_next;
  logic            [SEQ_W-1:0] next_seq;

  assign next_seq = SEQ_W'(slot) + 1'b1;

  for (genvar p = 0; p < P; p++) begin : g_encode
    lps_grant_word_t             base;
    lps_grant_word_t             with_b;
    logic                        b_valid;
    logic            [CRC_W-1:0] base_crc;
    logic            [CRC_W-1:0] b_term;

    always_comb begin
      base         = '0;
      base.seq     = next_seq;
      base.marker  = link[p].marker_req;
      base.grant_a = clean(tx_rec[0][p]);

      with_b       = '0;
      b_valid      = 1'b0;
      if (E > 1) begin
        with_b.grant_b       = tx_rec[E-1][p];
        with_b.grant_b.valid = 1'b1;
        b_valid              = tx_rec[E-1][p].valid;
      end

      base_crc = lps_crc16(base[WORD_W-1:CRC_W]);
      b_term   = lps_crc16(with_b[WORD_W-1:CRC_W]) ^ CRC_OF_ZERO;
    end

    always_comb begin
      word_next[p]     = b_valid ? base | with_b : base;
      word_next[p].crc = b_valid ? base_crc ^ b_term : base_crc;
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

    a_tx_grants_need_link :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid[p] && !link[p].up |-> !word_q[p].grant_a.valid && !word_q[p].grant_b.valid);

    a_tx_reserved_zero :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid[p] |-> word_q[p].reserved == '0);
  end
`endif

endmodule
