// =============================================================================
// lps_match.sv : iSLIP matching engine with commit validation
// =============================================================================

module lps_match
  import lps_pkg::*;
#(
    parameter  lps_cfg_t    CFG     = LPS_CFG_IQ64,
    parameter  int unsigned ENGINE  = 0,
    parameter  type         grant_t = lps_grant_t,
    localparam int unsigned P       = CFG.ports,
    localparam int unsigned C       = CFG.classes
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic      [PHASE_W-1:0]                     phase,
    input  logic      [ SLOT_W-1:0]                     slot,
    input  logic      [      P-1:0][      P-1:0]        req_full,
    input  logic      [      P-1:0][      P-1:0]        req_first,
    input  logic      [CLASS_W-1:0][      P-1:0][P-1:0] req_class,
    input  logic      [      P-1:0][      P-1:0][C-1:0] nonempty,
    input  logic      [      P-1:0][      C-1:0]        credit_ok,
    output grant_t    [      P-1:0]                     accept,
    output grant_t    [      P-1:0]                     commit,
    output lps_xbar_t [      P-1:0]                     commit_xbar,
    output logic      [      P-1:0][CLASS_W-1:0]        commit_class,
    output logic                                        commit_strobe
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

  typedef logic [P*P-1:0] matrix_t;

  // registered step strobes
  localparam int unsigned STROBE_SAMPLE = 0;
  localparam int unsigned STROBE_GRANT = 1;
  localparam int unsigned STROBE_ACCEPT = 2;
  localparam int unsigned STROBE_GRANT1 = 3;
  localparam int unsigned STROBE_ACCEPT1 = 4;
  localparam int unsigned STROBE_COMMIT = 5;
  localparam int unsigned STROBES = 6;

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
  // Transpose
  // ===========================================================================

  // upper-right blocks of step k
  function automatic matrix_t transpose_mask(input int unsigned step);
    matrix_t     mask;
    int unsigned size;
    size = 1 << step;
    mask = ((matrix_t'(1) << size) - matrix_t'(1)) << size;
    for (int unsigned span = 2 * size; span < P; span = span * 2) begin
      mask |= mask << span;
    end
    for (int unsigned span = P; span < P * size; span = span * 2) begin
      mask |= mask << span;
    end
    for (int unsigned span = 2 * P * size; span < P * P; span = span * 2) begin
      mask |= mask << span;
    end
    return mask;
  endfunction

  function automatic logic [INDEX_W-1:0][P*P-1:0] transpose_masks();
    logic [INDEX_W-1:0][P*P-1:0] masks;
    for (int unsigned step = 0; step < INDEX_W; step++) begin
      masks[step] = transpose_mask(step);
    end
    return masks;
  endfunction

  localparam logic [INDEX_W-1:0][P*P-1:0] TRANSPOSE_MASK = transpose_masks();

  // Swap blocks across the diagonal with constant shifts and masks. This is
  // wiring after synthesis and keeps the simulator off per-bit code.
  function automatic matrix_t transpose(input matrix_t value);
    matrix_t     result;
    int unsigned distance;
    result = value;
    for (int unsigned step = 0; step < INDEX_W; step++) begin
      distance = (P - 1) << step;
      result = (result & ~(TRANSPOSE_MASK[step] | (TRANSPOSE_MASK[step] << distance)))
             | ((result & TRANSPOSE_MASK[step]) << distance)
             | ((result >> distance) & TRANSPOSE_MASK[step]);
    end
    return result;
  endfunction

  // A chain of 64 ORs stays a chain in synthesis, so rows are ORed as a tree.
  function automatic logic [P-1:0] or_rows(input logic [P-1:0][P-1:0] rows);
    logic [P-1:0][P-1:0] level;
    level = rows;
    for (int unsigned count = P / 2; count > 0; count = count / 2) begin
      for (int unsigned row = 0; row < count; row++) begin
        level[row] = level[2*row] | level[2*row+1];
      end
    end
    return level[0];
  endfunction

  // ===========================================================================
  // Step decode
  // ===========================================================================

  // The strobes are registered from the next step, so the phase input drives
  // these few flops only and the wide enables start at local flops.
  function automatic logic [STROBES-1:0] step_strobes(input step_e at_step);
    logic [STROBES-1:0] strobes;
    strobes[STROBE_SAMPLE]  = at_step == STEP_SAMPLE;
    strobes[STROBE_GRANT]   = at_step inside {STEP_GRANT1, STEP_GRANT2, STEP_GRANT3};
    strobes[STROBE_ACCEPT]  = at_step inside {STEP_ACCEPT1, STEP_ACCEPT2, STEP_ACCEPT3};
    strobes[STROBE_GRANT1]  = at_step == STEP_GRANT1;
    strobes[STROBE_ACCEPT1] = at_step == STEP_ACCEPT1;
    strobes[STROBE_COMMIT]  = at_step == STEP_COMMIT;
    return strobes;
  endfunction

  step_e               step;
  step_e               next_step;
  logic  [STROBES-1:0] strobe;
  logic                sampling;
  logic                grant_step;
  logic                accept_step;
  logic                first_grant;
  logic                first_accept;
  logic                later_iteration;
  logic                commit_phase;

  assign step      = step_e'(phase - SAMPLE_PHASE);
  assign next_step = step_e'(phase + PHASE_W'(1) - SAMPLE_PHASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe <= step_strobes(step_e'(PHASE_W'(0) - SAMPLE_PHASE));
    end else begin
      strobe <= step_strobes(next_step);
    end
  end

  assign sampling        = strobe[STROBE_SAMPLE];
  assign grant_step      = strobe[STROBE_GRANT];
  assign accept_step     = strobe[STROBE_ACCEPT];
  assign first_grant     = strobe[STROBE_GRANT1];
  assign first_accept    = strobe[STROBE_ACCEPT1];
  assign later_iteration = !first_grant;
  assign commit_phase    = strobe[STROBE_COMMIT];

  // ===========================================================================
  // State
  // ===========================================================================

  logic [          P-1:0][INDEX_W-1:0]        grant_ptr;
  logic [          P-1:0][INDEX_W-1:0]        accept_ptr;

  // sampled per matching, rows are outputs and bits are inputs
  logic                                       diagonal;
  logic [          P-1:0][      P-1:0]        full_col;
  logic [          P-1:0][      P-1:0]        first_col;
  logic [    CLASS_W-1:0][      P-1:0][P-1:0] class_col;
  logic [          P-1:0][INDEX_W-1:0]        grant_start;
  logic [          P-1:0][INDEX_W-1:0]        accept_start;

  // The offer of each output stays in place once it is accepted and then
  // serves as the crossbar record of that output.
  logic [          P-1:0]                     offer_valid;
  logic [          P-1:0][INDEX_W-1:0]        offer_input;
  logic [    CLASS_W-1:0][      P-1:0]        offer_class;
  logic [          P-1:0]                     offer_first;
  logic [          P-1:0]                     accept_first;

  // ===========================================================================
  // Request sampling
  // ===========================================================================

  logic [DIAG_SLOT_W-1:0]                     sample_slot;
  logic                                       diagonal_now;
  logic [    INDEX_W-1:0]                     rotation;
  logic [          P-1:0][INDEX_W-1:0]        grant_start_now;
  logic [          P-1:0][INDEX_W-1:0]        accept_start_now;

  // The slot number is taken in the cycle before sampling. Engine B samples
  // m^B_s in phase 0 of slot s + 1, so that cycle is still in slot s. The
  // reset value stands for the slot before slot 0, which is never diagonal.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_slot <= '1;
    end else if (next_step == STEP_SAMPLE) begin
      sample_slot <= slot[DIAG_SLOT_W-1:0];
    end
  end

  assign diagonal_now = (sample_slot[DIAG_LOW_W-1:0] == '0);
  assign rotation = sample_slot[DIAG_SLOT_W-1:DIAG_LOW_W];

  always_comb begin
    for (int port = 0; port < P; port++) begin
      grant_start_now[port]  = diagonal_now ? INDEX_W'(port) - rotation : grant_ptr[port];
      accept_start_now[port] = diagonal_now ? INDEX_W'(port) + rotation : accept_ptr[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diagonal  <= 1'b0;
      full_col  <= '0;
      first_col <= '0;
      class_col <= '0;
    end else if (sampling) begin
      diagonal  <= diagonal_now;
      full_col  <= req_full;
      first_col <= req_first;
      class_col <= req_class;
    end
  end

  // The first iteration starts at the sampled positions, the later ones at
  // the pointers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_start  <= '0;
      accept_start <= '0;
    end else if (sampling) begin
      grant_start  <= grant_start_now;
      accept_start <= accept_start_now;
    end else if (first_accept) begin
      grant_start  <= grant_ptr;
      accept_start <= accept_ptr;
    end
  end

  // ===========================================================================
  // Matched ports
  // ===========================================================================

  logic [P-1:0] input_matched;
  logic [P-1:0] output_matched;

  // Outputs are found matched from the accept records, beside the grant
  // arbiters, because the column OR does not fit behind the accept arbiter.
  always_comb begin
    logic [P-1:0][P-1:0] accepted;
    for (int i = 0; i < P; i++) begin
      input_matched[i] = accept[i].valid;
      accepted[i]      = P'(accept[i].valid) << accept[i].out_port[INDEX_W-1:0];
    end
    output_matched = or_rows(accepted);
  end

  // ===========================================================================
  // Grant arbiters
  // ===========================================================================

  logic [P-1:0][TIERS-1:0][      P-1:0] grant_req;
  logic [P-1:0][    P-1:0]              grant_mask;
  logic [P-1:0][TIERS-1:0][      P-1:0] grant_onehot;
  logic [P-1:0][TIERS-1:0][INDEX_W-1:0] grant_index;
  logic [P-1:0][TIERS-1:0]              grant_valid;

  always_comb begin
    logic [P-1:0] request;
    logic [P-1:0] weighted;
    for (int o = 0; o < P; o++) begin
      request  = (first_col[o] | (full_col[o] & {P{later_iteration}})) & ~input_matched;
      weighted = '0;
      for (int b = 0; b < CLASS_W; b++) begin
        weighted |= class_col[b][o];
      end
      grant_req[o][0] = request & ~weighted;
      grant_req[o][1] = request & weighted;
      grant_mask[o]   = {P{1'b1}} << grant_start[o];
    end
  end

  for (genvar o = 0; o < P; o++) begin : g_grant
    for (genvar t = 0; t < TIERS; t++) begin : g_tier
      lps_rr_arb #(
          .N(P)
      ) u_arb (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (grant_req[o][t]),
          .start_mask(grant_mask[o]),
          .grant     (grant_onehot[o][t]),
          .index     (grant_index[o][t]),
          .valid     (grant_valid[o][t])
      );
    end
  end

  // tier 0 first
  logic [      P-1:0]              granted;
  logic [      P-1:0][INDEX_W-1:0] granted_input;
  logic [CLASS_W-1:0][      P-1:0] granted_class;

  always_comb begin
    for (int o = 0; o < P; o++) begin
      granted[o]       = grant_valid[o][0] || grant_valid[o][1];
      granted_input[o] = grant_valid[o][0] ? grant_index[o][0] : grant_index[o][1];
      for (int b = 0; b < CLASS_W; b++) begin
        granted_class[b][o] = !grant_valid[o][0] && |(grant_onehot[o][1] & class_col[b][o]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= '0;
      offer_input <= '0;
      offer_class <= '0;
      offer_first <= '0;
    end else if (grant_step) begin
      offer_valid <= granted & ~output_matched;
      offer_first <= (offer_first & output_matched) | ({P{first_grant}} & ~output_matched);
      for (int b = 0; b < CLASS_W; b++) begin
        offer_class[b] <= (offer_class[b] & output_matched) | (granted_class[b] & ~output_matched);
      end
      for (int o = 0; o < P; o++) begin
        if (!output_matched[o]) offer_input[o] <= granted_input[o];
      end
    end
  end

  // ===========================================================================
  // Accept arbiters
  // ===========================================================================

  // offers decoded per output, then turned into one row per input
  logic [    P-1:0]               offer_tier0;
  logic [TIERS-1:0][P-1:0][P-1:0] offer_by_output;
  logic [TIERS-1:0][P-1:0][P-1:0] offer_by_input;
  logic [    P-1:0][P-1:0]        accept_mask;

  always_comb begin
    offer_tier0 = offer_valid;
    for (int b = 0; b < CLASS_W; b++) begin
      offer_tier0 &= ~offer_class[b];
    end

    for (int o = 0; o < P; o++) begin
      offer_by_output[0][o] = P'(offer_tier0[o]) << offer_input[o];
      offer_by_output[1][o] = P'(offer_valid[o] && !offer_tier0[o]) << offer_input[o];
    end

    for (int t = 0; t < TIERS; t++) begin
      offer_by_input[t] = transpose(offer_by_output[t]);
    end

    for (int i = 0; i < P; i++) begin
      accept_mask[i] = {P{1'b1}} << accept_start[i];
    end
  end

  logic [P-1:0][TIERS-1:0][      P-1:0] accept_onehot;
  logic [P-1:0][TIERS-1:0][INDEX_W-1:0] accept_index;
  logic [P-1:0][TIERS-1:0]              accept_valid;

  for (genvar i = 0; i < P; i++) begin : g_accept
    for (genvar t = 0; t < TIERS; t++) begin : g_tier
      lps_rr_arb #(
          .N(P)
      ) u_arb (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (offer_by_input[t][i]),
          .start_mask(accept_mask[i]),
          .grant     (accept_onehot[i][t]),
          .index     (accept_index[i][t]),
          .valid     (accept_valid[i][t])
      );
    end
  end

  logic [P-1:0]              got_grant;
  logic [P-1:0][INDEX_W-1:0] chosen_output;
  logic [P-1:0][CLASS_W-1:0] chosen_class;

  always_comb begin
    logic [P-1:0] chosen;
    for (int i = 0; i < P; i++) begin
      got_grant[i]     = accept_valid[i][0] || accept_valid[i][1];
      chosen           = accept_valid[i][0] ? accept_onehot[i][0] : accept_onehot[i][1];
      chosen_output[i] = accept_valid[i][0] ? accept_index[i][0] : accept_index[i][1];
      for (int b = 0; b < CLASS_W; b++) begin
        chosen_class[i][b] = |(chosen & offer_class[b]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept       <= '0;
      accept_first <= '0;
    end else if (sampling) begin
      for (int i = 0; i < P; i++) begin
        accept[i].valid <= 1'b0;
      end
    end else if (accept_step) begin
      for (int i = 0; i < P; i++) begin
        if (got_grant[i]) begin
          accept[i].valid    <= 1'b1;
          accept[i].out_port <= PORT_W'(chosen_output[i]);
          accept[i].tclass   <= chosen_class[i];
          accept_first[i]    <= first_accept;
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
      for (int b = 0; b < CLASS_SEL_W; b++) begin
        record_class[b] = offer_class[b][o];
      end
      commit_xbar[o].valid   = commit_phase && output_matched[o]
                               && nonempty[offer_input[o]][o][record_class]
                               && credit_ok[o][record_class];
      commit_xbar[o].in_port = PORT_W'(offer_input[o]);
      for (int b = 0; b < CLASS_W; b++) begin
        commit_class[o][b] = offer_class[b][o];
      end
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
        if (commit_xbar[o].valid && offer_first[o]) begin
          grant_ptr[o] <= offer_input[o] + INDEX_W'(1);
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

  logic [P-1:0] commit_valid;
  logic [P-1:0] commit_output;
  logic [P-1:0] xbar_valid;
  logic [P-1:0] xbar_consistent;
  logic [P-1:0] class_consistent;
  logic [P-1:0] input_consistent;
  logic [P-1:0] port_out_of_range;

  always_comb begin
    commit_output = '0;
    for (int i = 0; i < P; i++) begin
      commit_valid[i] = commit[i].valid;
      commit_output |= P'(commit[i].valid) << commit[i].out_port[INDEX_W-1:0];
      input_consistent[i] = !commit[i].valid
                            || (accept[i].valid
                                && (accept[i].out_port == commit[i].out_port)
                                && (accept[i].tclass == commit[i].tclass));
      port_out_of_range[i] = accept[i].valid && ((accept[i].out_port & ABOVE_PORTS) != '0);
    end

    for (int o = 0; o < P; o++) begin
      xbar_valid[o] = commit_xbar[o].valid;
      xbar_consistent[o] = !commit_xbar[o].valid
                           || (((commit_xbar[o].in_port & ABOVE_PORTS) == '0)
                               && commit[offer_input[o]].valid
                               && (commit[offer_input[o]].out_port == PORT_W'(o)));
      class_consistent[o] = !commit_xbar[o].valid
                            || (commit[offer_input[o]].tclass == commit_class[o]);
    end
  end

  a_accept_one_to_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      input_matched
  ) == $countones(
      output_matched
  ));

  a_commit_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) &input_consistent);

  a_commit_one_to_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    &xbar_consistent && (xbar_valid == commit_output)
    && ($countones(
      commit_valid
  ) == $countones(
      xbar_valid
  )));

  a_commit_class_per_output :
  assert property (@(posedge clk) disable iff (!rst_n) &class_consistent);

  a_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) port_out_of_range == '0);

  a_start_is_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (step == STEP_GRANT2) |-> (grant_start == grant_ptr) && (accept_start == accept_ptr));

  a_strobes_follow_phase :
  assert property (@(posedge clk) disable iff (!rst_n) strobe == step_strobes(step));

  a_sample_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    sampling |-> sample_slot == slot[DIAG_SLOT_W-1:0] - DIAG_SLOT_W'(ENGINE != 0));

  a_commit_phase_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase != COMMIT_PHASE |-> !commit_strobe && !(|commit_valid) && !(|xbar_valid));

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) phase == COMMIT_PHASE |=> $stable(accept));
`endif

endmodule
