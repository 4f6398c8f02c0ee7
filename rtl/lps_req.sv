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
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic            [PHASE_W-1:0]                     phase,
    input  lps_global_cfg_t                                   global_cfg,
    input  lps_port_cfg_t   [      P-1:0]                     port_cfg,
    input  lps_link_t       [      P-1:0]                     link,
    input  logic            [      P-1:0][P-1:0][      C-1:0] nonempty,
    input  logic            [      P-1:0][C-1:0]              class_ok,
    input  lps_xbar_t       [      E-1:0][P-1:0]              commit_xbar,
    input  logic            [      E-1:0][P-1:0][CLASS_W-1:0] commit_class,
    output logic            [      P-1:0][P-1:0]              req_full,
    output logic            [      P-1:0][P-1:0]              req_first,
    output logic            [CLASS_W-1:0][P-1:0][      P-1:0] req_class
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned DEFICIT_W = QUANTUM_W;
  localparam int unsigned OUTPUT_W = $clog2(P);
  localparam int unsigned PAIRS = P * P;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned ENGINE_SEL_W = (E > 1) ? $clog2(E) : 1;

  typedef logic [PAIRS*C-1:0] voq_bits_t;
  typedef logic [PAIRS-1:0] matrix_t;
  typedef logic [ENGINE_SEL_W-1:0] engine_sel_t;
  typedef logic [P-1:0][C-1:1][DEFICIT_W-1:0] deficit_set_t;  // [output][class]

  function automatic logic [PHASE_W-1:0] sample_phase(int unsigned engine);
    return (engine == 0) ? PH_SAMPLE_A : PH_SAMPLE_B;
  endfunction

  function automatic logic [PHASE_W-1:0] commit_phase(int unsigned engine);
    return (engine == 0) ? PH_COMMIT_A : PH_COMMIT_B;
  endfunction

  // deficit set used by the sampling or committing engine of a phase
  function automatic engine_sel_t engine_in_view(input logic [PHASE_W-1:0] at_phase);
    for (int unsigned engine = 1; engine < E; engine++) begin
      if (at_phase == sample_phase(engine) || at_phase == commit_phase(engine)) begin
        return engine_sel_t'(engine);
      end
    end
    return '0;
  endfunction

  // Rows are ORed as trees, because a chain of 64 ORs stays a chain in
  // synthesis.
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
  // Class planes
  // ===========================================================================

  // bit 0 of every pair
  function automatic voq_bits_t pair_mask();
    voq_bits_t mask;
    mask = voq_bits_t'(1);
    for (int unsigned span = C; span < PAIRS * C; span = span * 2) begin
      mask |= mask << span;
    end
    return mask;
  endfunction

  // pairs moved by compress step k, before the move
  function automatic voq_bits_t compress_mask(input int unsigned step);
    voq_bits_t mask;
    mask = ((voq_bits_t'(1) << (1 << step)) - voq_bits_t'(1)) << (C << step);
    for (int unsigned span = C << (step + 1); span < PAIRS * C; span = span * 2) begin
      mask |= mask << span;
    end
    return mask;
  endfunction

  function automatic logic [PAIR_W-1:0][PAIRS*C-1:0] compress_masks();
    logic [PAIR_W-1:0][PAIRS*C-1:0] masks;
    for (int unsigned step = 0; step < PAIR_W; step++) begin
      masks[step] = compress_mask(step);
    end
    return masks;
  endfunction

  // upper-right blocks of transpose step k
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
    for (int unsigned span = 2 * P * size; span < PAIRS; span = span * 2) begin
      mask |= mask << span;
    end
    return mask;
  endfunction

  function automatic logic [OUTPUT_W-1:0][PAIRS-1:0] transpose_masks();
    logic [OUTPUT_W-1:0][PAIRS-1:0] masks;
    for (int unsigned step = 0; step < OUTPUT_W; step++) begin
      masks[step] = transpose_mask(step);
    end
    return masks;
  endfunction

  localparam voq_bits_t PAIR_MASK = pair_mask();
  localparam logic [PAIR_W-1:0][PAIRS*C-1:0] COMPRESS_MASK = compress_masks();
  localparam logic [OUTPUT_W-1:0][PAIRS-1:0] TRANSPOSE_MASK = transpose_masks();

  // The nonempty bits of one class are gathered into an [output][input]
  // plane by constant shifts and masks, which are only wiring after
  // synthesis. Do not rewrite this as a per-bit loop, because the simulator
  // then spends minutes on the 64-port build.
  function automatic matrix_t class_plane(input voq_bits_t bits, input int unsigned tclass);
    voq_bits_t packed_bits;
    matrix_t result;
    int unsigned distance;

    packed_bits = (bits >> tclass) & PAIR_MASK;
    for (int unsigned step = 0; step < PAIR_W; step++) begin
      distance = (C - 1) << step;
      packed_bits = (packed_bits & ~COMPRESS_MASK[step])
                  | ((packed_bits & COMPRESS_MASK[step]) >> distance);
    end

    result = packed_bits[PAIRS-1:0];
    for (int unsigned step = 0; step < OUTPUT_W; step++) begin
      distance = (P - 1) << step;
      result = (result & ~(TRANSPOSE_MASK[step] | (TRANSPOSE_MASK[step] << distance)))
             | ((result & TRANSPOSE_MASK[step]) << distance)
             | ((result >> distance) & TRANSPOSE_MASK[step]);
    end
    return result;
  endfunction

  logic [C-1:0][P-1:0][P-1:0] plane;  // [class][output][input]

  always_comb begin
    for (int c = 0; c < C; c++) begin
      plane[c] = class_plane(nonempty, c);
    end
  end

  // ===========================================================================
  // Port and deficit flags
  // ===========================================================================

  logic         [P-1:0]        port_ok;
  logic         [C-1:0][P-1:0] output_ok;  // [class][output]
  logic         [C-1:1][P-1:0] deficit_plane;  // [class][output], D > 0
  deficit_set_t [E-1:0]        deficit;
  deficit_set_t                deficit_view;
  engine_sel_t                 view;

  // Every engine samples and commits against its own set, and the two sample
  // and commit phases of one engine are adjacent. One register picks the set
  // for both, so the request and charge logic exist once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view <= engine_in_view(PHASE_W'(0));
    end else begin
      view <= engine_in_view(phase + PHASE_W'(1));
    end
  end

  assign deficit_view = deficit[view];

  // Phase strobes are registered from the next phase, so the phase input
  // drives these few flops only and the wide enables start at local flops.
  logic [E-1:0] sample_window;
  logic [E-1:0] commit_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < E; e++) begin
        sample_window[e] <= PHASE_W'(0) == sample_phase(e);
        commit_window[e] <= PHASE_W'(0) == commit_phase(e);
      end
    end else begin
      for (int e = 0; e < E; e++) begin
        sample_window[e] <= phase + PHASE_W'(1) == sample_phase(e);
        commit_window[e] <= phase + PHASE_W'(1) == commit_phase(e);
      end
    end
  end

  always_comb begin
    for (int o = 0; o < P; o++) begin
      port_ok[o] = global_cfg.enable && port_cfg[o].enable && link[o].up;
      for (int c = 0; c < C; c++) begin
        output_ok[c][o] = class_ok[o][c] && port_ok[o];
      end
      for (int c = 1; c < C; c++) begin
        deficit_plane[c][o] = deficit_view[o][c] != '0;
      end
    end
  end

  // ===========================================================================
  // Eligibility and class selection
  // ===========================================================================

  // one vector per output, one bit per input
  logic [      P-1:0][C-1:0][P-1:0] eligible;
  logic [      P-1:0][P-1:0]        strict;
  logic [      P-1:0][P-1:0]        full;
  logic [      P-1:0][P-1:0]        pair_deficit;  // a weighted class with D > 0
  logic [      P-1:0][P-1:0]        first;
  logic [CLASS_W-1:0][P-1:0][P-1:0] class_bits;
  logic [      P-1:0]               input_strict;
  logic [      P-1:0]               output_deficit;

  always_comb begin
    for (int o = 0; o < P; o++) begin
      for (int c = 0; c < C; c++) begin
        eligible[o][c] = plane[c][o] & port_ok & {P{output_ok[c][o]}};
      end
    end
  end

  // class 0, else the lowest weighted class with D > 0, else the lowest
  always_comb begin
    logic [P-1:0] funded;
    logic [P-1:0] candidate;
    logic [P-1:0] taken;

    class_bits = '0;
    for (int o = 0; o < P; o++) begin
      strict[o]       = eligible[o][0];
      full[o]         = eligible[o][0];
      pair_deficit[o] = '0;
      for (int c = 1; c < C; c++) begin
        full[o] |= eligible[o][c];
        pair_deficit[o] |= eligible[o][c] & {P{deficit_plane[c][o]}};
      end

      taken = strict[o];
      for (int c = 1; c < C; c++) begin
        funded    = eligible[o][c] & {P{deficit_plane[c][o]}};
        candidate = (funded & pair_deficit[o]) | (eligible[o][c] & ~pair_deficit[o]);
        for (int b = 0; b < CLASS_W; b++) begin
          if (c[b]) class_bits[b][o] |= candidate & ~taken;
        end
        taken |= candidate;
      end
    end
  end

  // ===========================================================================
  // Input and output reductions
  // ===========================================================================

  logic [C-1:1][P-1:0] weighted_now;  // eligible weighted classes per output

  // The path from the nonempty flops through these reductions ends at the
  // sampling registers of lps_match in the same cycle. Keep it to the two
  // 64-input OR reductions and a few gates.
  always_comb begin
    input_strict = or_rows(strict);

    for (int o = 0; o < P; o++) begin
      output_deficit[o] = |(pair_deficit[o] & ~input_strict);
      first[o] = strict[o]
               | (full[o] & ~input_strict & (pair_deficit[o] | {P{!output_deficit[o]}}));
      for (int c = 1; c < C; c++) begin
        weighted_now[c][o] = |eligible[o][c];
      end
    end
  end

  assign req_full  = full;
  assign req_first = first;
  assign req_class = class_bits;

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

    assign sample_now = sample_window[e] && (e == 0 || armed[0]);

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

  logic         [C-1:1][P-1:0] seen_now;
  logic         [P-1:0]        charge_valid;
  logic         [P-1:0][C-1:1] charge_hit;
  deficit_set_t                charged;
  logic         [P-1:0]        refill_charged;
  logic         [P-1:0]        refill_idle;
  deficit_set_t                next_charged;
  deficit_set_t                next_idle;
  deficit_set_t                deficit_next;

  assign seen_now = weighted_seen[view];

  // The per-output records are used, because the per-input ones would need a
  // 64-input OR per output behind validation. Both outcomes of every output
  // are prepared from registers, and the validation only picks one of them.
  always_comb begin
    logic [CLASS_W-1:0] charge_class;
    for (int o = 0; o < P; o++) begin
      charge_valid[o] = 1'b0;
      for (int e = 0; e < E; e++) begin
        charge_valid[o] |= commit_xbar[e][o].valid;
      end
      charge_class = commit_class[view][o];

      refill_charged[o] = 1'b1;
      refill_idle[o]    = 1'b1;
      for (int c = 1; c < C; c++) begin
        charge_hit[o][c] = charge_class == CLASS_W'(c) && deficit_plane[c][o];
        charged[o][c] = charge_hit[o][c] ? deficit_view[o][c] - 1'b1 : deficit_view[o][c];
        if (seen_now[c][o] && charged[o][c] != '0) refill_charged[o] = 1'b0;
        if (seen_now[c][o] && deficit_plane[c][o]) refill_idle[o] = 1'b0;
      end

      for (int c = 1; c < C; c++) begin
        next_charged[o][c] = refill_charged[o] ? port_cfg[o].quantum[c] : charged[o][c];
        next_idle[o][c]    = refill_idle[o] ? port_cfg[o].quantum[c] : deficit_view[o][c];
      end
      deficit_next[o] = charge_valid[o] ? next_charged[o] : next_idle[o];
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_deficit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit[e] <= '0;
      end else if (commit_window[e] && armed[e]) begin
        deficit[e] <= deficit_next;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{global_cfg, port_cfg, link, commit_xbar};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [P-1:0][P-1:0] bad_class;
  logic [P-1:0][P-1:0] weighted_class;
  logic [E-1:0]        commit_any;
  logic [E-1:0]        at_sample;
  logic [E-1:0]        at_commit;
  logic [E-1:0]        own_view;

  always_comb begin
    logic [P-1:0] presented;
    bad_class      = '0;
    weighted_class = '0;
    for (int b = 0; b < CLASS_W; b++) begin
      weighted_class |= req_class[b];
    end

    for (int o = 0; o < P; o++) begin
      for (int c = 0; c < C; c++) begin
        presented = full[o];
        for (int b = 0; b < CLASS_W; b++) begin
          presented &= c[b] ? class_bits[b][o] : ~class_bits[b][o];
        end
        bad_class[o] |= presented & ~eligible[o][c];
      end
    end

    for (int e = 0; e < E; e++) begin
      at_sample[e]  = phase == sample_phase(e);
      at_commit[e]  = phase == commit_phase(e);
      own_view[e]   = view == engine_sel_t'(e);
      commit_any[e] = 1'b0;
      for (int o = 0; o < P; o++) begin
        commit_any[e] |= commit_xbar[e][o].valid;
      end
    end
  end

  a_strict_is_class0 :
  assert property (@(posedge clk) disable iff (!rst_n) (strict & weighted_class) == '0);

  a_first_within_full :
  assert property (@(posedge clk) disable iff (!rst_n) (req_first & ~req_full) == '0);

  a_class_only_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) (weighted_class & ~req_full) == '0);

  a_presented_class_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) bad_class == '0);

  a_one_engine_commits :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(commit_any));

  a_charge_in_commit_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (charge_valid != '0) |-> (at_commit != '0));

  a_sample_window_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sample_window == at_sample);

  a_commit_window_phase :
  assert property (@(posedge clk) disable iff (!rst_n) commit_window == at_commit);

  for (genvar e = 0; e < E; e++) begin : g_commit_check
    a_commit_in_phase :
    assert property (@(posedge clk) disable iff (!rst_n) commit_any[e] |-> at_commit[e]);

    // deficit sets
    a_own_set_at_sample :
    assert property (@(posedge clk) disable iff (!rst_n) at_sample[e] |-> own_view[e]);

    a_own_set_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n) at_commit[e] |-> own_view[e]);

    a_other_set_held :
    assert property (@(posedge clk) disable iff (!rst_n) !own_view[e] |=> $stable(deficit[e]));
  end
`endif

endmodule
