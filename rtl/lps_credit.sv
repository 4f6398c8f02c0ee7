// =============================================================================
// lps_credit.sv : egress XOFF and credit counters
// =============================================================================

module lps_credit
  import lps_pkg::*;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ64,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned E = CFG.engines
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic            [PHASE_W-1:0]                      phase,
    input  lps_link_t       [      P-1:0]                      link,
    input  lps_global_cfg_t                                    global_cfg,
    input  lps_grant_t      [      E-1:0][P-1:0]               commit,
    input  lps_res_evt_t    [      P-1:0]                      res_evt,
    input  lps_grant_t      [      E-1:0][P-1:0]               cancelled,
    output logic            [      P-1:0][C-1:0]               class_ok,
    output logic            [      E-1:0][P-1:0][       C-1:0] credit_ok,
    output logic            [      P-1:0][C-1:0][CREDIT_W-1:0] credit,
    output logic            [      P-1:0][  3:0]               audit
);

  localparam int unsigned FC_W = 8;
  localparam int unsigned MASK_SLOTS = 2 * CFG.max_rtt + INTERNAL_LATENCY;
  localparam int unsigned TIMER_W = $clog2(MASK_SLOTS);
  localparam int unsigned GRANTS = E * P;
  localparam logic [PHASE_W-1:0] PH_CANCEL = PHASE_W'(SLOT_CYCLES - 1);
  localparam int unsigned CHUNKS = (int'(PH_COMMIT_A) + SLOT_CYCLES - int'(PH_CANCEL)) % SLOT_CYCLES;
  localparam int unsigned CHUNK = GRANTS / CHUNKS;
  localparam int unsigned MISSED_W = $clog2(P + 1);
  localparam int unsigned CANCEL_W = $clog2(GRANTS + 1);
  localparam int unsigned SUM_W = $clog2(2 ** CREDIT_W + P + 2 * GRANTS + 2 ** FC_W);

  if (E == 1) begin : g_xoff

    // =========================================================================
    // IQ64 XOFF
    // =========================================================================

    for (genvar o = 0; o < P; o++) begin : g_output
      assign class_ok[o] = {C{!link[o].xoff}};
    end

    assign credit_ok = '1;
    assign credit    = '0;
    assign audit     = '0;

    logic unused_inputs;
    assign unused_inputs = ^{clk, rst_n, phase, link, global_cfg, commit, res_evt, cancelled};

  end else begin : g_credit

    // =========================================================================
    // Cancellation staging
    // =========================================================================

    // The records of a slot arrive in the last phase and are credited at the
    // edge ending the engine A commit phase, four cycles later. They are held
    // and counted a quarter per cycle, so each class counts a quarter of the
    // records at a time.
    lps_grant_t [GRANTS-1:0] cancel_hold;
    lps_grant_t [ CHUNK-1:0] cancel_chunk;
    logic       [CHUNKS-1:0] chunk_turn;  // one-hot, quarter counted now
    logic                    cancel_any;

    always_comb begin
      cancel_any = 1'b0;
      for (int e = 0; e < E; e++) begin
        for (int i = 0; i < P; i++) begin
          cancel_any |= cancelled[e][i].valid;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cancel_hold <= '0;
        chunk_turn  <= '0;
      end else begin
        chunk_turn <= {chunk_turn[CHUNKS-2:0], cancel_any};
        if (cancel_any) cancel_hold <= cancelled;
      end
    end

    always_comb begin
      cancel_chunk = '0;
      for (int k = 0; k < CHUNKS; k++) begin
        if (chunk_turn[k]) cancel_chunk = cancel_hold[k*CHUNK+:CHUNK];
      end
    end

    // =========================================================================
    // Event decode
    // =========================================================================

    logic [    P-1:0][P-1:0] commit_output;  // one-hot output per input
    logic [    P-1:0][C-1:0] commit_class;
    logic [CHUNK-1:0][P-1:0] cancel_output;
    logic [CHUNK-1:0][C-1:0] cancel_class;
    logic [    P-1:0][P-1:0] missed_output;
    logic [    P-1:0][P-1:0] ambiguous_output;
    logic [    P-1:0][C-1:0] event_class;

    // The engines commit in different phases, so their records are merged
    // per input before the decode.
    always_comb begin
      for (int i = 0; i < P; i++) begin
        commit_output[i] = '0;
        commit_class[i]  = '0;
        for (int e = 0; e < E; e++) begin
          if (commit[e][i].valid) begin
            commit_output[i] = P'(1) << commit[e][i].out_port;
            commit_class[i]  = C'(1) << commit[e][i].tclass;
          end
        end
      end
      for (int n = 0; n < CHUNK; n++) begin
        cancel_output[n] = cancel_chunk[n].valid ? P'(1) << cancel_chunk[n].out_port : '0;
        cancel_class[n]  = C'(1) << cancel_chunk[n].tclass;
      end
      for (int i = 0; i < P; i++) begin
        missed_output[i]    = (res_evt[i].valid && res_evt[i].missed)
                            ? P'(1) << res_evt[i].out_port : '0;
        ambiguous_output[i] = (res_evt[i].valid && res_evt[i].ambiguous)
                            ? P'(1) << res_evt[i].out_port : '0;
        event_class[i] = C'(1) << res_evt[i].tclass;
      end
    end

    // =========================================================================
    // Credit counters and audits
    // =========================================================================

    lps_audit_state_e [P-1:0][C-1:0]               audit_state;
    logic             [P-1:0][C-1:0][ TIMER_W-1:0] audit_timer;
    logic             [P-1:0][C-1:0][CREDIT_W-1:0] credit_q;
    logic             [P-1:0][C-1:0][CANCEL_W-1:0] cancel_pending;
    logic             [P-1:0][C-1:0][CANCEL_W-1:0] cancel_count;
    logic             [P-1:0][C-1:0]               consume;
    logic             [P-1:0]                      was_up;
    logic                                          word_slot;

    // Link words, flow control and cancellations take effect at the edge
    // ending the engine A commit phase. That places them after the commit of
    // m_s and before the sampling of m_s+1, where the slot order puts step 1.
    assign word_slot = phase == PH_COMMIT_A;

    for (genvar o = 0; o < P; o++) begin : g_output
      logic [C-1:0][       P-1:0] consume_hit;
      logic [C-1:0][   CHUNK-1:0] cancel_hit;
      logic [C-1:0][       P-1:0] missed_hit;
      logic [C-1:0][       P-1:0] ambiguous_hit;
      logic                       came_up;
      logic [C-1:0]               audit_start;
      logic [C-1:0]               word_fc;
      logic [C-1:0]               word_empty;
      logic [C-1:0]               mask_done;
      logic [C-1:0][    FC_W-1:0] fc_last;
      logic [C-1:0][   SUM_W-1:0] credit_sum;
      logic [C-1:0][CREDIT_W-1:0] credit_capped;

      // hits on this output
      always_comb begin
        for (int c = 0; c < C; c++) begin
          for (int n = 0; n < CHUNK; n++) begin
            cancel_hit[c][n] = cancel_output[n][o] && cancel_class[n][c];
          end
          for (int i = 0; i < P; i++) begin
            consume_hit[c][i]   = commit_output[i][o] && commit_class[i][c];
            missed_hit[c][i]    = missed_output[i][o] && event_class[i][c];
            ambiguous_hit[c][i] = ambiguous_output[i][o] && event_class[i][c];
          end
        end
      end

      assign came_up = word_slot && link[o].up && !was_up[o];

      always_comb begin
        for (int c = 0; c < C; c++) begin
          consume[o][c] = |consume_hit[c];
          cancel_count[o][c] = CANCEL_W'($countones(cancel_hit[c]));
          audit_start[c] = came_up || |ambiguous_hit[c];

          word_fc[c] = word_slot && link[o].up && link[o].fc_valid
                    && link[o].fc_class == CLASS_W'(c);
          word_empty[c] = word_fc[c] && link[o].egress_empty;
          mask_done[c] = audit_state[o][c] == AUDIT_EMPTY
                      || (audit_state[o][c] == AUDIT_MASK
                          && audit_timer[o][c] == TIMER_W'(MASK_SLOTS - 1));
        end
      end

      // returns first, then the commit
      always_comb begin
        for (int c = 0; c < C; c++) begin
          credit_sum[c] = SUM_W'(credit_q[o][c]) + SUM_W'(MISSED_W'($countones(missed_hit[c])));
          if (word_slot) begin
            credit_sum[c] += SUM_W'(cancel_pending[o][c]) + SUM_W'(cancel_count[o][c]);
          end
          if (word_fc[c]) begin
            credit_sum[c] += SUM_W'(FC_W'(link[o].egress_fc - fc_last[c]));
          end
          if (consume[o][c] && credit_sum[c] != '0) begin
            credit_sum[c] -= 1'b1;
          end

          if (credit_sum[c] > SUM_W'(global_cfg.credit_cap)) begin
            credit_capped[c] = global_cfg.credit_cap;
          end else begin
            credit_capped[c] = credit_sum[c][CREDIT_W-1:0];
          end
        end
      end

      // baselines and pending cancellations
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          was_up[o]         <= 1'b0;
          fc_last           <= '0;
          cancel_pending[o] <= '0;
        end else begin
          if (word_slot) was_up[o] <= link[o].up;

          for (int c = 0; c < C; c++) begin
            if (word_fc[c]) fc_last[c] <= link[o].egress_fc;

            if (word_slot) cancel_pending[o][c] <= '0;
            else cancel_pending[o][c] <= cancel_pending[o][c] + cancel_count[o][c];
          end
        end
      end

      // credit and audit state
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int c = 0; c < C; c++) begin
            audit_state[o][c] <= AUDIT_IDLE;
          end
          audit_timer[o] <= '0;
          credit_q[o]    <= '0;
        end else begin
          for (int c = 0; c < C; c++) begin
            if (audit_start[c]) begin
              audit_state[o][c] <= AUDIT_MASK;
              audit_timer[o][c] <= '0;
              credit_q[o][c]    <= '0;
            end else if (audit_state[o][c] == AUDIT_IDLE) begin
              credit_q[o][c] <= credit_capped[c];
            end else if (word_slot) begin
              if (mask_done[c] && word_empty[c]) begin
                audit_state[o][c] <= AUDIT_IDLE;
                credit_q[o][c]    <= global_cfg.credit_cap;
              end else if (mask_done[c]) begin
                audit_state[o][c] <= AUDIT_EMPTY;
              end else begin
                audit_timer[o][c] <= audit_timer[o][c] + 1'b1;
              end
            end
          end
        end
      end

      // status
      always_comb begin
        audit[o] = '0;
        for (int c = 0; c < C; c++) begin
          class_ok[o][c] = credit_q[o][c] != '0 && audit_state[o][c] == AUDIT_IDLE;
          audit[o][c]    = audit_state[o][c] != AUDIT_IDLE;
        end
      end
    end

    assign credit = credit_q;

    for (genvar e = 0; e < E; e++) begin : g_engine
      assign credit_ok[e] = class_ok;
    end

    logic unused_inputs;
    assign unused_inputs = ^{link, global_cfg};

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (E > 1) begin : g_check
    logic [CREDIT_W-1:0]        cap_last;
    logic                       cap_steady;
    logic [       P-1:0][C-1:0] over_cap;
    logic [       P-1:0][C-1:0] consume_empty;
    logic [       P-1:0][C-1:0] consume_twice;
    logic [       P-1:0][C-1:0] audit_credit;
    logic [       P-1:0][C-1:0] timer_over;
    logic [       P-1:0][C-1:0] cancel_over;
    logic [       E-1:0]        engine_commits;

    // a lowered capacity clips the counters one cycle later
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) cap_last <= '0;
      else cap_last <= global_cfg.credit_cap;
    end

    assign cap_steady = cap_last == global_cfg.credit_cap;

    for (genvar o = 0; o < P; o++) begin : g_output
      always_comb begin
        for (int c = 0; c < C; c++) begin
          over_cap[o][c] = cap_steady && g_credit.credit_q[o][c] > global_cfg.credit_cap;
          consume_empty[o][c] = g_credit.consume[o][c] && g_credit.credit_q[o][c] == '0;
          consume_twice[o][c] = $countones(g_credit.g_output[o].consume_hit[c]) > 1;
          audit_credit[o][c]  = g_credit.audit_state[o][c] != AUDIT_IDLE
                             && g_credit.credit_q[o][c] != '0;
          timer_over[o][c] = g_credit.audit_timer[o][c] > TIMER_W'(MASK_SLOTS - 1);
          cancel_over[o][c]   = !g_credit.word_slot
                             && int'(g_credit.cancel_pending[o][c])
                              + int'(g_credit.cancel_count[o][c]) > int'(GRANTS);
        end
      end
    end

    always_comb begin
      for (int e = 0; e < E; e++) begin
        engine_commits[e] = 1'b0;
        for (int i = 0; i < P; i++) begin
          engine_commits[e] |= commit[e][i].valid;
        end
      end
    end

    a_cancel_in_last_phase :
    assert property (@(posedge clk) disable iff (!rst_n) g_credit.cancel_any |-> phase == PH_CANCEL);

    a_one_engine_commits :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_commits));

    a_credit_within_cap :
    assert property (@(posedge clk) disable iff (!rst_n) over_cap == '0);

    a_commit_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) consume_empty == '0);

    a_one_commit_per_class :
    assert property (@(posedge clk) disable iff (!rst_n) consume_twice == '0);

    a_audit_holds_zero :
    assert property (@(posedge clk) disable iff (!rst_n) audit_credit == '0);

    a_audit_timer_range :
    assert property (@(posedge clk) disable iff (!rst_n) timer_over == '0);

    a_cancel_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) cancel_over == '0);
  end
`endif

endmodule
