// =============================================================================
// lps_req.sv : class selection, deficits and request matrices
// =============================================================================

module lps_req
  import lps_pkg::*;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ64,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned E = CFG.engines
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic            [PHASE_W-1:0]               phase,
    input  lps_global_cfg_t                             global_cfg,
    input  lps_port_cfg_t   [      P-1:0]               port_cfg,
    input  lps_link_t       [      P-1:0]               link,
    input  logic            [      P-1:0][P-1:0][C-1:0] nonempty,
    input  logic            [      P-1:0][C-1:0]        class_ok,
    input  lps_grant_t      [      E-1:0][P-1:0]        commit,
    output lps_pair_req_t   [      P-1:0][P-1:0]        pair_req
);

  localparam int unsigned DEFICIT_W = QUANTUM_W;
  localparam int unsigned OUTPUT_W = $clog2(P);
  localparam int unsigned CLASS_SEL_W = $clog2(C);

  function automatic logic [PHASE_W-1:0] sample_phase(int unsigned engine);
    return (engine == 0) ? PH_SAMPLE_A : PH_SAMPLE_B;
  endfunction

  function automatic logic [PHASE_W-1:0] commit_phase(int unsigned engine);
    return (engine == 0) ? PH_COMMIT_A : PH_COMMIT_B;
  endfunction

  // ===========================================================================
  // Port and deficit flags
  // ===========================================================================

  // Pair logic works on class planes, one bit per output.
  logic [P-1:0]                       port_ok;
  logic [C-1:0][P-1:0]                output_ok;  // [class][output]
  logic [C-1:1][P-1:0]                deficit_plane;  // D > 0
  logic [P-1:0][C-1:1][DEFICIT_W-1:0] deficit;

  always_comb begin
    for (int o = 0; o < P; o++) begin
      port_ok[o] = global_cfg.enable && port_cfg[o].enable && link[o].up;
      for (int c = 0; c < C; c++) begin
        output_ok[c][o] = class_ok[o][c] && port_ok[o];
      end
      for (int c = 1; c < C; c++) begin
        deficit_plane[c][o] = deficit[o][c] != '0;
      end
    end
  end

  // ===========================================================================
  // Eligibility and class selection
  // ===========================================================================

  logic [P-1:0][P-1:0]        pair_deficit;  // [input][output], a weighted class with D > 0
  logic [P-1:0][C-1:1][P-1:0] weighted_rows;
  logic [P-1:0]               input_strict;
  logic [P-1:0]               output_deficit;

  for (genvar i = 0; i < P; i++) begin : g_input
    logic          [      C-1:0][P-1:0] eligible;
    logic          [      C-1:1][P-1:0] funded;
    logic          [      C-1:1][P-1:0] candidate;
    logic          [      C-1:1][P-1:0] chosen;
    logic          [CLASS_W-1:0][P-1:0] class_bit;
    logic          [      P-1:0]        taken;
    logic          [      P-1:0]        strict;
    logic          [      P-1:0]        full;
    logic          [      P-1:0]        row_deficit;
    logic          [      P-1:0]        first;
    lps_pair_req_t [      P-1:0]        row_req;

    // class planes of this input
    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          eligible[c][o] = nonempty[i][o][c];
        end
      end
      for (int c = 0; c < C; c++) begin
        eligible[c] &= output_ok[c] & {P{port_ok[i]}};
      end
    end

    // class 0, else the lowest weighted class with D > 0, else the lowest
    always_comb begin
      strict      = eligible[0];
      full        = eligible[0];
      row_deficit = '0;
      for (int c = 1; c < C; c++) begin
        full |= eligible[c];
        funded[c] = eligible[c] & deficit_plane[c];
        row_deficit |= funded[c];
      end

      taken     = '0;
      class_bit = '0;
      for (int c = 1; c < C; c++) begin
        candidate[c] = (funded[c] & row_deficit) | (eligible[c] & ~row_deficit);
        chosen[c]    = candidate[c] & ~taken & ~strict;
        taken |= candidate[c];
        for (int b = 0; b < CLASS_W; b++) begin
          if (c[b]) class_bit[b] |= chosen[c];
        end
      end
    end

    assign pair_deficit[i]  = row_deficit;
    assign weighted_rows[i] = eligible[C-1:1];
    assign input_strict[i]  = |strict;

    // pair requests
    always_comb begin
      first = strict | (full & {P{!input_strict[i]}} & (row_deficit | ~output_deficit));
      for (int o = 0; o < P; o++) begin
        row_req[o].full  = full[o];
        row_req[o].first = first[o];
        row_req[o].tier0 = strict[o];
        for (int b = 0; b < CLASS_W; b++) begin
          row_req[o].tclass[b] = class_bit[b][o];
        end
      end
    end

    assign pair_req[i] = row_req;
  end

  // ===========================================================================
  // Output columns
  // ===========================================================================

  logic [C-1:1][P-1:0] weighted_now;  // eligible weighted classes per output

  // The path from the nonempty flops through these reductions ends at the
  // sampling registers of lps_match in the same cycle. Keep it to the two
  // 64-input OR reductions and a few gates.
  always_comb begin
    output_deficit = '0;
    weighted_now   = '0;
    for (int i = 0; i < P; i++) begin
      output_deficit |= pair_deficit[i] & {P{!input_strict[i]}};
      weighted_now |= weighted_rows[i];
    end
  end

  // ===========================================================================
  // Sampling
  // ===========================================================================

  logic [E-1:0][C-1:1][P-1:0] weighted_seen;
  logic [E-1:0]               armed;

  // Engine B takes its first real sample in slot 1, after engine A has
  // sampled m_0. Refills wait until the engine is armed, because a commit
  // phase before that has no matching behind it.
  for (genvar e = 0; e < E; e++) begin : g_sample
    logic sample_now;

    assign sample_now = phase == sample_phase(e) && (e == 0 || armed[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed[e]         <= 1'b0;
        weighted_seen[e] <= '0;
      end else if (sample_now) begin
        armed[e]         <= 1'b1;
        weighted_seen[e] <= weighted_now;
      end
    end
  end

  // ===========================================================================
  // Deficit charge and refill
  // ===========================================================================

  logic       [E-1:0]                       commit_window;
  logic                                     commit_now;
  logic       [C-1:1][P-1:0]                seen_now;
  lps_grant_t [P-1:0]                       committed;
  logic       [P-1:0][C-1:0]                charge;  // [output][class]
  logic       [P-1:0][C-1:1][DEFICIT_W-1:0] charged;
  logic       [P-1:0]                       refill;
  logic       [P-1:0][C-1:1][DEFICIT_W-1:0] deficit_next;

  always_comb begin
    commit_now = 1'b0;
    seen_now   = '0;
    for (int e = 0; e < E; e++) begin
      commit_window[e] = phase == commit_phase(e);
      if (commit_window[e] && armed[e]) begin
        commit_now = 1'b1;
        seen_now   = weighted_seen[e];
      end
    end
  end

  // The engines commit in different phases, so their records are merged per
  // input before the decode. A matching is one-to-one, so every output takes
  // at most one charge.
  always_comb begin
    charge = '0;
    for (int i = 0; i < P; i++) begin
      committed[i] = '0;
      for (int e = 0; e < E; e++) begin
        if (commit[e][i].valid) committed[i] = commit[e][i];
      end
      if (committed[i].valid) begin
        charge[committed[i].out_port[OUTPUT_W-1:0]][committed[i].tclass[CLASS_SEL_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int o = 0; o < P; o++) begin
      refill[o] = 1'b1;
      for (int c = 1; c < C; c++) begin
        charged[o][c] = (charge[o][c] && deficit_plane[c][o]) ? deficit[o][c] - 1'b1
                                                               : deficit[o][c];
        if (seen_now[c][o] && charged[o][c] != '0) refill[o] = 1'b0;
      end
      for (int c = 1; c < C; c++) begin
        deficit_next[o][c] = refill[o] ? port_cfg[o].quantum[c] : charged[o][c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit <= '0;
    end else if (commit_now) begin
      deficit <= deficit_next;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{global_cfg, port_cfg, link, charge};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [P-1:0][P-1:0] bad_tier0;
  logic [P-1:0][P-1:0] bad_first;
  logic [P-1:0][P-1:0] bad_class;
  logic [E-1:0]        commit_any;

  for (genvar i = 0; i < P; i++) begin : g_check
    logic [P-1:0] row_tier0;
    logic [P-1:0] row_first;
    logic [P-1:0] row_class;

    always_comb begin
      for (int o = 0; o < P; o++) begin
        row_tier0[o] = pair_req[i][o].tier0
                    && (pair_req[i][o].tclass != '0 || !pair_req[i][o].full);
        row_first[o] = pair_req[i][o].first && !pair_req[i][o].full;
        row_class[o] = pair_req[i][o].full &&
            !g_input[i].eligible[pair_req[i][o].tclass[CLASS_SEL_W-1:0]][o];
      end
    end

    assign bad_tier0[i] = row_tier0;
    assign bad_first[i] = row_first;
    assign bad_class[i] = row_class;
  end

  always_comb begin
    for (int e = 0; e < E; e++) begin
      commit_any[e] = 1'b0;
      for (int i = 0; i < P; i++) begin
        commit_any[e] |= commit[e][i].valid;
      end
    end
  end

  a_tier0_is_class0 :
  assert property (@(posedge clk) disable iff (!rst_n) bad_tier0 == '0);

  a_first_within_full :
  assert property (@(posedge clk) disable iff (!rst_n) bad_first == '0);

  a_presented_class_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) bad_class == '0);

  for (genvar e = 0; e < E; e++) begin : g_commit_check
    a_commit_in_phase :
    assert property (@(posedge clk) disable iff (!rst_n) commit_any[e] |-> commit_window[e]);
  end
`endif

endmodule
