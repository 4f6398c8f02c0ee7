// =============================================================================
// lps_credit.sv : egress XOFF and credit counters
// =============================================================================

module lps_credit
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    parameter  lps_cfg_t    CFG     = LPS_CFG_IQ64,
    parameter  type         grant_t = lps_grant_t,
    localparam int unsigned P       = CFG.ports,
    localparam int unsigned C       = CFG.classes,
    localparam int unsigned E       = CFG.engines
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic            [PHASE_W-1:0]                      phase,
    input  lps_link_t       [      P-1:0]                      link,
    input  lps_global_cfg_t                                    global_cfg,
    input  grant_t          [      E-1:0][P-1:0]               commit,
    input  lps_xbar_t       [      E-1:0][P-1:0]               commit_xbar,
    input  lps_res_evt_t    [      P-1:0]                      res_evt,
    input  grant_t          [      E-1:0][P-1:0]               cancelled,
    input  lps_sweep_t                                         sweep,
    output logic            [      P-1:0][C-1:0]               class_ok,
    output logic            [      E-1:0][P-1:0][       C-1:0] credit_ok,
    output logic            [      P-1:0][C-1:0][CREDIT_W-1:0] credit,
    output logic            [      P-1:0][  3:0]               audit,
    output logic            [      P-1:0]                      credit_err
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned FC_W = 8;
  localparam int unsigned MASK_SLOTS = 2 * CFG.max_rtt + INTERNAL_LATENCY;
  localparam int unsigned TIMER_W = $clog2(MASK_SLOTS);
  localparam logic [CREDIT_W-1:0] CAP_RESET = CREDIT_W'(128);

  localparam int unsigned INDEX_W = $clog2(P);
  localparam int unsigned LOW_W = INDEX_W / 2;
  localparam int unsigned LOW_ROWS = 2 ** LOW_W;
  localparam int unsigned HIGH_ROWS = P / LOW_ROWS;
  localparam int unsigned GROUP = (P < 32) ? P : 32;
  localparam int unsigned GROUPS = P / GROUP;
  localparam int unsigned PART_W = $clog2(GROUP + 1);
  localparam int unsigned SUM_W = $clog2(SLOT_CYCLES * P + 2 ** FC_W);
  localparam int unsigned TOTAL_W = SUM_W + 1;

  // Return stream of one slot. Missed resolutions come two cycles after each
  // window pick, engine A cancels in the last phase and engine B cancels are
  // replayed in phase 2. Phase 2 also carries the resolutions of the last
  // CIOQ2 pick, so the replay replaces only the inputs that have a cancel. Such
  // an input is down and its queue is empty, so it has no resolution to lose.
  localparam logic [PHASE_W-1:0] PH_CANCEL_A = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PH_CANCEL_B = 3'd2;
  localparam logic [PHASE_W-1:0] PH_WORD = PH_COMMIT_A;
  localparam logic [PHASE_W-1:0] PH_ADD = 3'd5;

  if (E == 1) begin : g_xoff

    // =========================================================================
    // IQ64 XOFF
    // =========================================================================

    for (genvar o = 0; o < P; o++) begin : g_output
      assign class_ok[o] = {C{!link[o].xoff}};
    end

    assign credit_ok  = '1;
    assign credit     = '0;
    assign audit      = '0;
    assign credit_err = '0;

    logic unused_inputs;
    assign unused_inputs = ^{clk, rst_n, phase, link, global_cfg, commit, commit_xbar, res_evt,
                             cancelled, sweep};

  end else begin : g_credit

    // =========================================================================
    // Phase strobes
    // =========================================================================

    // The strobes are registered from the next phase, so the phase input
    // drives these few flops only and the wide selects start at local flops.
    logic               at_cancel_a;
    logic               at_cancel_b;
    logic               at_commit_b;
    logic               word_slot;
    logic               add_slot;
    logic [PHASE_W-1:0] next_phase;

    assign next_phase = phase + PHASE_W'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        at_cancel_a <= PHASE_W'(0) == PH_CANCEL_A;
        at_cancel_b <= PHASE_W'(0) == PH_CANCEL_B;
        at_commit_b <= PHASE_W'(0) == PH_COMMIT_B;
        word_slot   <= PHASE_W'(0) == PH_WORD;
        add_slot    <= PHASE_W'(0) == PH_ADD;
      end else begin
        at_cancel_a <= next_phase == PH_CANCEL_A;
        at_cancel_b <= next_phase == PH_CANCEL_B;
        at_commit_b <= next_phase == PH_COMMIT_B;
        word_slot   <= next_phase == PH_WORD;
        add_slot    <= next_phase == PH_ADD;
      end
    end

    // =========================================================================
    // Return events
    // =========================================================================

    function automatic grant_t res_grant(input lps_res_evt_t evt, input logic ambiguous);
      grant_t rec;
      rec.valid    = evt.valid && (ambiguous ? evt.ambiguous : evt.missed);
      rec.out_port = evt.out_port;
      rec.tclass   = evt.tclass;
      return rec;
    endfunction

    grant_t [P-1:0] cancel_b;
    grant_t [P-1:0] event_next;
    grant_t [P-1:0] event_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cancel_b <= '0;
      end else if (at_cancel_a) begin
        cancel_b <= cancelled[E-1];
      end
    end

    always_comb begin
      for (int i = 0; i < P; i++) begin
        event_next[i] = res_grant(res_evt[i], 1'b0);
        if (at_cancel_a && cancelled[0][i].valid) event_next[i] = cancelled[0][i];
        if (at_cancel_b && cancel_b[i].valid) event_next[i] = cancel_b[i];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_q <= '0;
      end else begin
        event_q <= event_next;
      end
    end

    // =========================================================================
    // Input rows
    // =========================================================================

    // Every field bit becomes one row over the inputs. The output field is
    // decoded in two halves, and each output row is the AND of one row of
    // each half.
    function automatic logic [P-1:0][P-1:0] output_rows(input grant_t [P-1:0] events);
      logic [  INDEX_W-1:0][P-1:0] bit_row;
      logic [ LOW_ROWS-1:0][P-1:0] low_row;
      logic [HIGH_ROWS-1:0][P-1:0] high_row;
      logic [        P-1:0][P-1:0] rows;
      for (int i = 0; i < P; i++) begin
        for (int b = 0; b < INDEX_W; b++) bit_row[b][i] = events[i].out_port[b];
      end
      for (int l = 0; l < LOW_ROWS; l++) begin
        low_row[l] = '1;
        for (int b = 0; b < LOW_W; b++) low_row[l] &= l[b] ? bit_row[b] : ~bit_row[b];
      end
      for (int h = 0; h < HIGH_ROWS; h++) begin
        for (int i = 0; i < P; i++) high_row[h][i] = events[i].valid;
        for (int b = 0; b < INDEX_W - LOW_W; b++) begin
          high_row[h] &= h[b] ? bit_row[LOW_W+b] : ~bit_row[LOW_W+b];
        end
      end
      for (int o = 0; o < P; o++) rows[o] = low_row[o%LOW_ROWS] & high_row[o/LOW_ROWS];
      return rows;
    endfunction

    function automatic logic [C-1:0][P-1:0] class_rows(input grant_t [P-1:0] events);
      logic [C-1:0][P-1:0] rows;
      for (int c = 0; c < C; c++) begin
        for (int i = 0; i < P; i++) rows[c][i] = events[i].tclass == CLASS_W'(c);
      end
      return rows;
    endfunction

    // =========================================================================
    // Return counting
    // =========================================================================

    logic [P-1:0][P-1:0]                         event_output;
    logic [C-1:0][P-1:0]                         event_class;
    logic [P-1:0][C-1:0][     P-1:0]             bin_inputs;
    logic [P-1:0][C-1:0][GROUPS-1:0][PART_W-1:0] part_next;
    logic [P-1:0][C-1:0][GROUPS-1:0][PART_W-1:0] part_q;
    logic [P-1:0][C-1:0][ SUM_W-1:0]             sum_q;
    logic [P-1:0][C-1:0][ SUM_W-1:0]             sum_next;

    assign event_output = output_rows(event_q);
    assign event_class  = class_rows(event_q);

    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          bin_inputs[o][c] = event_output[o] & event_class[c];
          for (int g = 0; g < GROUPS; g++) begin
            part_next[o][c][g] = PART_W'($countones(bin_inputs[o][c][g*GROUP+:GROUP]));
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_q <= '0;
      end else begin
        part_q <= part_next;
      end
    end

    // =========================================================================
    // Egress flow-control deltas
    // =========================================================================

    lps_audit_state_e [P-1:0][C-1:0]           audit_state;
    logic             [P-1:0][C-1:0][FC_W-1:0] fc_last;
    logic             [P-1:0][C-1:0][FC_W-1:0] fc_delta;
    logic             [P-1:0][C-1:0]           word_fc;
    logic             [P-1:0][C-1:0]           word_empty;
    logic             [P-1:0]                  was_up;
    logic             [P-1:0]                  came_up;
    // Words take effect at the edge ending the engine A commit phase, after
    // the commit of m(s) and before the sampling of m(s+1).

    always_comb begin
      for (int o = 0; o < P; o++) begin
        came_up[o] = word_slot && link[o].up && !was_up[o];
        for (int c = 0; c < C; c++) begin
          word_fc[o][c] = word_slot && link[o].up && link[o].fc_valid
                       && link[o].fc_class == CLASS_W'(c);
          word_empty[o][c] = word_fc[o][c] && link[o].egress_empty;
        end
      end
    end

    // A word seen during an audit only moves the baseline.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        was_up   <= '0;
        fc_last  <= '0;
        fc_delta <= '0;
      end else if (word_slot) begin
        for (int o = 0; o < P; o++) begin
          was_up[o] <= link[o].up;
          for (int c = 0; c < C; c++) begin
            fc_delta[o][c] <= '0;
            if (word_fc[o][c]) begin
              fc_last[o][c] <= link[o].egress_fc;
              if (audit_state[o][c] == AUDIT_IDLE) begin
                fc_delta[o][c] <= link[o].egress_fc - fc_last[o][c];
              end
            end
          end
        end
      end
    end

    // =========================================================================
    // Slot sums
    // =========================================================================

    // The sum of slot s closes at the add in phase 5 of slot s + 1. The part
    // counts loaded at that edge belong to phase 3, which carries no event.

    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          sum_next[o][c] = add_slot ? SUM_W'(fc_delta[o][c]) : sum_q[o][c];
          for (int g = 0; g < GROUPS; g++) begin
            sum_next[o][c] += SUM_W'(part_q[o][c][g]);
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_q <= '0;
      end else begin
        sum_q <= sum_next;
      end
    end

    // =========================================================================
    // Bank sweep audits
    // =========================================================================

    localparam int unsigned SWEEP_GROUPS = 1 << SWEEP_GROUP_W;

    typedef logic [SWEEP_OUTPUTS-1:0][(1 << CLASS_W)-1:0] sweep_slot_t;

    logic        [ SLOT_CYCLES-1:0][  1:0] sweep_gather;
    logic        [ SLOT_CYCLES-1:0][  1:0] gather_next;
    logic                                  gather_last;
    sweep_slot_t                           sweep_slot;
    logic        [SWEEP_GROUPS-1:0]        sweep_group;
    logic        [           P-1:0][C-1:0] sweep_hit;

    // The rows read in one slot cover four outputs of all classes. Their found
    // bits are complete in phase 2 of the next slot and start audits at its add.
    always_comb begin
      gather_next                         = sweep_gather;
      gather_next[sweep.row[PHASE_W-1:0]] = sweep.found;
      gather_last                         = sweep.row[PHASE_W-1:0] == PHASE_W'(SLOT_CYCLES - 1);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_gather <= '0;
        sweep_slot   <= '0;
        sweep_group  <= '0;
      end else begin
        sweep_gather <= gather_next;
        if (gather_last) begin
          sweep_slot  <= sweep_slot_t'(gather_next);
          sweep_group <= SWEEP_GROUPS'(1) << sweep.row[ROW_W-1:PHASE_W];
        end
      end
    end

    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          sweep_hit[o][c] = add_slot && sweep_group[o/SWEEP_OUTPUTS]
                         && sweep_slot[o%SWEEP_OUTPUTS][c];
        end
      end
    end

    // =========================================================================
    // Audit and commit decode
    // =========================================================================

    logic      [P-1:0][P-1:0] ambiguous_output;
    logic      [C-1:0][P-1:0] ambiguous_class;
    grant_t    [P-1:0]        ambiguous_evt;
    logic      [P-1:0][C-1:0] ambiguous_hit;
    grant_t    [P-1:0]        commit_engine;
    lps_xbar_t [P-1:0]        xbar_engine;
    logic      [P-1:0][C-1:0] consume;

    always_comb begin
      for (int i = 0; i < P; i++) ambiguous_evt[i] = res_grant(res_evt[i], 1'b1);
    end

    assign ambiguous_output = output_rows(ambiguous_evt);
    assign ambiguous_class  = class_rows(ambiguous_evt);

    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          ambiguous_hit[o][c] = |(ambiguous_output[o] & ambiguous_class[c]);
        end
      end
    end

    // The engines commit in different phases, so one class mux serves both.
    // Its select is the early crossbar entry, and the late valid bits only
    // gate the result.
    always_comb begin
      commit_engine = at_commit_b ? commit[E-1] : commit[0];
      xbar_engine   = at_commit_b ? commit_xbar[E-1] : commit_xbar[0];
      for (int o = 0; o < P; o++) begin
        consume[o] = commit_xbar[0][o].valid || commit_xbar[E-1][o].valid
                   ? C'(1) << commit_engine[xbar_engine[o].in_port[INDEX_W-1:0]].tclass : '0;
      end
    end

    // =========================================================================
    // Credit counters and audits
    // =========================================================================

    logic             [P-1:0][C-1:0][ TIMER_W-1:0] audit_timer;
    logic             [P-1:0][C-1:0][CREDIT_W-1:0] credit_q;
    logic             [P-1:0][C-1:0][CREDIT_W-1:0] credit_d;
    logic             [P-1:0][C-1:0][CREDIT_W-1:0] credit_hold;
    logic             [P-1:0][C-1:0]               take;
    logic             [P-1:0][C-1:0]               ok_d;
    lps_audit_state_e [P-1:0][C-1:0]               state_d;
    logic             [P-1:0][C-1:0][ TOTAL_W-1:0] total;
    logic             [P-1:0][C-1:0]               overflow;
    logic             [P-1:0][C-1:0]               class_ok_q;
    logic             [P-1:0][C-1:0]               mask_done;
    logic             [P-1:0][C-1:0]               audit_start;

    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          audit_start[o][c] = came_up[o] || ambiguous_hit[o][c] || sweep_hit[o][c];
          mask_done[o][c] = audit_state[o][c] == AUDIT_EMPTY
                         || (audit_state[o][c] == AUDIT_MASK
                             && audit_timer[o][c] == TIMER_W'(MASK_SLOTS - 1));
          total[o][c] = TOTAL_W'(credit_q[o][c]) + TOTAL_W'(sum_q[o][c]);
          overflow[o][c] = add_slot && audit_state[o][c] == AUDIT_IDLE && sum_q[o][c] != '0
                        && total[o][c] > TOTAL_W'(global_cfg.credit_cap);
        end
      end
    end

    // An audit start or end wins over a consume of the same edge. Consumes
    // and the add fall in different phases. The consume arrives late from
    // validation, so it only steers the last mux.
    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          credit_hold[o][c] = credit_q[o][c];
          state_d[o][c]     = audit_state[o][c];

          if (audit_start[o][c]) begin
            credit_hold[o][c] = '0;
            state_d[o][c]     = AUDIT_MASK;
          end else if (audit_state[o][c] != AUDIT_IDLE) begin
            if (word_slot && mask_done[o][c] && word_empty[o][c]) begin
              credit_hold[o][c] = global_cfg.credit_cap;
              state_d[o][c]     = AUDIT_IDLE;
            end else if (word_slot && mask_done[o][c]) begin
              state_d[o][c] = AUDIT_EMPTY;
            end
          end else if (overflow[o][c]) begin
            credit_hold[o][c] = global_cfg.credit_cap;
          end else if (add_slot) begin
            credit_hold[o][c] = total[o][c][CREDIT_W-1:0];
          end

          take[o][c] = consume[o][c] && !audit_start[o][c] && audit_state[o][c] == AUDIT_IDLE;
          credit_d[o][c] = take[o][c] ? credit_q[o][c] - 1'b1 : credit_hold[o][c];
          ok_d[o][c] = take[o][c] ? credit_q[o][c] > CREDIT_W'(1)
                                  : credit_hold[o][c] != '0 && state_d[o][c] == AUDIT_IDLE;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int o = 0; o < P; o++) begin
          for (int c = 0; c < C; c++) begin
            audit_state[o][c] <= AUDIT_IDLE;
            credit_q[o][c]    <= CAP_RESET;
          end
        end
        audit_timer <= '0;
        class_ok_q  <= '0;
      end else begin
        audit_state <= state_d;
        credit_q    <= credit_d;
        for (int o = 0; o < P; o++) begin
          for (int c = 0; c < C; c++) begin
            class_ok_q[o][c] <= ok_d[o][c];
            if (audit_start[o][c]) begin
              audit_timer[o][c] <= '0;
            end else if (word_slot && audit_state[o][c] == AUDIT_MASK && !mask_done[o][c]) begin
              audit_timer[o][c] <= audit_timer[o][c] + 1'b1;
            end
          end
        end
      end
    end

    // One CREDIT event per overflowing class. The classes of an output are
    // reported one per cycle after the add, well before the next one.
    logic [P-1:0][C-1:0] overflow_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_q <= '0;
      end else begin
        for (int o = 0; o < P; o++) begin
          overflow_q[o] <= add_slot ? overflow[o] : overflow_q[o] >> 1;
        end
      end
    end

    always_comb begin
      for (int o = 0; o < P; o++) credit_err[o] = overflow_q[o][0];
    end

    // =========================================================================
    // Status
    // =========================================================================

    always_comb begin
      for (int o = 0; o < P; o++) begin
        audit[o] = '0;
        for (int c = 0; c < C; c++) begin
          audit[o][c] = audit_state[o][c] != AUDIT_IDLE;
        end
      end
    end

    assign class_ok = class_ok_q;
    assign credit   = credit_q;

    for (genvar e = 0; e < E; e++) begin : g_engine
      assign credit_ok[e] = class_ok_q;
    end

    logic unused_inputs;
    assign unused_inputs = ^{link, global_cfg, commit};

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (E > 1) begin : g_check
    logic [CREDIT_W-1:0]        cap_last;
    logic                       cap_lowering;
    logic [       P-1:0][C-1:0] cap_stale;
    logic [       P-1:0][C-1:0] rewritten;
    logic [       P-1:0][C-1:0] over_cap;
    logic [       P-1:0][C-1:0] consume_empty;
    logic [       P-1:0][C-1:0] audit_credit;
    logic [       P-1:0][C-1:0] timer_over;
    logic [       E-1:0]        engine_commits;
    logic [       P-1:0]        cancel_up;
    logic                       missed_none;
    logic [       P-1:0]        missed_cancelled;
    logic                       event_any;

    // A lowered capacity leaves higher counters in place. Such a counter is
    // exempt from the edge of the lowering until it is next written from the
    // capacity or from a nonzero sum.
    assign cap_lowering = global_cfg.credit_cap < cap_last;

    always_comb begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          rewritten[o][c] = g_credit.audit_start[o][c]
                         || (g_credit.audit_state[o][c] != AUDIT_IDLE
                             && g_credit.state_d[o][c] == AUDIT_IDLE)
                         || (phase == PH_ADD && g_credit.audit_state[o][c] == AUDIT_IDLE
                             && g_credit.sum_q[o][c] != '0);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cap_last  <= CREDIT_W'(128);
        cap_stale <= '0;
      end else begin
        cap_last <= global_cfg.credit_cap;
        if (cap_lowering) cap_stale <= '1;
        else cap_stale <= cap_stale & ~rewritten;
      end
    end

    always_comb begin
      for (int o = 0; o < P; o++) begin
        cancel_up[o] = 1'b0;
        for (int e = 0; e < E; e++) cancel_up[o] |= cancelled[e][o].valid && link[o].up;
        for (int c = 0; c < C; c++) begin
          over_cap[o][c] = !cap_lowering && !cap_stale[o][c]
                        && g_credit.credit_q[o][c] > global_cfg.credit_cap;
          consume_empty[o][c] = g_credit.consume[o][c] && g_credit.credit_q[o][c] == '0;
          audit_credit[o][c] = g_credit.audit_state[o][c] != AUDIT_IDLE
                            && g_credit.credit_q[o][c] != '0;
          timer_over[o][c] = g_credit.audit_timer[o][c] > TIMER_W'(MASK_SLOTS - 1);
        end
      end
      missed_none = 1'b1;
      event_any   = 1'b0;
      for (int i = 0; i < P; i++) event_any |= g_credit.event_next[i].valid;
      for (int i = 0; i < P; i++) missed_none &= !(res_evt[i].valid && res_evt[i].missed);
      for (int i = 0; i < P; i++) begin
        missed_cancelled[i] = res_evt[i].valid && res_evt[i].missed
                           && ((phase == PH_CANCEL_A && cancelled[0][i].valid)
                               || (phase == PH_CANCEL_B && g_credit.cancel_b[i].valid));
      end
      for (int e = 0; e < E; e++) begin
        engine_commits[e] = 1'b0;
        for (int o = 0; o < P; o++) engine_commits[e] |= commit_xbar[e][o].valid;
      end
    end

    a_strobes_follow_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_credit.at_cancel_a == (phase == PH_CANCEL_A) && g_credit.at_cancel_b == (phase == PH_CANCEL_B)
      && g_credit.at_commit_b == (phase == PH_COMMIT_B) && g_credit.word_slot == (phase == PH_WORD)
      && g_credit.add_slot == (phase == PH_ADD));

    a_cancel_in_last_phase :
    assert property (@(posedge clk) disable iff (!rst_n) (|cancelled) |-> phase == PH_CANCEL_A);

    a_cancel_link_down :
    assert property (@(posedge clk) disable iff (!rst_n) cancel_up == '0);

    a_no_return_in_phase_3 :
    assert property (@(posedge clk) disable iff (!rst_n) phase == PH_COMMIT_A |-> !event_any);

    a_missed_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      phase inside {PH_CANCEL_A, PH_COMMIT_A} |-> missed_none);

    a_missed_not_cancelled :
    assert property (@(posedge clk) disable iff (!rst_n) missed_cancelled == '0);

    a_one_engine_commits :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_commits));

    a_credit_within_cap :
    assert property (@(posedge clk) disable iff (!rst_n) over_cap == '0);

    a_commit_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) consume_empty == '0);

    a_no_credit_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) credit_err == '0);

    a_audit_holds_zero :
    assert property (@(posedge clk) disable iff (!rst_n) audit_credit == '0);

    a_audit_timer_range :
    assert property (@(posedge clk) disable iff (!rst_n) timer_over == '0);

    a_sweep_rows_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
      sweep.row[PHASE_W-1:0] + PHASE_W'(3) == phase);

    a_sweep_found_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      sweep.found != '0 |-> {1'b0, sweep.row[ROW_W-1:1]} < (PORT_W + 1)'(P));

    a_sweep_start_at_add :
    assert property (@(posedge clk) disable iff (!rst_n) g_credit.sweep_hit != '0 |-> phase == PH_ADD);
  end
`endif

endmodule
