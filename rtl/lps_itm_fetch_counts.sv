// =============================================================================
// lps_itm_fetch_counts.sv : per-VOQ pending, announced and fetched counts
// =============================================================================

module lps_itm_fetch_counts
  import lps_pkg::PHASE_W;
  import lps_pkg::VOQ_W;
  import lps_pkg::COUNT_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants,
    localparam int unsigned  V   = CFG.outputs * CFG.classes
) (
    input logic               clk,
    input logic               rst_n,
    input logic [PHASE_W-1:0] phase,

    input lps_itm_grant_t   [G-1:0] recv_grant,
    input lps_itm_grant_t   [G-1:0] proc_grant,
    input lps_itm_grant_t   [  1:0] announce,
    input lps_itm_depart_t  [G-1:0] depart,
    input lps_itm_voq_req_t         fetch,

    output logic [V-1:0] want,
    output logic         fetch_first,

    output logic [G-1:0] grant_occupied,
    output logic [G-1:0] grant_occupied_two,
    output logic [G-1:0] grant_fetched,
    output logic [G-1:0] grant_fetched_two,

    input  lps_itm_voq_req_t               snap_req,
    output logic             [COUNT_W-1:0] snap_count,
    input  logic             [  VOQ_W-1:0] occ_voq,
    output logic             [CELLS_W-1:0] occupancy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned VOQ_INDEX_W = $clog2(V);
  localparam int unsigned FETCHED_W = $clog2(CFG.head_cells + 1);
  localparam int unsigned PENDING_W = 8;

  if (FETCHED_W > PENDING_W) begin : g_bad_entries
    $error("lps_itm_fetch_counts: head cache too large for the pending count");
  end

  typedef logic [VOQ_INDEX_W-1:0] voq_index_t;

  function automatic logic [V-1:0] voq_hot(input logic valid, input logic [VOQ_W-1:0] voq);
    return valid ? V'(1) << voq : '0;
  endfunction

  function automatic logic voq_known(input logic [VOQ_W-1:0] voq);
    return 32'(voq) < V;
  endfunction

  function automatic logic [1:0] voq_hits(input logic [1:0] hit);
    return {hit[1] & hit[0], hit[1] ^ hit[0]};
  endfunction

  function automatic logic may_fetch(input logic [FETCHED_W-1:0] fetched,
                                     input logic [PENDING_W-1:0] pending,
                                     input logic [CELLS_W-1:0] announced);
    return PENDING_W'(fetched) < pending && CELLS_W'(fetched) < announced;
  endfunction

  // ===========================================================================
  // Per-VOQ events
  // ===========================================================================

  // Receipt in phase 2, processing in phase 3, and the departures decided in
  // phases 3 and 4 are applied with the announces in phase 5.
  logic [  1:0][V-1:0] recv_hot;
  logic [  1:0][V-1:0] proc_hot;
  logic [  1:0][V-1:0] announce_hot;
  logic [  1:0][V-1:0] leave_hot;
  logic [V-1:0]        fetch_hot;
  logic [V-1:0][  1:0] recv_count;
  logic [V-1:0][  1:0] proc_count;
  logic [V-1:0][  1:0] announce_count;
  logic [V-1:0][  1:0] leave_count;

  always_comb begin
    recv_hot     = '0;
    proc_hot     = '0;
    announce_hot = '0;
    leave_hot    = '0;
    for (int g = 0; g < G; g++) begin
      recv_hot[g] = voq_hot(phase == PH_PENDING && recv_grant[g].valid, recv_grant[g].voq);
      proc_hot[g] = voq_hot(phase == PH_DEPART_A && proc_grant[g].valid, proc_grant[g].voq);
      leave_hot[g] =
          voq_hot(phase == PH_ANNOUNCE && depart[g].outcome == DEPART_LANDED, depart[g].voq);
    end
    for (int k = 0; k < 2; k++) begin
      announce_hot[k] = voq_hot(phase == PH_ANNOUNCE && announce[k].valid, announce[k].voq);
    end
    fetch_hot = voq_hot(fetch.valid, fetch.voq);
    for (int v = 0; v < V; v++) begin
      recv_count[v]     = voq_hits({recv_hot[1][v], recv_hot[0][v]});
      proc_count[v]     = voq_hits({proc_hot[1][v], proc_hot[0][v]});
      announce_count[v] = voq_hits({announce_hot[1][v], announce_hot[0][v]});
      leave_count[v]    = voq_hits({leave_hot[1][v], leave_hot[0][v]});
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic [V-1:0][PENDING_W-1:0] pending_q;
  logic [V-1:0][  CELLS_W-1:0] announced_q;
  logic [V-1:0][FETCHED_W-1:0] fetched_q;
  logic [V-1:0]                want_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= '0;
      announced_q <= '0;
      fetched_q   <= '0;
      want_q      <= '0;
    end else begin
      for (int v = 0; v < V; v++) begin
        pending_q[v]   <= pending_q[v] + PENDING_W'(recv_count[v]) - PENDING_W'(proc_count[v]);
        announced_q[v] <= announced_q[v] + CELLS_W'(announce_count[v]) - CELLS_W'(leave_count[v]);
        fetched_q[v]   <= fetched_q[v] + FETCHED_W'(fetch_hot[v]) - FETCHED_W'(leave_count[v]);
        want_q[v]      <= may_fetch(fetched_q[v], pending_q[v], announced_q[v]);
      end
    end
  end

  assign want        = want_q;
  assign fetch_first = fetched_q[voq_index_t'(fetch.voq)] == '0;

  // ===========================================================================
  // Grant lookups
  // ===========================================================================

  // phase 3 reads for the departure decisions
  always_comb begin
    for (int g = 0; g < G; g++) begin
      voq_index_t index;
      logic       known;
      index                 = voq_index_t'(proc_grant[g].voq);
      known                 = voq_known(proc_grant[g].voq);
      grant_occupied[g]     = known && announced_q[index] != '0;
      grant_occupied_two[g] = known && announced_q[index] > CELLS_W'(1);
      grant_fetched[g]      = known && fetched_q[index] != '0;
      grant_fetched_two[g]  = known && fetched_q[index] > FETCHED_W'(1);
    end
  end

  // ===========================================================================
  // Snapshot and occupancy
  // ===========================================================================

  // The departures of the slot reach the counts only at the end of phase 5
  // and are taken off the snapshot here.
  logic [        1:0] snap_leaving;
  logic [CELLS_W-1:0] snap_value;

  always_comb begin
    snap_leaving = '0;
    for (int g = 0; g < G; g++) begin
      if (depart[g].outcome == DEPART_LANDED && depart[g].voq == snap_req.voq) begin
        snap_leaving = snap_leaving + 1'b1;
      end
    end
  end

  assign snap_value = announced_q[voq_index_t'(snap_req.voq)] - CELLS_W'(snap_leaving);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_count <= '0;
    end else if (phase == PH_ANNOUNCE) begin
      if (!snap_req.valid || !voq_known(snap_req.voq)) snap_count <= '0;
      else if (snap_value > CELLS_W'(SNAP_MAX)) snap_count <= COUNT_W'(SNAP_MAX);
      else snap_count <= COUNT_W'(snap_value);
    end
  end

  assign occupancy = voq_known(occ_voq) ? announced_q[voq_index_t'(occ_voq)] : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic        [V-1:0] pending_low;
  logic        [V-1:0] pending_high;
  logic        [V-1:0] announced_low;
  logic        [V-1:0] fetched_low;
  logic        [V-1:0] fetch_over;
  int unsigned         fetched_total;

  always_comb begin
    fetched_total = 0;
    for (int v = 0; v < V; v++) begin
      pending_low[v] = PENDING_W'(proc_count[v]) > pending_q[v];
      pending_high[v] = pending_q[v] + PENDING_W'(recv_count[v]) < pending_q[v];
      announced_low[v] = CELLS_W'(leave_count[v]) > announced_q[v];
      fetched_low[v] = FETCHED_W'(leave_count[v]) > fetched_q[v];
      fetch_over[v] = fetch_hot[v] && !may_fetch(fetched_q[v], pending_q[v], announced_q[v]);
      fetched_total = fetched_total + 32'(fetched_q[v]);
    end
  end

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_pending_no_underflow :
  assert property (pending_low == '0);

  a_pending_no_overflow :
  assert property (pending_high == '0);

  a_announced_no_underflow :
  assert property (announced_low == '0);

  a_fetched_no_underflow :
  assert property (fetched_low == '0);

  a_fetch_within_counts :
  assert property (fetch_over == '0);

  a_fetch_known_voq :
  assert property (fetch.valid |-> voq_known(fetch.voq));
`endif

endmodule
