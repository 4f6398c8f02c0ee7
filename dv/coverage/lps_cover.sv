// =============================================================================
// lps_cover.sv : cover points of the test plan
// =============================================================================

module lps_cover
  import lps_pkg::*;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ64,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned E = CFG.engines
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     presetn,
    input logic             [      P-1:0]                           rx_valid,
    input logic             [      P-1:0][WORD_W-1:0]               rx_word,
    input logic             [      P-1:0]                           tx_valid,
    input logic             [      P-1:0][WORD_W-1:0]               tx_word,
    input logic                                                     irq,
    input logic             [PHASE_W-1:0]                           phase,
    input lps_link_t        [      P-1:0]                           link,
    input lps_port_events_t [      P-1:0]                           events,
    input lps_port_cfg_t    [      P-1:0]                           port_cfg,
    input lps_rx_ops_t      [      P-1:0]                           rx_ops,
    input logic             [      P-1:0]                           queue_full,
    input lps_res_evt_t     [      P-1:0]                           res_evt,
    input logic             [      P-1:0][     P-1:0][       C-1:0] nonempty,
    input logic             [      E-1:0][     P-1:0][       C-1:0] credit_ok,
    input logic             [      P-1:0][     C-1:0][CREDIT_W-1:0] credit,
    input logic             [      P-1:0][       3:0]               audit,
    input lps_grant_t       [      E-1:0][     P-1:0]               accept,
    input lps_grant_t       [      E-1:0][     P-1:0]               commit,
    input logic             [      E-1:0]                           commit_strobe,
    input lps_grant_t       [      E-1:0][     P-1:0]               cancelled,
    input logic                                                     rtt_pending,
    input lps_img_rd_rsp_t                                          img_rd_rsp
);

  import "DPI-C" context function void lps_cover_mark();
  import "DPI-C" context function void lps_cover_write();

  // first clock edge in reset, once per run
  bit marked = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && !marked) begin
      lps_cover_mark();
      marked <= 1'b1;
    end
  end

  final lps_cover_write();

  // ===========================================================================
  // Words seen at the ports
  // ===========================================================================

  logic              [P-1:0] word_valid;
  lps_ingress_word_t [P-1:0] word;
  lps_grant_word_t   [P-1:0] grant_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= '0;
      word       <= '0;
    end else if (phase == PH_RX_SAMPLE) begin
      word_valid <= rx_valid;
      word       <= rx_word;
    end
  end

  assign grant_word = tx_word;

  // ===========================================================================
  // Port history
  // ===========================================================================

  logic [P-1:0]      up_before;
  logic [P-1:0]      flapped;
  logic [P-1:0]      suspect_before;
  logic [P-1:0]      marker_out;
  logic [P-1:0][3:0] audit_before;
  logic              pending_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_before      <= '0;
      flapped        <= '0;
      suspect_before <= '0;
      marker_out     <= '0;
      audit_before   <= '0;
      pending_before <= 1'b0;
    end else begin
      for (int p = 0; p < P; p++) begin
        up_before[p]      <= link[p].up;
        suspect_before[p] <= link[p].suspect;
        if (link[p].went_down) flapped[p] <= 1'b1;
        if (link[p].state != LINK_MARKER) marker_out[p] <= 1'b0;
        else if (tx_valid[p] && grant_word[p].marker) marker_out[p] <= 1'b1;
      end
      audit_before   <= audit;
      pending_before <= rtt_pending;
    end
  end

  // ===========================================================================
  // Port conditions
  // ===========================================================================

  logic any_dropped_only_arrival;
  logic any_flap_restart;
  logic any_marker_resend;
  logic any_delay_zero;
  logic any_delay_max;
  logic any_missed;
  logic any_ambiguous;
  logic any_catch_up;
  logic any_queue_full;
  logic any_forced_by_age;
  logic any_forced_by_control;
  logic any_down_by_errors;
  logic any_rtt_error;
  logic any_suspect_cleared;
  logic any_cancelled;
  logic any_audit_start;
  logic any_audit_end;
  logic any_xoff_pending;
  logic any_two_arrivals;
  logic any_grants_a_and_b;
  logic any_link_up;

  always_comb begin
    lps_arrival_t arrival;
    logic         dropped;

    any_dropped_only_arrival = 1'b0;
    any_flap_restart         = 1'b0;
    any_marker_resend        = 1'b0;
    any_delay_zero           = 1'b0;
    any_delay_max            = 1'b0;
    any_missed               = 1'b0;
    any_ambiguous            = 1'b0;
    any_catch_up             = 1'b0;
    any_queue_full           = |queue_full;
    any_forced_by_age        = 1'b0;
    any_forced_by_control    = 1'b0;
    any_down_by_errors       = 1'b0;
    any_rtt_error            = 1'b0;
    any_suspect_cleared      = 1'b0;
    any_cancelled            = 1'b0;
    any_audit_start          = 1'b0;
    any_audit_end            = 1'b0;
    any_xoff_pending         = 1'b0;
    any_two_arrivals         = 1'b0;
    any_grants_a_and_b       = 1'b0;
    any_link_up              = 1'b0;

    for (int p = 0; p < P; p++) begin
      // dropped word whose arrival was the only cell the image knew of
      arrival = word[p].arr0;
      dropped = events[p].crc_err || events[p].range_err || events[p].seq_err;
      if (dropped && word_valid[p] && word[p].arr_count inside {2'd1, 2'd2} &&
          32'(arrival.out_port) < P && 32'(arrival.tclass) < C &&
          !nonempty[p][arrival.out_port][arrival.tclass])
        any_dropped_only_arrival = 1'b1;

      if (link[p].up && !up_before[p] && flapped[p]) any_flap_restart = 1'b1;
      if (marker_out[p] && tx_valid[p] && grant_word[p].marker) any_marker_resend = 1'b1;

      if (link[p].up && link[p].delay == DELAY_W'(0)) any_delay_zero = 1'b1;
      if (link[p].up && link[p].delay == DELAY_W'(63)) any_delay_max = 1'b1;

      if (res_evt[p].valid && res_evt[p].missed) any_missed = 1'b1;
      if (res_evt[p].valid && res_evt[p].ambiguous) any_ambiguous = 1'b1;
      if (rx_ops[p].valid && rx_ops[p].res_valid &&
          SEQ_W'(rx_ops[p].seq - rx_ops[p].res_first) >= SEQ_W'(2))
        any_catch_up = 1'b1;

      if (events[p].forced_down && !port_cfg[p].force_down) any_forced_by_age = 1'b1;
      if (events[p].forced_down && port_cfg[p].force_down) any_forced_by_control = 1'b1;
      if (events[p].link_down && !events[p].forced_down && !rtt_pending) any_down_by_errors = 1'b1;
      if (events[p].rtt_err) any_rtt_error = 1'b1;
      if (!link[p].suspect && suspect_before[p] && link[p].up) any_suspect_cleared = 1'b1;

      for (int e = 0; e < E; e++) if (cancelled[e][p].valid) any_cancelled = 1'b1;

      if ((audit[p] & ~audit_before[p]) != '0) any_audit_start = 1'b1;
      if ((~audit[p] & audit_before[p]) != '0 && link[p].up) any_audit_end = 1'b1;

      if (link[p].xoff)
        for (int i = 0; i < P; i++) if (nonempty[i][p] != '0) any_xoff_pending = 1'b1;

      if (rx_ops[p].valid && rx_ops[p].arr_count == 2'd2 && rx_ops[p].arr0 == rx_ops[p].arr1)
        any_two_arrivals = 1'b1;
      if (tx_valid[p] && grant_word[p].grant_a.valid && grant_word[p].grant_b.valid)
        any_grants_a_and_b = 1'b1;
      if (link[p].up) any_link_up = 1'b1;
    end
  end

  // ===========================================================================
  // Output and engine conditions
  // ===========================================================================

  logic all_class0_blocked;
  logic drop_on_image;
  logic drop_on_credit;

  always_comb begin
    logic everyone;
    logic [PORT_W-1:0] out_port;
    logic [CLASS_W-1:0] tclass;

    all_class0_blocked = 1'b0;
    for (int o = 0; o < P; o++) begin
      everyone = 1'b1;
      for (int i = 0; i < P; i++) if (!nonempty[i][o][0]) everyone = 1'b0;
      if (everyone && (E > 1 ? credit[o][0] == '0 : link[o].xoff)) all_class0_blocked = 1'b1;
    end

    drop_on_image  = 1'b0;
    drop_on_credit = 1'b0;
    for (int e = 0; e < E; e++) begin
      for (int i = 0; i < P; i++) begin
        out_port = accept[e][i].out_port;
        tclass   = accept[e][i].tclass;
        if (commit_strobe[e] && accept[e][i].valid && 32'(out_port) < P) begin
          if (!nonempty[i][out_port][tclass]) drop_on_image = 1'b1;
          else if (!credit_ok[e][out_port][tclass]) drop_on_credit = 1'b1;
        end
      end
    end
  end

  // link down of phase 2 against the engine A commit of phase 3
  logic [P-1:0] down_before;
  logic         commit_at_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) down_before <= '0;
    else for (int p = 0; p < P; p++) down_before[p] <= link[p].went_down;
  end

  always_comb begin
    commit_at_down = 1'b0;
    for (int p = 0; p < P; p++)
    if (commit_strobe[0] && commit[0][p].valid && down_before[p]) commit_at_down = 1'b1;
  end

  // engine A commit of the slot, compared with engine B's commit four cycles on
  lps_grant_t [P-1:0] commit_a;
  logic               same_voq_both_engines;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_a <= '0;
    else if (commit_strobe[0]) commit_a <= commit[0];
  end

  always_comb begin
    same_voq_both_engines = 1'b0;
    if (E > 1 && commit_strobe[E-1])
      for (int i = 0; i < P; i++)
      if (commit[E-1][i].valid && commit_a[i] == commit[E-1][i]) same_voq_both_engines = 1'b1;
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  // corner cases of the requirements
  c_dropped_only_arrival :
  cover property (any_dropped_only_arrival);
  c_link_flap_restart :
  cover property (any_flap_restart);
  c_delays_0_and_63 :
  cover property (any_delay_zero && any_delay_max);

  // link and ring
  c_marker_resent :
  cover property (any_marker_resend);
  c_rtt_error :
  cover property (any_rtt_error);
  c_down_by_errors :
  cover property (any_down_by_errors);
  c_forced_down_by_age :
  cover property (any_forced_by_age);
  c_forced_down_by_control :
  cover property (any_forced_by_control);
  c_suspect_cleared :
  cover property (any_suspect_cleared);
  c_resolved_missed :
  cover property (any_missed);
  c_resolved_ambiguous :
  cover property (any_ambiguous);
  c_catch_up_three_positions :
  cover property (any_catch_up);
  c_queue_full :
  cover property (any_queue_full);
  c_record_cancelled :
  cover property (any_cancelled);

  // alignment
  c_r_change_pending :
  cover property (rtt_pending && !pending_before);
  c_r_change_applied :
  cover property (!rtt_pending && pending_before);

  // matching
  c_drop_on_image :
  cover property (drop_on_image);
  c_commit_at_link_down :
  cover property (commit_at_down);
  c_two_arrivals_one_voq :
  cover property (any_two_arrivals);

  if (E > 1) begin : g_credits
    c_all_class0_zero_credit :
    cover property (all_class0_blocked);
    c_grants_a_and_b :
    cover property (any_grants_a_and_b);
    c_drop_on_credit :
    cover property (drop_on_credit);
    c_same_voq_both_engines :
    cover property (same_voq_both_engines);
    c_audit_start :
    cover property (any_audit_start);
    c_audit_end :
    cover property (any_audit_end);
  end else begin : g_xoff
    c_all_class0_xoff :
    cover property (all_class0_blocked);
    c_xoff_with_requests :
    cover property (any_xoff_pending);
  end

  // registers, APB accesses and resets
  c_image_read :
  cover property (img_rd_rsp.valid);
  c_irq :
  cover property (irq);

  c_apb_reset_in_traffic :
  cover property (!presetn && any_link_up);

endmodule

// =============================================================================
// Link receiver points
// =============================================================================

module lps_cover_link
  import lps_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            check_phase,
    input lps_link_state_e state,
    input logic            held,
    input logic            force_down,
    input logic            word_clean,
    input logic            train_restart,
    input logic            up_good,
    input logic            queue_full,
    input logic            checked
);

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  c_train_restart :
  cover property (check_phase && state == LINK_TRAIN && !held && word_clean && train_restart);

  c_force_down_in_bring_up :
  cover property (check_phase && state inside {LINK_TRAIN, LINK_MARKER} && force_down);

  c_word_dropped_on_full_queue :
  cover property (check_phase && checked && up_good && queue_full);

endmodule

// =============================================================================
// Image bank points
// =============================================================================

module lps_cover_bank
  import lps_pkg::*;
  import lps_voq_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         modify_valid,
    input lps_bank_op_e                 modify_op,
    input logic           [COUNT_W-1:0] modify_snap,
    input lps_voq_entry_t               entry_committed,
    input lps_voq_entry_t               entry_next
);

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  c_snapshot_in_flight :
  cover property (modify_valid && modify_op == BANK_SNAPSHOT && entry_committed.inflight != '0);

  c_snapshot_saturated :
  cover property (modify_valid && modify_op == BANK_SNAPSHOT && modify_snap == COUNT_W'(COUNT_MAX));

  c_image_saturated :
  cover property (modify_valid && modify_op == BANK_ARRIVAL && entry_next.image == COUNT_W'(COUNT_MAX));

endmodule

// =============================================================================
// Matching engine points
// =============================================================================

module lps_cover_match
  import lps_pkg::*;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ64,
    localparam int unsigned P = CFG.ports
) (
    input logic               clk,
    input logic               rst_n,
    input logic               diagonal,
    input logic               commit_strobe,
    input lps_grant_t [P-1:0] commit
);

  logic committed;

  always_comb begin
    committed = 1'b0;
    for (int i = 0; i < P; i++) if (commit[i].valid) committed = 1'b1;
  end

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  c_diagonal_commit :
  cover property (diagonal && commit_strobe && committed);

endmodule

// =============================================================================
// Core reset points
// =============================================================================

module lps_cover_reset (
    input logic clk,
    input logic rst_n,
    input logic copy_rst_n
);

  // Set by an edge that samples rst_n low, so that a copy held low without
  // such an edge shows a pulse that only the asynchronous clear has seen.
  logic low_at_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) low_at_edge <= 1'b1;
    else if (copy_rst_n) low_at_edge <= 1'b0;
  end

  default clocking cb @(posedge clk);
  endclocking

  c_reset_pulse_between_edges :
  cover property (rst_n && !copy_rst_n && !low_at_edge);

endmodule

// =============================================================================
// Bindings
// =============================================================================

bind lps_top lps_cover #(
    .CFG(CFG)
) u_cover (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .presetn      (presetn),
    .rx_valid     (rx_valid),
    .rx_word      (rx_word),
    .tx_valid     (tx_valid),
    .tx_word      (tx_word),
    .irq          (irq),
    .phase        (phase),
    .link         (link),
    .events       (port_events),
    .port_cfg     (port_cfg),
    .rx_ops       (rx_ops),
    .queue_full   (queue_full),
    .res_evt      (res_evt),
    .nonempty     (nonempty),
    .credit_ok    (credit_ok),
    .credit       (credit),
    .audit        (audit),
    .accept       (accept),
    .commit       (commit),
    .commit_strobe(commit_strobe),
    .cancelled    (cancelled),
    .rtt_pending  (rtt_pending),
    .img_rd_rsp   (img_rd_rsp)
);

bind lps_link_rx lps_cover_link u_cover_link (
    .clk          (clk),
    .rst_n        (rst_n),
    .check_phase  (phase == 3'd1),
    .state        (state),
    .held         (held),
    .force_down   (port_cfg.force_down),
    .word_clean   (word_clean),
    .train_restart(train_count != '0 && train_run == 9'd1),
    .up_good      (up_good),
    .queue_full   (queue_full),
    .checked      (checked)
);

bind lps_voq_bank lps_cover_bank u_cover_bank (
    .clk            (clk),
    .rst_n          (rst_n),
    .modify_valid   (modify_valid),
    .modify_op      (modify_op),
    .modify_snap    (modify_snap),
    .entry_committed(entry_committed),
    .entry_next     (entry_next)
);

bind lps_match lps_cover_match #(
    .CFG(CFG)
) u_cover_match (
    .clk          (clk),
    .rst_n        (rst_n),
    .diagonal     (diagonal),
    .commit_strobe(commit_strobe),
    .commit       (commit)
);

bind lps_reset lps_cover_reset u_cover_reset (
    .clk       (clk),
    .rst_n     (rst_n),
    .copy_rst_n(copy_rst_n[0])
);
