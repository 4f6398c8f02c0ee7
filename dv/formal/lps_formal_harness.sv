// =============================================================================
// lps_formal_harness.sv : request and match engines on an abstract image
// =============================================================================

module lps_formal_harness
  import lps_pkg::*;
#(
    parameter int unsigned ENGINES = 1,
    parameter int unsigned IMAGE_W = 2,
    parameter int unsigned SERVICE_BOUND = 16,
    parameter int unsigned MASK_MODE = 1,
    localparam lps_cfg_t CFG = '{
        ports: LPS_CFG_FORMAL.ports,
        classes: LPS_CFG_FORMAL.classes,
        engines: ENGINES,
        ring_depth: LPS_CFG_FORMAL.ring_depth,
        grant_delay: LPS_CFG_FORMAL.grant_delay,
        xbar_rows: LPS_CFG_FORMAL.xbar_rows,
        max_rtt: LPS_CFG_FORMAL.max_rtt,
        op_queue_words: LPS_CFG_FORMAL.op_queue_words,
        build_id: LPS_CFG_FORMAL.build_id
    },
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned E = CFG.engines
) (
    input logic clk,
    input logic rst_n,

    input logic [P-1:0][P-1:0][        C-1:0]              arrival,
    input logic [P-1:0][P-1:0][        C-1:0]              snapshot,
    input logic [P-1:0][P-1:0][        C-1:0][IMAGE_W-1:0] snapshot_count,
    input logic [P-1:0][C-1:0]                             class_ok_next,
    input logic [E-1:0][P-1:0][        C-1:0]              credit_extra,
    input logic [P-1:0][  3:1][QUANTUM_W-1:0]              quantum
);

  localparam int unsigned VOQS = P * P * C;
  localparam int unsigned VOQ_INDEX_W = $clog2(VOQS);
  localparam int unsigned PORT_INDEX_W = $clog2(P);
  localparam int unsigned CLASS_INDEX_W = $clog2(C);
  localparam int unsigned WAIT_W = $clog2(SERVICE_BOUND + 1);
  localparam int unsigned VALIDATE_DELAY =
      (SLOT_CYCLES + int'(PH_COMMIT_A) - int'(PH_SAMPLE_A)) % SLOT_CYCLES;

  // The premise orders class 0 ahead of a single weighted class and ignores
  // deficits, and VOQ indices are taken as bit fields.
  if (C != 2 || E > 2 || P != (1 << PORT_INDEX_W)) begin : g_config_check
    $error("lps_formal_harness: written for 2 classes, 1 or 2 engines and 2^n ports");
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

`ifdef FORMAL
  // The first cycle is in reset. Later resets are free.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end
`endif

  // ===========================================================================
  // Slot timer
  // ===========================================================================

  logic [PHASE_W-1:0] phase;
  logic [ SLOT_W-1:0] slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      slot  <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (phase == PHASE_W'(SLOT_CYCLES - 1)) slot <= slot + 1'b1;
    end
  end

  // ===========================================================================
  // Engine phases
  // ===========================================================================

  // Both engines validate 7 cycles after they sample, and each samples 4
  // cycles after the other.
  localparam int unsigned OTHER_SAMPLE_DELAY =
      (SLOT_CYCLES + int'(PH_SAMPLE_B) - int'(PH_SAMPLE_A)) % SLOT_CYCLES;

  function automatic logic [PHASE_W-1:0] sample_phase(int unsigned engine);
    return (engine == 0) ? PH_SAMPLE_A : PH_SAMPLE_B;
  endfunction

  function automatic logic [PHASE_W-1:0] commit_phase(int unsigned engine);
    return (engine == 0) ? PH_COMMIT_A : PH_COMMIT_B;
  endfunction

  logic [E-1:0]             engine_samples;
  logic [E-1:0]             engine_validates;
  logic                     sampling;
  logic                     validating;
  logic [E-1:0][SLOT_W-1:0] matching_index;

  // Matching B of slot s samples in slot s + 1.
  always_comb begin
    for (int e = 0; e < E; e++) begin
      engine_samples[e]   = phase == sample_phase(e);
      engine_validates[e] = phase == commit_phase(e);
      matching_index[e]   = slot - SLOT_W'(e);
    end
  end

  assign sampling   = |engine_samples;
  assign validating = |engine_validates;

  // ===========================================================================
  // Links, enables and egress masks
  // ===========================================================================

  lps_global_cfg_t                       global_cfg;
  lps_port_cfg_t   [P-1:0]               port_cfg;
  lps_link_t       [P-1:0]               link;
  logic            [P-1:0][C-1:0]        class_ok;
  logic            [E-1:0][P-1:0][C-1:0] credit_ok;

  always_comb begin
    global_cfg            = '0;
    global_cfg.enable     = 1'b1;
    global_cfg.rtt_max    = RTT_W'(CFG.max_rtt);
    global_cfg.credit_cap = CREDIT_W'(128);
    for (int p = 0; p < P; p++) begin
      port_cfg[p]         = '0;
      port_cfg[p].enable  = 1'b1;
      port_cfg[p].quantum = quantum[p];
      link[p]             = '0;
      link[p].state       = LINK_UP;
      link[p].up          = 1'b1;
    end
  end

  // Egress mask changes
  localparam int unsigned MASK_ANY_CYCLE = 0;
  localparam int unsigned MASK_PER_SLOT = 1;
  localparam int unsigned MASK_CREDIT = 2;

  if (MASK_MODE > MASK_CREDIT) begin : g_mask_check
    $error("lps_formal_harness: unknown MASK_MODE");
  end

  // The service bound needs masks that never open between a validation and
  // the next sampling. MASK_PER_SLOT takes XOFF from the word of each slot.
  // MASK_CREDIT lets the mask change in any cycle but only close after a
  // validation, as credits that are consumed at a commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) class_ok <= '0;
    else if (MASK_MODE == MASK_ANY_CYCLE) class_ok <= class_ok_next;
    else if (MASK_MODE == MASK_PER_SLOT) begin
      if (phase == PHASE_W'(PH_RX_OPS - 1)) class_ok <= class_ok_next;
    end else if (MASK_MODE == MASK_CREDIT) begin
      class_ok <= validating ? class_ok & class_ok_next : class_ok_next;
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_credit
    assign credit_ok[e] = class_ok | credit_extra[e];
  end

  // ===========================================================================
  // Abstract image
  // ===========================================================================

  logic       [P-1:0][P-1:0][      C-1:0][IMAGE_W-1:0] count;
  logic       [P-1:0][P-1:0][      C-1:0]              nonempty;
  logic       [P-1:0][P-1:0][      C-1:0]              committed;
  logic       [E-1:0][P-1:0][      P-1:0][      C-1:0] committed_by;
  logic                                                window_open;

  lps_grant_t [E-1:0][P-1:0]                           accept;
  lps_grant_t [E-1:0][P-1:0]                           commit;
  lps_xbar_t  [E-1:0][P-1:0]                           commit_xbar;
  logic       [E-1:0][P-1:0][CLASS_W-1:0]              commit_class;
  logic       [E-1:0]                                  commit_strobe;

  // Operations stop in the cycle of a commit, so that the next sampling sees
  // the image exactly as validated less the commit.
  assign window_open = !validating;

  // Commit decode
  logic [E-1:0][P-1:0][PORT_INDEX_W-1:0] commit_output;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int i = 0; i < P; i++) commit_output[e][i] = PORT_INDEX_W'(commit[e][i].out_port);
    end
  end

  always_comb begin
    committed    = '0;
    committed_by = '0;
    for (int e = 0; e < E; e++) begin
      for (int i = 0; i < P; i++) begin
        for (int o = 0; o < P; o++) begin
          for (int c = 0; c < C; c++) begin
            if (commit[e][i].valid && commit[e][i].out_port == PORT_W'(o) &&
                commit[e][i].tclass == CLASS_W'(c)) begin
              committed[i][o][c]       = 1'b1;
              committed_by[e][i][o][c] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Count update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int i = 0; i < P; i++) begin
        for (int o = 0; o < P; o++) begin
          for (int c = 0; c < C; c++) begin
            if (committed[i][o][c]) count[i][o][c] <= count[i][o][c] - 1'b1;
            else if (window_open && snapshot[i][o][c]) count[i][o][c] <= snapshot_count[i][o][c];
            else if (window_open && arrival[i][o][c] && count[i][o][c] != '1)
              count[i][o][c] <= count[i][o][c] + 1'b1;
          end
        end
      end
    end
  end

  // Nonempty bits
  always_comb begin
    for (int i = 0; i < P; i++) begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) nonempty[i][o][c] = (count[i][o][c] != '0);
      end
    end
  end

  // ===========================================================================
  // Units under proof
  // ===========================================================================

  logic [      P-1:0][P-1:0]        req_full;
  logic [      P-1:0][P-1:0]        req_first;
  logic [CLASS_W-1:0][P-1:0][P-1:0] req_class;

  lps_req #(
      .CFG(CFG)
  ) u_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase),
      .global_cfg  (global_cfg),
      .port_cfg    (port_cfg),
      .link        (link),
      .nonempty    (nonempty),
      .class_ok    (class_ok),
      .commit_xbar (commit_xbar),
      .commit_class(commit_class),
      .req_full    (req_full),
      .req_first   (req_first),
      .req_class   (req_class)
  );

  for (genvar e = 0; e < E; e++) begin : g_engine
    lps_match #(
        .CFG   (CFG),
        .ENGINE(e)
    ) u_match (
        .clk          (clk),
        .rst_n        (rst_n),
        .phase        (phase),
        .slot         (slot),
        .req_full     (req_full),
        .req_first    (req_first),
        .req_class    (req_class),
        .nonempty     (nonempty),
        .credit_ok    (credit_ok[e]),
        .accept       (accept[e]),
        .commit       (commit[e]),
        .commit_xbar  (commit_xbar[e]),
        .commit_class (commit_class[e]),
        .commit_strobe(commit_strobe[e])
    );
  end

  // ===========================================================================
  // Service premise
  // ===========================================================================

  logic [P-1:0][P-1:0][C-1:0] eligible;
  logic [P-1:0][P-1:0][C-1:0] premise;
  logic [P-1:0]               strict_at_input;
  logic [P-1:0]               strict_at_output;

  always_comb begin
    strict_at_input  = '0;
    strict_at_output = '0;
    for (int i = 0; i < P; i++) begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) eligible[i][o][c] = nonempty[i][o][c] && class_ok[o][c];
        if (eligible[i][o][0]) begin
          strict_at_input[i]  = 1'b1;
          strict_at_output[o] = 1'b1;
        end
      end
    end
    for (int i = 0; i < P; i++) begin
      for (int o = 0; o < P; o++) begin
        premise[i][o][0] = eligible[i][o][0];
        for (int c = 1; c < C; c++) begin
          premise[i][o][c] = eligible[i][o][c] && !strict_at_input[i] && !strict_at_output[o];
        end
      end
    end
  end

  // ===========================================================================
  // Wait counters
  // ===========================================================================

  // The proof follows one VOQ, picked freely in the initial state and then
  // held, which covers every VOQ with one counter. Simulation follows all.
`ifdef FORMAL
  localparam int unsigned TRACKED = 1;
`else
  localparam int unsigned TRACKED = VOQS;
`endif

  logic [TRACKED-1:0][VOQ_INDEX_W-1:0] tracked_voq;
  logic [TRACKED-1:0]                  tracked_premise;
  logic [TRACKED-1:0]                  tracked_commit;
  logic [TRACKED-1:0][          E-1:0] tracked_commit_by;
  logic [TRACKED-1:0][          E-1:0] premise_sampled;
  logic [TRACKED-1:0][          E-1:0] premise_held;
  logic [TRACKED-1:0][     WAIT_W-1:0] waited;

`ifdef FORMAL
  always_ff @(posedge clk) tracked_voq <= tracked_voq;
`else
  for (genvar t = 0; t < TRACKED; t++) begin : g_tracked
    assign tracked_voq[t] = VOQ_INDEX_W'(t);
  end
`endif

  logic [VOQS-1:0]           premise_flat;
  logic [VOQS-1:0]           committed_flat;
  logic [   E-1:0][VOQS-1:0] committed_by_flat;
  logic [VOQS-1:0]           nonempty_flat;

  assign premise_flat      = premise;
  assign committed_flat    = committed;
  assign committed_by_flat = committed_by;
  assign nonempty_flat     = nonempty;

  // VOQ index {input, output, class}, as in the packed image arrays
  logic [TRACKED-1:0][ PORT_INDEX_W-1:0] tracked_input;
  logic [TRACKED-1:0][ PORT_INDEX_W-1:0] tracked_output;
  logic [TRACKED-1:0][CLASS_INDEX_W-1:0] tracked_class;
  logic [TRACKED-1:0]                    tracked_nonempty;
  logic [TRACKED-1:0][            E-1:0] tracked_credit;

  for (genvar t = 0; t < TRACKED; t++) begin : g_tracked_bits
    assign {tracked_input[t], tracked_output[t], tracked_class[t]} = tracked_voq[t];
    assign tracked_premise[t] = premise_flat[tracked_voq[t]];
    assign tracked_commit[t] = committed_flat[tracked_voq[t]];
    assign tracked_nonempty[t] = nonempty_flat[tracked_voq[t]];
    for (genvar e = 0; e < E; e++) begin : g_engine_bits
      assign tracked_commit_by[t][e] = committed_by_flat[e][tracked_voq[t]];
      assign tracked_credit[t][e] = credit_ok[e][tracked_output[t]][tracked_class[t]];
    end
  end

  // Premise matchings in a row without a grant. With two engines a matching
  // counts only while the premise also holds at the other engine's sampling
  // before its validation, so that the run of premise slots has no gap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      premise_sampled <= '0;
      premise_held    <= '0;
      waited          <= '0;
    end else begin
      for (int t = 0; t < TRACKED; t++) begin
        for (int e = 0; e < E; e++) begin
          if (engine_samples[e]) begin
            premise_sampled[t][e] <= tracked_premise[t];
            premise_held[t][e]    <= tracked_premise[t];
          end else if (sampling && !tracked_premise[t]) begin
            premise_held[t][e] <= 1'b0;
          end

          if (engine_validates[e]) begin
            if (!premise_held[t][e] || tracked_commit[t]) waited[t] <= '0;
            else if (waited[t] != WAIT_W'(SERVICE_BOUND)) waited[t] <= waited[t] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Diagonal matchings
  // ===========================================================================

  // Pair (i, i + k) is the first choice of both arbiters in a diagonal
  // matching with shift k.
  localparam int unsigned HALF_P = P / 2;

  logic [      E-1:0]                   diagonal_sampled;
  logic [      E-1:0][PORT_INDEX_W-1:0] shift_sampled;
  logic [TRACKED-1:0][           E-1:0] diagonal_due;

  // Shift of each sampling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diagonal_sampled <= '0;
      shift_sampled    <= '0;
    end else begin
      for (int e = 0; e < E; e++) begin
        if (engine_samples[e]) begin
          diagonal_sampled[e] <= (matching_index[e] % SLOT_W'(HALF_P)) == 0;
          shift_sampled[e]    <= PORT_INDEX_W'(matching_index[e] / SLOT_W'(HALF_P));
        end
      end
    end
  end

  // Grants owed at validation
  for (genvar t = 0; t < TRACKED; t++) begin : g_diagonal
    for (genvar e = 0; e < E; e++) begin : g_engine
      logic pair_on_diagonal;

      assign pair_on_diagonal = tracked_output[t] == tracked_input[t] + shift_sampled[e];
      assign diagonal_due[t][e] = engine_validates[e] && diagonal_sampled[e] &&
                                  premise_sampled[t][e] && pair_on_diagonal &&
                                  tracked_nonempty[t] && tracked_credit[t][e];
    end
  end

  // Matchings validated since the last diagonal of the tracked shift in the
  // last engine, taken from the slot number. Matchings are numbered in the
  // order of validation, A before B for one slot index. This bound on the
  // wait counter only serves to make the service bound inductive.
  localparam int unsigned DIAGONAL_PERIOD = E * P * HALF_P;
  localparam int unsigned PERIOD_W = $clog2(DIAGONAL_PERIOD);

  logic [ SLOT_W-1:0]               counted_slot;
  logic [ SLOT_W-1:0]               counted_matching;
  logic [TRACKED-1:0][PERIOD_W-1:0] since_diagonal;
  logic [TRACKED-1:0]               waited_in_bound;
  logic                             waited_ok;

  assign counted_slot = slot - ((phase > PH_COMMIT_A) ? SLOT_W'(1) : SLOT_W'(2));
  assign counted_matching = SLOT_W'(E) * counted_slot +
                            ((E == 2 && phase <= PH_COMMIT_A) ? SLOT_W'(1) : SLOT_W'(0));

  for (genvar t = 0; t < TRACKED; t++) begin : g_since
    logic [PORT_INDEX_W-1:0] shift;
    assign shift = tracked_output[t] - tracked_input[t];
    assign since_diagonal[t] = PERIOD_W'(counted_matching - SLOT_W'(E * HALF_P) * SLOT_W'(shift) -
                                         SLOT_W'(E - 1));
  end

  // With one engine a diagonal found empty adds one more matching to the
  // wait. With two, the diagonal of engine B follows a grant of engine A or
  // a sampling of A without the premise, so it leaves at most one.
  always_comb begin
    for (int t = 0; t < TRACKED; t++) begin
      if (since_diagonal[t] == '0)
        waited_in_bound[t] = waited[t] <= WAIT_W'(E == 1 ? DIAGONAL_PERIOD : 1);
      else waited_in_bound[t] = waited[t] <= WAIT_W'(since_diagonal[t]);
    end
    waited_ok = &waited_in_bound;
  end

  // ===========================================================================
  // Properties, immediate form
  // ===========================================================================

  logic commit_form_ok;
  logic one_to_one_ok;
  logic count_safe_ok;
  logic service_ok;
  logic diagonal_ok;

  // Matching checks
  always_comb begin
    commit_form_ok = 1'b1;
    one_to_one_ok  = 1'b1;
    for (int e = 0; e < E; e++) begin
      if (commit_strobe[e] && !engine_validates[e]) commit_form_ok = 1'b0;
      for (int i = 0; i < P; i++) begin
        if (commit[e][i].valid && (!commit_strobe[e] || commit[e][i] != accept[e][i] ||
                                   commit[e][i].out_port >= PORT_W'(P) ||
                                   commit[e][i].tclass >= CLASS_W'(C)))
          commit_form_ok = 1'b0;
        for (int j = i + 1; j < P; j++) begin
          if (commit[e][i].valid && commit[e][j].valid &&
              commit[e][i].out_port == commit[e][j].out_port)
            one_to_one_ok = 1'b0;
        end
      end
      for (int o = 0; o < P; o++) begin
        if (commit_xbar[e][o].valid && commit_xbar[e][o].in_port >= PORT_W'(P))
          one_to_one_ok = 1'b0;
        for (int i = 0; i < P; i++) begin
          if ((commit[e][i].valid && commit[e][i].out_port == PORT_W'(o)) !=
              (commit_xbar[e][o].valid && commit_xbar[e][o].in_port == PORT_W'(i)))
            one_to_one_ok = 1'b0;
          if (commit[e][i].valid && commit[e][i].out_port == PORT_W'(o) &&
              commit_class[e][o] != commit[e][i].tclass)
            commit_form_ok = 1'b0;
        end
      end
    end

    // Image and service checks
    count_safe_ok = 1'b1;
    service_ok    = 1'b1;
    diagonal_ok   = 1'b1;
    for (int t = 0; t < TRACKED; t++) begin
      if (waited[t] >= WAIT_W'(SERVICE_BOUND)) service_ok = 1'b0;
      for (int e = 0; e < E; e++) begin
        if (diagonal_due[t][e] && !tracked_commit_by[t][e]) diagonal_ok = 1'b0;
      end
    end
    for (int i = 0; i < P; i++) begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          if (committed[i][o][c] && count[i][o][c] == '0) count_safe_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_commit_form : assert (commit_form_ok);
      a_one_to_one : assert (one_to_one_ok);
      a_count_safety : assert (count_safe_ok);
      a_diagonal_grant : assert (diagonal_ok);
      a_service_bound : assert (service_ok);
      a_wait_since_diagonal : assert (waited_ok);
    end
  end

`ifdef FORMAL
  // Reachability of the service proof under its assumptions
  always_comb begin
    if (rst_n) begin
      c_diagonal_grant : cover (diagonal_due[0][0] && tracked_commit_by[0][0]);
      c_long_wait : cover (waited[0] == WAIT_W'(3));
    end
  end

  if (E == 2) begin : g_cover_b
    always_comb begin
      if (rst_n) c_diagonal_grant_b : cover (diagonal_due[0][1] && tracked_commit_by[0][1]);
    end
  end
`endif

  // ===========================================================================
  // Properties, concurrent form
  // ===========================================================================

`ifndef FORMAL
  for (genvar e = 0; e < E; e++) begin : g_sva_engine
    p_commit_phase :
    assert property (@(posedge clk) disable iff (!rst_n) commit_strobe[e] |-> engine_validates[e]);

    for (genvar i = 0; i < P; i++) begin : g_sva_input
      p_commit_accepted :
      assert property (@(posedge clk) disable iff (!rst_n)
        commit[e][i].valid |-> commit_strobe[e] && commit[e][i] == accept[e][i]);

      p_commit_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        commit[e][i].valid |-> commit[e][i].out_port < PORT_W'(P) &&
                               commit[e][i].tclass < CLASS_W'(C));

      p_commit_xbar :
      assert property (@(posedge clk) disable iff (!rst_n)
        commit[e][i].valid |-> commit_xbar[e][commit_output[e][i]].valid &&
                               commit_xbar[e][commit_output[e][i]].in_port == PORT_W'(i));

      p_commit_class :
      assert property (@(posedge clk) disable iff (!rst_n)
        commit[e][i].valid |-> commit_class[e][commit_output[e][i]] == commit[e][i].tclass);

      for (genvar j = i + 1; j < P; j++) begin : g_sva_other
        p_one_output_per_input :
        assert property (@(posedge clk) disable iff (!rst_n)
          commit[e][i].valid && commit[e][j].valid |->
            commit[e][i].out_port != commit[e][j].out_port);

        p_one_input_per_output :
        assert property (@(posedge clk) disable iff (!rst_n)
          commit_xbar[e][i].valid && commit_xbar[e][j].valid |->
            commit_xbar[e][i].in_port != commit_xbar[e][j].in_port);
      end
    end
  end

  for (genvar i = 0; i < P; i++) begin : g_sva_input
    for (genvar o = 0; o < P; o++) begin : g_sva_output
      for (genvar c = 0; c < C; c++) begin : g_sva_class
        p_count_safety :
        assert property (@(posedge clk) disable iff (!rst_n)
          committed[i][o][c] |-> count[i][o][c] != '0);

        p_commit_effect :
        assert property (@(posedge clk) disable iff (!rst_n)
          committed[i][o][c] && count[i][o][c] == IMAGE_W'(1) |=> !nonempty[i][o][c]);
      end
    end
  end

  // Starts of the diagonal and service checks
  logic [TRACKED-1:0][E-1:0] diagonal_start;
  logic [TRACKED-1:0][E-1:0] premise_start;

  for (genvar t = 0; t < TRACKED; t++) begin : g_sva_tracked
    for (genvar e = 0; e < E; e++) begin : g_sva_engine
      logic [PORT_INDEX_W-1:0] shift;

      assign shift = PORT_INDEX_W'(matching_index[e] / SLOT_W'(HALF_P));
      assign premise_start[t][e] = engine_samples[e] && tracked_premise[t];
      assign diagonal_start[t][e] = premise_start[t][e] &&
                                    (matching_index[e] % SLOT_W'(HALF_P)) == 0 &&
                                    tracked_output[t] == tracked_input[t] + shift;

      p_diagonal_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
        diagonal_start[t][e] ##VALIDATE_DELAY tracked_nonempty[t] && tracked_credit[t][e]
        |-> tracked_commit_by[t][e]);

      // The other engine samples once between a sampling and its validation.
      p_service_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        premise_start[t][e] ##OTHER_SAMPLE_DELAY (E == 1 || tracked_premise[t])
        ##(VALIDATE_DELAY - OTHER_SAMPLE_DELAY) waited[t] == WAIT_W'(SERVICE_BOUND - 1)
        |-> tracked_commit[t]);
    end

    p_wait_since_diagonal :
    assert property (@(posedge clk) disable iff (!rst_n) waited_in_bound[t]);
  end
`endif

endmodule
