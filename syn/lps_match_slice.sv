// =============================================================================
// lps_match_slice.sv : one grant and accept iteration, registered
// =============================================================================

module lps_match_slice
  import lps_pkg::*;
#(
    parameter  int unsigned P       = 64,
    parameter  int unsigned INPUTS  = P,
    localparam int unsigned INDEX_W = $clog2(P),
    localparam int unsigned TIERS   = 2
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [     P-1:0][  TIERS-1:0][      P-1:0] req_in,
    input  logic [     P-1:0][      P-1:0]              grant_mask_in,
    input  logic [     P-1:0]                           got_grant_in,
    input  logic [     P-1:0]                           matched_in,
    input  logic [     P-1:0][      P-1:0]              accept_onehot_in,
    input  logic [     P-1:0][INDEX_W-1:0]              accept_start_in,
    input  logic [     P-1:0][      P-1:0][CLASS_W-1:0] pair_class_in,
    output logic [INPUTS-1:0][      P-1:0]              chosen_out,
    output logic [INPUTS-1:0][INDEX_W-1:0]              chosen_output_out,
    output logic [INPUTS-1:0][CLASS_W-1:0]              chosen_class_out,
    output logic [INPUTS-1:0]                           got_grant_out
);

  // ===========================================================================
  // Launch registers
  // ===========================================================================

  logic [P-1:0][  TIERS-1:0][      P-1:0] req;
  logic [P-1:0][      P-1:0]              grant_mask;
  logic [P-1:0]                           got_grant;
  logic [P-1:0]                           output_matched;
  logic [P-1:0][      P-1:0]              accept_onehot;
  logic [P-1:0][INDEX_W-1:0]              accept_start;
  logic [P-1:0][      P-1:0][CLASS_W-1:0] pair_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req            <= '0;
      grant_mask     <= '0;
      got_grant      <= '0;
      output_matched <= '0;
      accept_onehot  <= '0;
      accept_start   <= '0;
      pair_class     <= '0;
    end else begin
      req            <= req_in;
      grant_mask     <= grant_mask_in;
      got_grant      <= got_grant_in;
      output_matched <= matched_in;
      accept_onehot  <= accept_onehot_in;
      accept_start   <= accept_start_in;
      pair_class     <= pair_class_in;
    end
  end

  // ===========================================================================
  // Request masking
  // ===========================================================================

  logic [P-1:0][TIERS-1:0][P-1:0] masked_req;

  always_comb begin
    for (int o = 0; o < P; o++) begin
      for (int t = 0; t < TIERS; t++) begin
        masked_req[o][t] = req[o][t] & ~got_grant;
      end
    end
  end

  // ===========================================================================
  // Grant arbiters
  // ===========================================================================

  logic [P-1:0][TIERS-1:0][      P-1:0] grant_onehot;
  logic [P-1:0][TIERS-1:0][INDEX_W-1:0] grant_index;
  logic [P-1:0][TIERS-1:0]              grant_valid;

  for (genvar o = 0; o < P; o++) begin : g_grant
    for (genvar t = 0; t < TIERS; t++) begin : g_tier
      lps_rr_arb #(
          .N(P)
      ) u_arb (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (masked_req[o][t]),
          .start_mask(grant_mask[o]),
          .grant     (grant_onehot[o][t]),
          .index     (grant_index[o][t]),
          .valid     (grant_valid[o][t])
      );
    end
  end

  // ===========================================================================
  // Output gating and offers
  // ===========================================================================

  logic [P-1:0][P-1:0] accept_column;
  logic [P-1:0]        output_taken;
  logic [P-1:0][P-1:0] accept_mask;

  for (genvar o = 0; o < P; o++) begin : g_accept_column
    for (genvar i = 0; i < P; i++) begin : g_input
      assign accept_column[o][i] = accept_onehot[i][o];
    end
  end

  always_comb begin
    for (int o = 0; o < P; o++) begin
      output_taken[o] = output_matched[o] || (|accept_column[o]);
    end
    for (int i = 0; i < P; i++) begin
      accept_mask[i] = {P{1'b1}} << accept_start[i];
    end
  end

  // The offer net is kept so that the grant half of the path can be timed on
  // its own. It costs one optimization boundary between the two halves.
  (* keep *)logic [INPUTS-1:0][TIERS-1:0][P-1:0] offer;

  // A cut-down slice keeps the highest inputs, whose grant bits sit at the end
  // of the arbiter prefix chain.
  for (genvar k = 0; k < INPUTS; k++) begin : g_offer_input
    localparam int unsigned I = P - INPUTS + k;

    for (genvar o = 0; o < P; o++) begin : g_output
      assign offer[k][0][o] = grant_onehot[o][0][I] && !output_taken[o];
      assign offer[k][1][o] = grant_onehot[o][1][I] && !grant_valid[o][0] && !output_taken[o];
    end
  end

  // ===========================================================================
  // Accept arbiters
  // ===========================================================================

  logic [INPUTS-1:0][TIERS-1:0][      P-1:0] accept_tier_onehot;
  logic [INPUTS-1:0][TIERS-1:0][INDEX_W-1:0] accept_tier_index;
  logic [INPUTS-1:0][TIERS-1:0][CLASS_W-1:0] accept_tier_class;
  logic [INPUTS-1:0][TIERS-1:0]              accept_tier_valid;

  for (genvar k = 0; k < INPUTS; k++) begin : g_accept
    localparam int unsigned I = P - INPUTS + k;

    for (genvar t = 0; t < TIERS; t++) begin : g_tier
      lps_rr_arb #(
          .N(P)
      ) u_arb (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (offer[k][t]),
          .start_mask(accept_mask[I]),
          .grant     (accept_tier_onehot[k][t]),
          .index     (accept_tier_index[k][t]),
          .valid     (accept_tier_valid[k][t])
      );

      always_comb begin
        accept_tier_class[k][t] = '0;
        for (int o = 0; o < P; o++) begin
          accept_tier_class[k][t] |= pair_class[I][o] & {CLASS_W{accept_tier_onehot[k][t][o]}};
        end
      end
    end
  end

  // ===========================================================================
  // Capture registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_out        <= '0;
      chosen_output_out <= '0;
      chosen_class_out  <= '0;
      got_grant_out     <= '0;
    end else begin
      for (int i = 0; i < INPUTS; i++) begin
        got_grant_out[i] <= accept_tier_valid[i][0] || accept_tier_valid[i][1];
        if (accept_tier_valid[i][0]) begin
          chosen_out[i]        <= accept_tier_onehot[i][0];
          chosen_output_out[i] <= accept_tier_index[i][0];
          chosen_class_out[i]  <= accept_tier_class[i][0];
        end else begin
          chosen_out[i]        <= accept_tier_onehot[i][1];
          chosen_output_out[i] <= accept_tier_index[i][1];
          chosen_class_out[i]  <= accept_tier_class[i][1];
        end
      end
    end
  end

endmodule
