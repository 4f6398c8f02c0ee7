// =============================================================================
// lps_itm_fetch.sv : pending grants, cell reads and the head cache
// =============================================================================

module lps_itm_fetch
  import lps_pkg::PHASE_W;
  import lps_pkg::VOQ_W;
  import lps_pkg::COUNT_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants
) (
    input logic               clk,
    input logic               rst_n,
    input logic [PHASE_W-1:0] phase,

    input  lps_itm_grant_t   [      G-1:0] recv_grant,
    input  lps_itm_grant_t   [      G-1:0] proc_grant,
    input  lps_itm_grant_t   [        1:0] announce,
    input  lps_itm_voq_req_t               snap_req,
    output logic             [COUNT_W-1:0] snap_count,

    output lps_itm_voq_req_t floc_req,
    input  logic             floc_ready,
    input  lps_itm_floc_t    floc_rsp,

    output logic             rd_valid,
    input  logic             rd_ready,
    output lps_itm_rd_req_t  rd_req,
    input  lps_itm_rd_cell_t rd_cell,

    output lps_itm_depart_t [G-1:0] depart,

    input  logic              hc_rd_valid,
    input  logic [ TAG_W-1:0] hc_rd_tag,
    output logic [CELL_W-1:0] hc_rd_data,
    input  logic              hc_free_valid,
    input  logic [ TAG_W-1:0] hc_free_tag,

    input  logic [  VOQ_W-1:0] occ_voq,
    output logic [CELLS_W-1:0] occupancy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned V = CFG.outputs * CFG.classes;
  localparam int unsigned VOQ_INDEX_W = $clog2(V);
  localparam int unsigned H = CFG.head_cells;
  localparam int unsigned ENTRY_W = $clog2(H);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  if (G < 1 || G > 2) begin : g_bad_grants
    $error("lps_itm_fetch: one or two grants per word");
  end

  if (ENTRY_W > TAG_W) begin : g_bad_entries
    $error("lps_itm_fetch: head cache too large for the tag");
  end

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [VOQ_INDEX_W-1:0] voq_index_t;

  // ===========================================================================
  // Per-VOQ counts
  // ===========================================================================

  lps_itm_depart_t  [G-1:0] depart_q;
  lps_itm_voq_req_t         pick_q;
  lps_itm_voq_req_t         fetch;
  logic             [V-1:0] want;
  logic                     fetch_first;
  logic             [G-1:0] grant_occupied;
  logic             [G-1:0] grant_occupied_two;
  logic             [G-1:0] grant_fetched;
  logic             [G-1:0] grant_fetched_two;

  lps_itm_fetch_counts #(
      .CFG(CFG)
  ) u_counts (
      .clk               (clk),
      .rst_n             (rst_n),
      .phase             (phase),
      .recv_grant        (recv_grant),
      .proc_grant        (proc_grant),
      .announce          (announce),
      .depart            (depart_q),
      .fetch             (fetch),
      .want              (want),
      .fetch_first       (fetch_first),
      .grant_occupied    (grant_occupied),
      .grant_occupied_two(grant_occupied_two),
      .grant_fetched     (grant_fetched),
      .grant_fetched_two (grant_fetched_two),
      .snap_req          (snap_req),
      .snap_count        (snap_count),
      .occ_voq           (occ_voq),
      .occupancy         (occupancy)
  );

  // ===========================================================================
  // Read issue
  // ===========================================================================

  // The candidate vector is registered and so lags the counts by a cycle. The
  // VOQ on offer is masked, and so is the VOQ read in the last cycle, until
  // its fetched count shows the read. No pick is made in phases 3 and 4,
  // because the pending counts drop at the end of phase 3, and because a list
  // append must not meet the head updates of phase 5.
  logic       [V-1:0] pick_hot_q;
  logic       [V-1:0] pick_last_hot_q;
  logic       [V-1:0] rr_mask_q;
  logic       [V-1:0] pick_request;
  logic       [V-1:0] pick_grant;
  voq_index_t         pick_index;
  logic               pick_valid;
  logic               pick_allowed;

  logic       [H-1:0] free_q;
  logic       [H-1:0] alloc_hot;
  entry_t             alloc_entry;
  logic               free_any;
  logic               queue_room;
  logic               fire;

  assign pick_allowed = phase != PH_DEPART_A && phase != PH_DEPART_B;
  assign pick_request = pick_allowed ? want & ~pick_hot_q & ~pick_last_hot_q : '0;

  lps_rr_arb #(
      .N(V)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (pick_request),
      .start_mask(rr_mask_q),
      .grant     (pick_grant),
      .index     (pick_index),
      .valid     (pick_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q          <= '0;
      pick_hot_q      <= '0;
      pick_last_hot_q <= '0;
      rr_mask_q       <= '1;
    end else begin
      pick_q.valid    <= pick_valid;
      pick_q.voq      <= VOQ_W'(pick_index);
      pick_hot_q      <= pick_grant;
      pick_last_hot_q <= fire ? pick_hot_q : '0;
      if (fire) rr_mask_q <= ~V'(0) << (32'(pick_q.voq) + 1);
    end
  end

  lps_rr_arb #(
      .N(H)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (free_q),
      .start_mask('1),
      .grant     (alloc_hot),
      .index     (alloc_entry),
      .valid     (free_any)
  );

  assign fire           = pick_q.valid && floc_ready && queue_room && free_any;
  assign fetch.valid    = fire;
  assign fetch.voq      = pick_q.voq;
  assign floc_req.valid = fire;
  assign floc_req.voq   = pick_q.voq;

  // ===========================================================================
  // Location queue
  // ===========================================================================

  typedef struct packed {
    entry_t           entry;
    logic [VOQ_W-1:0] voq;
    lps_itm_loc_t     loc;
  } queue_slot_t;

  queue_slot_t [QUEUE_DEPTH-1:0] queue_q;
  logic        [      QUEUE_W:0] push_q;
  logic        [      QUEUE_W:0] fill_q;
  logic        [      QUEUE_W:0] pop_q;
  logic        [    QUEUE_W-1:0] fill_slot;
  logic        [    QUEUE_W-1:0] pop_slot;

  assign queue_room = push_q - pop_q != (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign fill_slot  = fill_q[QUEUE_W-1:0];
  assign pop_slot   = pop_q[QUEUE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      push_q  <= '0;
      fill_q  <= '0;
      pop_q   <= '0;
    end else begin
      // entry and VOQ at the request, location at the answer
      if (fire) begin
        queue_q[push_q[QUEUE_W-1:0]].entry <= alloc_entry;
        queue_q[push_q[QUEUE_W-1:0]].voq   <= pick_q.voq;
        push_q                             <= push_q + 1'b1;
      end
      if (floc_rsp.valid) begin
        queue_q[fill_slot].loc <= floc_rsp.loc;
        fill_q                 <= fill_q + 1'b1;
      end
      if (rd_valid && rd_ready) pop_q <= pop_q + 1'b1;
    end
  end

  assign rd_valid   = pop_q != fill_q;
  assign rd_req.loc = queue_q[pop_slot].loc;
  assign rd_req.tag = TAG_W'(queue_q[pop_slot].entry);

  // ===========================================================================
  // Head cache entries
  // ===========================================================================

  entry_t               cell_entry;
  entry_t               free_entry;
  logic         [H-1:0] cell_hot;
  logic         [H-1:0] landed_q;
  logic         [H-1:0] error_q;
  lps_itm_loc_t [H-1:0] loc_q;

  assign cell_entry = entry_t'(rd_cell.tag);
  assign free_entry = entry_t'(hc_free_tag);
  assign cell_hot   = rd_cell.valid ? H'(1) << cell_entry : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q   <= '1;
      landed_q <= '0;
      error_q  <= '0;
      loc_q    <= '0;
    end else begin
      free_q   <= (free_q & ~(fire ? alloc_hot : '0)) | (hc_free_valid ? H'(1) << free_entry : '0);
      landed_q <= (landed_q & ~(fire ? alloc_hot : '0)) | cell_hot;
      error_q  <= (error_q & ~cell_hot) | (rd_cell.err ? cell_hot : '0);
      if (floc_rsp.valid) loc_q[queue_q[fill_slot].entry] <= floc_rsp.loc;
    end
  end

  // ===========================================================================
  // Fetch order lists
  // ===========================================================================

  // The fetched count of a VOQ is the length of its list. A departed entry
  // leaves the list in phase 5 and stays allocated until lps_itm_tx frees it.
  entry_t     [V-1:0] head_q;
  entry_t     [V-1:0] tail_q;
  entry_t     [H-1:0] next_q;
  voq_index_t         fire_voq;

  assign fire_voq = voq_index_t'(pick_q.voq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      next_q <= '0;
    end else begin
      // append
      if (fire) begin
        if (fetch_first) head_q[fire_voq] <= alloc_entry;
        else next_q[tail_q[fire_voq]] <= alloc_entry;
        tail_q[fire_voq] <= alloc_entry;
      end

      // pop departed heads, grant B last
      if (phase == PH_ANNOUNCE) begin
        for (int g = 0; g < G; g++) begin
          if (depart_q[g].outcome == DEPART_LANDED) begin
            head_q[voq_index_t'(depart_q[g].voq)] <= next_q[entry_t'(depart_q[g].tag)];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Departure lookups, phase 3
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    logic [VOQ_W-1:0] voq;
    logic             occupied;
    logic             occupied_two;
    logic             fetched;
    logic             fetched_two;
    entry_t           first;
    entry_t           second;
  } lookup_t;

  lookup_t [G-1:0] lookup;
  lookup_t [G-1:0] lookup_q;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      voq_index_t index;
      index                  = voq_index_t'(proc_grant[g].voq);
      lookup[g].valid        = proc_grant[g].valid;
      lookup[g].voq          = proc_grant[g].voq;
      lookup[g].occupied     = grant_occupied[g];
      lookup[g].occupied_two = grant_occupied_two[g];
      lookup[g].fetched      = grant_fetched[g];
      lookup[g].fetched_two  = grant_fetched_two[g];
      lookup[g].first        = head_q[index];
      lookup[g].second       = next_q[head_q[index]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_q <= '0;
    else if (phase == PH_DEPART_A) lookup_q <= lookup;
  end

  // ===========================================================================
  // Departure decisions, phase 4
  // ===========================================================================

  // Grant A is decided with the landed flags of phase 4, which hold every cell
  // that arrived up to phase 3. Grant B also takes a cell that arrives in
  // phase 4. When grant A took a cell of the same VOQ, grant B looks at the
  // second entry and at the counts one lower.
  function automatic lps_itm_depart_t decide(input lookup_t look, input logic took,
                                             input logic landed, input logic err,
                                             input lps_itm_loc_t loc);
    lps_itm_depart_t result;
    logic            occupied;
    logic            fetched;
    occupied = took ? look.occupied_two : look.occupied;
    fetched = took ? look.fetched_two : look.fetched;
    result.voq = look.voq;
    result.tag = TAG_W'(took ? look.second : look.first);
    result.err = err;
    result.loc = loc;
    result.outcome = !look.valid         ? DEPART_NONE    :
                     !occupied           ? DEPART_PHANTOM :
                     !fetched || !landed ? DEPART_LATE    : DEPART_LANDED;
    return result;
  endfunction

  lps_itm_depart_t [G-1:0] decision;
  entry_t                  entry_a;

  assign entry_a = lookup_q[0].first;
  assign decision[0] = decide(
      lookup_q[0], 1'b0, landed_q[entry_a], error_q[entry_a], loc_q[entry_a]
  );

  // Both entries of grant B are looked up while grant A is decided, and the
  // outcome of grant A only selects between them.
  if (G > 1) begin : g_grant_b
    entry_t first;
    entry_t second;
    logic   took;
    logic   bypass_first;
    logic   bypass_second;
    logic   landed;
    logic   err;

    assign first = lookup_q[1].first;
    assign second = lookup_q[1].second;
    assign bypass_first = rd_cell.valid && cell_entry == first;
    assign bypass_second = rd_cell.valid && cell_entry == second;
    assign took = decision[0].outcome == DEPART_LANDED && lookup_q[0].voq == lookup_q[1].voq;

    assign landed = took ? landed_q[second] || bypass_second : landed_q[first] || bypass_first;
    assign err    = took ? (bypass_second ? rd_cell.err : error_q[second]) :
                           (bypass_first ? rd_cell.err : error_q[first]);

    assign decision[1] = decide(
        lookup_q[1], took, landed, err, took ? loc_q[second] : loc_q[first]
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) depart_q <= '0;
    else if (phase == PH_DEPART_B) depart_q <= decision;
  end

  assign depart = depart_q;

  // ===========================================================================
  // Head cache RAM
  // ===========================================================================

  lps_itm_fetch_cache #(
      .CFG(CFG)
  ) u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(rd_cell.valid),
      .write_entry(cell_entry),
      .write_data (rd_cell.data),
      .read_valid (hc_rd_valid),
      .read_entry (entry_t'(hc_rd_tag)),
      .read_data  (hc_rd_data)
  );

  if (ENTRY_W < TAG_W) begin : g_tag_high
    logic unused_tag_high;
    assign unused_tag_high = ^{rd_cell.tag[TAG_W-1:ENTRY_W], hc_rd_tag[TAG_W-1:ENTRY_W],
                               hc_free_tag[TAG_W-1:ENTRY_W]};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned SERIAL_W = 32;
  localparam int unsigned LOC_WAIT_MAX = 4;

  logic [          H-1:0]               listed_q;
  logic [          H-1:0]               departed_q;
  logic [          V-1:0][SERIAL_W-1:0] fetch_serial_q;
  logic [          V-1:0][SERIAL_W-1:0] leave_serial_q;
  logic [          H-1:0][SERIAL_W-1:0] entry_serial_q;
  logic [          H-1:0][   VOQ_W-1:0] entry_voq_q;
  logic [          G-1:0]               order_ok;
  logic [QUEUE_DEPTH-1:0][SERIAL_W-1:0] queue_stamp_q;
  logic [   SERIAL_W-1:0]               cycle_q;

  // departure order and entry ownership, tracked apart from the lists
  always_comb begin
    for (int g = 0; g < G; g++) begin
      entry_t      entry;
      voq_index_t  index;
      int unsigned ahead;
      entry = entry_t'(depart_q[g].tag);
      index = voq_index_t'(depart_q[g].voq);
      ahead = 0;
      if (g > 0 && depart_q[0].outcome == DEPART_LANDED && depart_q[0].voq == depart_q[g].voq) begin
        ahead = 1;
      end
      order_ok[g] = depart_q[g].outcome != DEPART_LANDED;
      if (entry_voq_q[entry] == depart_q[g].voq &&
          entry_serial_q[entry] == leave_serial_q[index] + SERIAL_W'(ahead)) begin
        order_ok[g] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q       <= '0;
      departed_q     <= '0;
      fetch_serial_q <= '0;
      leave_serial_q <= '0;
      entry_serial_q <= '0;
      entry_voq_q    <= '0;
      queue_stamp_q  <= '0;
      cycle_q        <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (fire) begin
        fetch_serial_q[fire_voq]           <= fetch_serial_q[fire_voq] + 1'b1;
        entry_serial_q[alloc_entry]        <= fetch_serial_q[fire_voq];
        entry_voq_q[alloc_entry]           <= pick_q.voq;
        listed_q[alloc_entry]              <= 1'b1;
        queue_stamp_q[push_q[QUEUE_W-1:0]] <= cycle_q;
      end
      if (phase == PH_ANNOUNCE) begin
        for (int g = 0; g < G; g++) begin
          if (depart_q[g].outcome == DEPART_LANDED) begin
            leave_serial_q[voq_index_t'(depart_q[g].voq)] <=
                entry_serial_q[entry_t'(depart_q[g].tag)] + 1'b1;
            listed_q[entry_t'(depart_q[g].tag)] <= 1'b0;
            departed_q[entry_t'(depart_q[g].tag)] <= 1'b1;
          end
        end
      end
      if (hc_free_valid) departed_q[free_entry] <= 1'b0;
    end
  end

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_fire_not_on_leave :
  assert property (fire |-> phase != PH_ANNOUNCE);

  a_fire_takes_free_entry :
  assert property (fire |-> free_q[alloc_entry]);

  a_entries_accounted :
  assert property (32'($countones(
      free_q
  )) + 32'($countones(
      departed_q
  )) + 32'($countones(
      listed_q
  )) == H);

  a_lists_counted :
  assert property (32'($countones(listed_q)) == u_counts.fetched_total);

  a_depart_order :
  assert property (phase == PH_ANNOUNCE |-> order_ok == '1);

  a_depart_stable :
  assert property (phase == PH_ANNOUNCE || phase == PH_EGRESS |=> $stable(depart_q));

  a_loc_expected :
  assert property (floc_rsp.valid |-> fill_q != push_q && floc_rsp.voq == queue_q[fill_slot].voq);

  a_loc_in_time :
  assert property (fill_q != push_q |->
                   cycle_q - queue_stamp_q[fill_slot] <= SERIAL_W'(LOC_WAIT_MAX));

  a_cell_expected :
  assert property (rd_cell.valid |->
                   32'(rd_cell.tag) < H && !free_q[cell_entry] && !landed_q[cell_entry]);

  a_read_landed :
  assert property (hc_rd_valid |->
                   32'(hc_rd_tag) < H && !free_q[entry_t'(hc_rd_tag)] &&
                   landed_q[entry_t'(hc_rd_tag)]);

  a_free_departed :
  assert property (hc_free_valid |->
                   32'(hc_free_tag) < H && !free_q[free_entry] && departed_q[free_entry]);

  a_free_not_read :
  assert property (hc_free_valid && fire |-> free_entry != alloc_entry);
`endif

endmodule
