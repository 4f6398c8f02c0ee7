// =============================================================================
// lps_align.sv : grant delay lines and crossbar delay line
// =============================================================================

module lps_align
  import lps_pkg::*;
#(
    parameter  lps_cfg_t    CFG     = LPS_CFG_IQ64,
    parameter  type         grant_t = lps_grant_t,
    localparam int unsigned P       = CFG.ports,
    localparam int unsigned E       = CFG.engines
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic      [PHASE_W-1:0]        phase,
    // Only the row bits of the slot number and the up and delay fields of the
    // link view are used.
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [ SLOT_W-1:0]        slot,
    // verilator lint_on UNUSEDSIGNAL
    input  grant_t    [      E-1:0][P-1:0] commit,
    input  lps_xbar_t [      E-1:0][P-1:0] commit_xbar,
    input  logic      [      E-1:0]        commit_strobe,
    // verilator lint_off UNUSEDSIGNAL
    input  lps_link_t [      P-1:0]        link,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [  RTT_W-1:0]        rtt_cfg,
    output logic      [  RTT_W-1:0]        rtt_max,
    output logic                           rtt_pending,
    output grant_t    [      E-1:0][P-1:0] tx_rec,
    output grant_t    [      E-1:0][P-1:0] cancelled,
    output lps_xbar_t [      E-1:0][P-1:0] xbar_cfg
);

  localparam logic [PHASE_W-1:0] PH_LAST = PHASE_W'(SLOT_CYCLES - 1);

  localparam int unsigned GRANT_ROW_W = $clog2(CFG.grant_delay);
  localparam int unsigned XBAR_ROW_W = $clog2(CFG.xbar_rows);

  // no port up for the longest grant delay, L and the longest RTT
  localparam int unsigned QUIET_SLOTS = CFG.grant_delay + INTERNAL_LATENCY + CFG.max_rtt;
  localparam int unsigned QUIET_W = $clog2(QUIET_SLOTS + 1);

  // ===========================================================================
  // Link view
  // ===========================================================================

  logic [P-1:0]              link_up;
  logic [P-1:0][DELAY_W-1:0] link_delay;
  logic                      any_up;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      link_up[p]    = link[p].up;
      link_delay[p] = link[p].delay;
    end
  end

  assign any_up = |link_up;

  // ===========================================================================
  // Slots since reset
  // ===========================================================================

  // Saturates above the largest R. Compared with R or a delay, it tells
  // whether m(s-1-R) or m(s-1-d) was committed after reset.
  logic [RTT_W:0] elapsed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed <= '0;
    end else if (phase == PH_LAST && elapsed != '1) begin
      elapsed <= elapsed + 1'b1;
    end
  end

  // ===========================================================================
  // Alignment target
  // ===========================================================================

  logic [QUIET_W-1:0] quiet_slots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_slots <= '0;
      rtt_max     <= RTT_W'(CFG.max_rtt);
    end else if (phase == PH_LAST) begin
      if (any_up) begin
        quiet_slots <= '0;
      end else if (quiet_slots != QUIET_W'(QUIET_SLOTS)) begin
        quiet_slots <= quiet_slots + 1'b1;
      end

      if (!any_up && quiet_slots >= QUIET_W'(QUIET_SLOTS - 1)) rtt_max <= rtt_cfg;
    end
  end

  assign rtt_pending = (rtt_cfg != rtt_max);

  // ===========================================================================
  // Grant delay line
  // ===========================================================================

  lps_align_grant #(
      .CFG    (CFG),
      .grant_t(grant_t)
  ) u_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .slot      (slot[GRANT_ROW_W-1:0]),
      .elapsed   (elapsed),
      .commit    (commit),
      .link_up   (link_up),
      .link_delay(link_delay),
      .tx_rec    (tx_rec),
      .cancelled (cancelled)
  );

  // ===========================================================================
  // Crossbar delay lines
  // ===========================================================================

  logic xbar_row_valid;

  assign xbar_row_valid = (elapsed > (RTT_W + 1)'(rtt_max));

  for (genvar e = 0; e < E; e++) begin : g_xbar
    lps_align_xbar #(
        .CFG         (CFG),
        .COMMIT_PHASE((e == 0) ? PH_COMMIT_A : PH_COMMIT_B)
    ) u_xbar (
        .clk        (clk),
        .rst_n      (rst_n),
        .phase      (phase),
        .slot       (slot[XBAR_ROW_W-1:0]),
        .rtt_max    (rtt_max),
        .row_valid  (xbar_row_valid),
        .commit_xbar(commit_xbar[e]),
        .xbar_cfg   (xbar_cfg[e])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar e = 0; e < E; e++) begin : g_assert_engine
    localparam logic [PHASE_W-1:0] COMMIT_PHASE = (e == 0) ? PH_COMMIT_A : PH_COMMIT_B;

    logic [P-1:0] commit_any;
    logic [P-1:0] xbar_any;

    always_comb begin
      for (int p = 0; p < P; p++) begin
        commit_any[p] = commit[e][p].valid;
        xbar_any[p]   = commit_xbar[e][p].valid;
      end
    end

    a_strobe_in_commit_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_strobe[e] |-> phase == COMMIT_PHASE);

    a_commit_in_commit_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|commit_any || |xbar_any) |-> phase == COMMIT_PHASE);
  end

  a_rtt_change_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      rtt_max
  ) |-> $past(
      phase == PH_LAST && !any_up
  ));
`endif

endmodule
