// =============================================================================
// lps_match.sv : iSLIP matching engine with commit validation
// =============================================================================

module lps_match
  import lps_pkg::*;
#(
    parameter lps_cfg_t    CFG    = LPS_CFG_IQ64,
    parameter int unsigned ENGINE = 0,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic          [PHASE_W-1:0]               phase,
    input  logic          [ SLOT_W-1:0]               slot,
    input  lps_pair_req_t [      P-1:0][P-1:0]        pair_req,
    input  logic          [      P-1:0][P-1:0][C-1:0] nonempty,
    input  logic          [      P-1:0][C-1:0]        credit_ok,
    output lps_grant_t    [      P-1:0]               accept,
    output lps_grant_t    [      P-1:0]               commit,
    output lps_xbar_t     [      P-1:0]               commit_xbar,
    output logic                                      commit_strobe
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned INDEX_W = $clog2(P);
  localparam int unsigned CLASS_SEL_W = $clog2(C);
  localparam int unsigned TIERS = 2;

  // diagonal matchings fall on multiples of P/2 slots
  localparam int unsigned DIAG_LOW_W = INDEX_W - 1;
  localparam int unsigned DIAG_SLOT_W = DIAG_LOW_W + INDEX_W;

  localparam logic [PHASE_W-1:0] SAMPLE_PHASE = (ENGINE == 0) ? PH_SAMPLE_A : PH_SAMPLE_B;
  localparam logic [PHASE_W-1:0] COMMIT_PHASE = (ENGINE == 0) ? PH_COMMIT_A : PH_COMMIT_B;

  typedef enum logic [PHASE_W-1:0] {
    STEP_SAMPLE  = 3'd0,
    STEP_GRANT1  = 3'd1,
    STEP_ACCEPT1 = 3'd2,
    STEP_GRANT2  = 3'd3,
    STEP_ACCEPT2 = 3'd4,
    STEP_GRANT3  = 3'd5,
    STEP_ACCEPT3 = 3'd6,
    STEP_COMMIT  = 3'd7
  } step_e;

  // requests of one arbiter, split at its start position
  typedef struct packed {
    logic [P-1:0] ahead;
    logic [P-1:0] wrapped;
  } split_t;

  typedef split_t [TIERS-1:0] tiered_t;

  if (P < 4 || P > (1 << PORT_W) || (1 << INDEX_W) != P) begin : g_check_ports
    $error("lps_match: ports must be a power of two from 4 to 64");
  end

  if (C < 2 || C > (1 << CLASS_W) || (1 << CLASS_SEL_W) != C) begin : g_check_classes
    $error("lps_match: classes must be 2 or 4");
  end

  if (SAMPLE_PHASE + PHASE_W'(SLOT_CYCLES - 1) != COMMIT_PHASE) begin : g_check_phases
    $error("lps_match: commit phase is not seven cycles after sampling");
  end

  // ===========================================================================
  // Step decode
  // ===========================================================================

  step_e step;
  logic  sampling;
  logic  grant_step;
  logic  accept_step;
  logic  commit_phase;

  assign step         = step_e'(phase - SAMPLE_PHASE);
  assign sampling     = (step == STEP_SAMPLE);
  assign grant_step   = (step == STEP_GRANT1) || (step == STEP_GRANT2) || (step == STEP_GRANT3);
  assign accept_step  = (step == STEP_ACCEPT1) || (step == STEP_ACCEPT2) || (step == STEP_ACCEPT3);
  assign commit_phase = (phase == COMMIT_PHASE);

  // ===========================================================================
  // State
  // ===========================================================================

  logic    [          P-1:0][INDEX_W-1:0]              grant_ptr;
  logic    [          P-1:0][INDEX_W-1:0]              accept_ptr;

  // sampled per matching
  logic                                                diagonal;
  tiered_t [          P-1:0]                           req_work;
  logic    [          P-1:0][  TIERS-1:0][      P-1:0] req_full;
  logic    [          P-1:0][      P-1:0][CLASS_W-1:0] pair_class;
  logic    [          P-1:0][INDEX_W-1:0]              accept_start;

  // iteration results
  tiered_t [          P-1:0]                           offer;
  logic    [          P-1:0][      P-1:0]              accept_onehot;
  logic    [          P-1:0]                           accept_first;
  logic    [          P-1:0]                           output_matched;
  logic    [          P-1:0][INDEX_W-1:0]              xbar_input;
  logic    [          P-1:0][CLASS_W-1:0]              xbar_class;
  logic    [          P-1:0]                           xbar_first;

  // ===========================================================================
  // Request sampling
  // ===========================================================================

  logic    [DIAG_SLOT_W-1:0]                           sample_slot;
  logic                                                diagonal_now;
  logic    [    INDEX_W-1:0]                           rotation;
  logic    [          P-1:0][INDEX_W-1:0]              grant_start_now;
  logic    [          P-1:0][INDEX_W-1:0]              accept_start_now;
  tiered_t [          P-1:0]                           first_split;
  logic    [          P-1:0][  TIERS-1:0][      P-1:0] full_now;
  logic    [          P-1:0][      P-1:0][CLASS_W-1:0] class_now;
  logic    [          P-1:0][      P-1:0]              first_mask;
  logic    [          P-1:0][      P-1:0]              full_mask;

  // Engine B samples m^B_s in phase 0 of slot s + 1, so its diagonal test
  // uses the previous slot number.
  assign sample_slot = (ENGINE == 0) ? slot[DIAG_SLOT_W-1:0]
                                     : slot[DIAG_SLOT_W-1:0] - DIAG_SLOT_W'(1);

  assign diagonal_now = (sample_slot[DIAG_LOW_W-1:0] == '0);
  assign rotation = sample_slot[DIAG_SLOT_W-1:DIAG_LOW_W];

  always_comb begin
    for (int port = 0; port < P; port++) begin
      grant_start_now[port]  = diagonal_now ? INDEX_W'(port) - rotation : grant_ptr[port];
      accept_start_now[port] = diagonal_now ? INDEX_W'(port) + rotation : accept_ptr[port];
    end
  end

  // bit n set when n is at or after the start
  always_comb begin
    for (int o = 0; o < P; o++) begin
      first_mask[o] = {P{1'b1}} << grant_start_now[o];
      full_mask[o]  = {P{1'b1}} << grant_ptr[o];
    end
  end

  // pointer masks and tier split
  for (genvar o = 0; o < P; o++) begin : g_sample_output
    for (genvar i = 0; i < P; i++) begin : g_sample_input
      lps_pair_req_t request;
      logic          first_ahead;

      assign request     = pair_req[i][o];
      assign first_ahead = first_mask[o][i];

      for (genvar t = 0; t < TIERS; t++) begin : g_tier
        logic first_hit;
        logic full_hit;

        assign first_hit                    = request.first && (request.tier0 == (t == 0));
        assign full_hit                     = request.full && (request.tier0 == (t == 0));

        assign first_split[o][t].ahead[i]   = first_hit && first_ahead;
        assign first_split[o][t].wrapped[i] = first_hit && !first_ahead;
        assign full_now[o][t][i]            = full_hit;
      end

      assign class_now[i][o] = request.tclass;
    end
  end

  // ===========================================================================
  // Grant arbiters
  // ===========================================================================

  logic [P-1:0][    P-1:0][CLASS_W-1:0] class_by_output;
  logic [P-1:0][TIERS-1:0][      P-1:0] grant_onehot;
  logic [P-1:0][TIERS-1:0][INDEX_W-1:0] grant_index;
  logic [P-1:0][TIERS-1:0][CLASS_W-1:0] grant_class;
  logic [P-1:0][TIERS-1:0]              grant_valid;

  for (genvar o = 0; o < P; o++) begin : g_class_column
    for (genvar i = 0; i < P; i++) begin : g_input
      assign class_by_output[o][i] = pair_class[i][o];
    end
  end

  for (genvar o = 0; o < P; o++) begin : g_grant
    for (genvar t = 0; t < TIERS; t++) begin : g_tier
      lps_rr_arb #(
          .N     (P),
          .DATA_W(CLASS_W)
      ) u_arb (
          .req_ahead  (req_work[o][t].ahead),
          .req_wrapped(req_work[o][t].wrapped),
          .data       (class_by_output[o]),
          .grant      (grant_onehot[o][t]),
          .index      (grant_index[o][t]),
          .grant_data (grant_class[o][t]),
          .valid      (grant_valid[o][t])
      );
    end
  end

  // output gating, records and offers
  logic    [P-1:0][      P-1:0] accept_column;
  logic    [P-1:0]              output_taken;
  logic    [P-1:0][INDEX_W-1:0] granted_input;
  logic    [P-1:0][CLASS_W-1:0] granted_class;
  tiered_t [P-1:0]              offer_next;

  for (genvar o = 0; o < P; o++) begin : g_accept_column
    for (genvar i = 0; i < P; i++) begin : g_input
      assign accept_column[o][i] = accept_onehot[i][o];
    end
  end

  // Outputs taken by the last accept step are found here, beside the grant
  // arbiters, because the column OR does not fit behind the accept arbiter.
  always_comb begin
    for (int o = 0; o < P; o++) begin
      output_taken[o]  = output_matched[o] || (|accept_column[o]);
      granted_input[o] = grant_valid[o][0] ? grant_index[o][0] : grant_index[o][1];
      granted_class[o] = grant_valid[o][0] ? grant_class[o][0] : grant_class[o][1];
    end
  end

  logic [P-1:0][P-1:0] accept_mask;

  always_comb begin
    for (int i = 0; i < P; i++) begin
      accept_mask[i] = {P{1'b1}} << accept_start[i];
    end
  end

  for (genvar i = 0; i < P; i++) begin : g_offer_input
    for (genvar o = 0; o < P; o++) begin : g_output
      logic ahead;
      logic live_tier0;
      logic live_tier1;

      assign ahead = accept_mask[i][o];
      assign live_tier0 = grant_onehot[o][0][i] && !output_taken[o];
      assign live_tier1 = grant_onehot[o][1][i] && !grant_valid[o][0] && !output_taken[o];

      assign offer_next[i][0].ahead[o] = live_tier0 && ahead;
      assign offer_next[i][0].wrapped[o] = live_tier0 && !ahead;
      assign offer_next[i][1].ahead[o] = live_tier1 && ahead;
      assign offer_next[i][1].wrapped[o] = live_tier1 && !ahead;
    end
  end

  // ===========================================================================
  // Accept arbiters
  // ===========================================================================

  logic [P-1:0][TIERS-1:0][      P-1:0] accept_tier_onehot;
  logic [P-1:0][TIERS-1:0][INDEX_W-1:0] accept_tier_index;
  logic [P-1:0][TIERS-1:0][CLASS_W-1:0] accept_tier_class;
  logic [P-1:0][TIERS-1:0]              accept_tier_valid;

  for (genvar i = 0; i < P; i++) begin : g_accept
    for (genvar t = 0; t < TIERS; t++) begin : g_tier
      lps_rr_arb #(
          .N     (P),
          .DATA_W(CLASS_W)
      ) u_arb (
          .req_ahead  (offer[i][t].ahead),
          .req_wrapped(offer[i][t].wrapped),
          .data       (pair_class[i]),
          .grant      (accept_tier_onehot[i][t]),
          .index      (accept_tier_index[i][t]),
          .grant_data (accept_tier_class[i][t]),
          .valid      (accept_tier_valid[i][t])
      );
    end
  end

  logic    [P-1:0]              got_grant;
  logic    [P-1:0][      P-1:0] chosen;
  logic    [P-1:0][INDEX_W-1:0] chosen_output;
  logic    [P-1:0][CLASS_W-1:0] chosen_class;
  tiered_t [P-1:0]              req_base;
  tiered_t [P-1:0]              req_masked;

  always_comb begin
    for (int i = 0; i < P; i++) begin
      got_grant[i] = accept_tier_valid[i][0] || accept_tier_valid[i][1];
      chosen[i] = accept_tier_valid[i][0] ? accept_tier_onehot[i][0] : accept_tier_onehot[i][1];
      chosen_output[i] = accept_tier_valid[i][0] ? accept_tier_index[i][0] : accept_tier_index[i][1];
      chosen_class[i] = accept_tier_valid[i][0] ? accept_tier_class[i][0] : accept_tier_class[i][1];
    end
  end

  // The full matrix is split at the grant pointers as it is loaded after the
  // first accept, and inputs that received a grant are dropped here rather
  // than at the next grant. Both masks stay off the grant arbiter path.
  always_comb begin
    for (int o = 0; o < P; o++) begin
      for (int t = 0; t < TIERS; t++) begin
        if (step == STEP_ACCEPT1) begin
          req_base[o][t].ahead   = req_full[o][t] & full_mask[o];
          req_base[o][t].wrapped = req_full[o][t] & ~full_mask[o];
        end else begin
          req_base[o][t] = req_work[o][t];
        end
        req_masked[o][t].ahead   = req_base[o][t].ahead & ~got_grant;
        req_masked[o][t].wrapped = req_base[o][t].wrapped & ~got_grant;
      end
    end
  end

  // ===========================================================================
  // Matching registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diagonal   <= 1'b0;
      pair_class <= '0;
      req_full   <= '0;
    end else if (sampling) begin
      diagonal   <= diagonal_now;
      req_full   <= full_now;
      pair_class <= class_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int o = 0; o < P; o++) begin
        req_work[o] <= '0;
      end
    end else if (sampling) begin
      req_work <= first_split;
    end else if (accept_step) begin
      req_work <= req_masked;
    end
  end

  // Every free output records its grant, and the record only counts once the
  // grant is accepted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_start   <= '0;
      output_matched <= '0;
      xbar_input     <= '0;
      xbar_class     <= '0;
      xbar_first     <= '0;
      for (int i = 0; i < P; i++) begin
        offer[i] <= '0;
      end
    end else if (sampling) begin
      accept_start   <= accept_start_now;
      output_matched <= '0;
    end else if (grant_step) begin
      offer          <= offer_next;
      output_matched <= output_taken;
      if (step == STEP_GRANT1) begin
        accept_start <= accept_ptr;
      end
      for (int o = 0; o < P; o++) begin
        if (!output_taken[o]) begin
          xbar_input[o] <= granted_input[o];
          xbar_class[o] <= granted_class[o];
          xbar_first[o] <= (step == STEP_GRANT1);
        end
      end
    end
  end

  // accept steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept        <= '0;
      accept_first  <= '0;
      accept_onehot <= '0;
    end else if (sampling) begin
      accept_onehot <= '0;
      for (int i = 0; i < P; i++) begin
        accept[i].valid <= 1'b0;
      end
    end else if (accept_step) begin
      accept_onehot <= chosen;
      for (int i = 0; i < P; i++) begin
        if (got_grant[i]) begin
          accept[i].valid    <= 1'b1;
          accept[i].out_port <= PORT_W'(chosen_output[i]);
          accept[i].tclass   <= chosen_class[i];
          accept_first[i]    <= (step == STEP_ACCEPT1);
        end
      end
    end
  end

  // ===========================================================================
  // Validation and commit
  // ===========================================================================

  // The per-output view is validated on its own rather than transposed from
  // the per-input result, which keeps commit_xbar one mux deep.
  always_comb begin
    logic [    INDEX_W-1:0] accept_output;
    logic [CLASS_SEL_W-1:0] accept_class;
    logic [CLASS_SEL_W-1:0] record_class;
    for (int i = 0; i < P; i++) begin
      accept_output = accept[i].out_port[INDEX_W-1:0];
      accept_class = accept[i].tclass[CLASS_SEL_W-1:0];
      commit[i] = accept[i];
      commit[i].valid = commit_phase && accept[i].valid
                        && nonempty[i][accept_output][accept_class]
                        && credit_ok[accept_output][accept_class];
    end

    for (int o = 0; o < P; o++) begin
      record_class = xbar_class[o][CLASS_SEL_W-1:0];
      commit_xbar[o].valid   = commit_phase && output_taken[o]
                               && nonempty[xbar_input[o]][o][record_class]
                               && credit_ok[o][record_class];
      commit_xbar[o].in_port = PORT_W'(xbar_input[o]);
    end
  end

  assign commit_strobe = commit_phase;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_ptr  <= '0;
      accept_ptr <= '0;
    end else if (commit_phase && !diagonal) begin
      for (int o = 0; o < P; o++) begin
        if (commit_xbar[o].valid && xbar_first[o]) begin
          grant_ptr[o] <= xbar_input[o] + INDEX_W'(1);
        end
      end
      for (int i = 0; i < P; i++) begin
        if (commit[i].valid && accept_first[i]) begin
          accept_ptr[i] <= accept[i].out_port[INDEX_W-1:0] + INDEX_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_slot;
  assign unused_slot = ^slot[SLOT_W-1:DIAG_SLOT_W];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam logic [PORT_W-1:0] ABOVE_PORTS = ~PORT_W'(P - 1);

  logic [P-1:0][P-1:0] commit_hit;
  logic [P-1:0][P-1:0] accept_hit;
  logic [P-1:0]        commit_valid;
  logic [P-1:0]        xbar_valid;
  logic [P-1:0]        output_consistent;
  logic [P-1:0]        input_consistent;
  logic [P-1:0]        accept_unique;

  for (genvar o = 0; o < P; o++) begin : g_hit_output
    for (genvar i = 0; i < P; i++) begin : g_input
      assign commit_hit[o][i] = commit[i].valid && (commit[i].out_port == PORT_W'(o));
      assign accept_hit[o][i] = accept[i].valid && (accept[i].out_port == PORT_W'(o));
    end
  end

  always_comb begin
    for (int o = 0; o < P; o++) begin
      xbar_valid[o] = commit_xbar[o].valid;
      accept_unique[o] = $onehot0(accept_hit[o]);
      output_consistent[o] = $onehot0(commit_hit[o]) && (commit_xbar[o].valid == (|commit_hit[o]))
          && (!commit_xbar[o].valid || (((commit_xbar[o].in_port & ABOVE_PORTS) == '0) &&
                                        commit_hit[o][commit_xbar[o].in_port[INDEX_W-1:0]]));
    end

    for (int i = 0; i < P; i++) begin
      commit_valid[i] = commit[i].valid;
      input_consistent[i] = !commit[i].valid
                            || (accept[i].valid
                                && (accept[i].out_port == commit[i].out_port)
                                && (accept[i].tclass == commit[i].tclass)
                                && ((commit[i].out_port & ABOVE_PORTS) == '0));
    end
  end

  a_commit_one_to_one :
  assert property (@(posedge clk) disable iff (!rst_n) &output_consistent);

  a_commit_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) &input_consistent);

  a_commit_phase_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_phase |-> !commit_strobe && !(|commit_valid) && !(|xbar_valid));

  a_accept_one_to_one :
  assert property (@(posedge clk) disable iff (!rst_n) &accept_unique);

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit_phase |=> $stable(accept));
`endif

endmodule
