// =============================================================================
// lps_itm_formal_depart.sv : fetch and departure order harness
// =============================================================================

module lps_itm_formal_depart
  import lps_pkg::VOQ_W;
  import lps_pkg::COUNT_W;
  import lps_itm_pkg::*;
#(
    parameter int unsigned GRANTS = 2,
    parameter int unsigned DELAY = 2,
    localparam lps_itm_cfg_t CFG = '{
        outputs: 2,
        classes: 2,
        grants: GRANTS,
        axi_data_w: 512,
        pages: 4,
        head_cells: 4,
        wbuf_cells: 2,
        record_depth: 4,
        delay_rows: 4,
        build_id: LPS_ITM_CFG_CIOQ2.build_id
    },
    localparam int unsigned V = CFG.outputs * CFG.classes,
    localparam int unsigned IDX_W = $clog2(V),
    localparam int unsigned H = CFG.head_cells,
    localparam int unsigned ENTRY_W = $clog2(H),
    localparam int unsigned G = CFG.grants
) (
    input logic clk,
    input logic rst_n,

    input logic [G-1:0]            grant,
    input logic [G-1:0][IDX_W-1:0] grant_pick,
    input logic [  1:0]            announce_cell,
    input logic [  1:0][IDX_W-1:0] announce_pick,
    input logic                    loc_ready,
    input logic                    read_ready,
    input logic                    land,
    input logic                    land_err
);

  localparam int unsigned SERIAL_W = CELL_IDX_W;
  localparam int unsigned READS_W = $clog2(H + 1);

  typedef logic [SERIAL_W-1:0] serial_t;

  // VOQ v's cell number k is placed at page v, index k mod 16.
  function automatic lps_itm_loc_t cell_loc(input logic [IDX_W-1:0] voq, input serial_t serial);
    lps_itm_loc_t loc;
    loc.page  = PAGE_W'(voq);
    loc.index = serial;
    return loc;
  endfunction

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end
`endif

  // ===========================================================================
  // Slot timer
  // ===========================================================================

  logic [2:0] phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  lps_itm_grant_t   [      G-1:0] recv_grant;
  lps_itm_grant_t   [      G-1:0] proc_grant;
  lps_itm_grant_t   [        1:0] announce;
  logic             [COUNT_W-1:0] snap_count;
  lps_itm_voq_req_t               floc_req;
  lps_itm_floc_t                  floc_rsp;
  logic                           rd_valid;
  lps_itm_rd_req_t                rd_req;
  lps_itm_rd_cell_t               rd_cell;
  lps_itm_depart_t  [      G-1:0] depart;
  logic                           hc_rd_valid;
  logic             [  TAG_W-1:0] hc_rd_tag;
  logic             [ CELL_W-1:0] hc_rd_data;
  logic                           hc_free_valid;
  logic             [  TAG_W-1:0] hc_free_tag;
  logic             [CELLS_W-1:0] occupancy;

  lps_itm_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .recv_grant   (recv_grant),
      .proc_grant   (proc_grant),
      .announce     (announce),
      .snap_req     ('0),
      .snap_count   (snap_count),
      .floc_req     (floc_req),
      .floc_ready   (loc_ready),
      .floc_rsp     (floc_rsp),
      .rd_valid     (rd_valid),
      .rd_ready     (read_ready),
      .rd_req       (rd_req),
      .rd_cell      (rd_cell),
      .depart       (depart),
      .hc_rd_valid  (hc_rd_valid),
      .hc_rd_tag    (hc_rd_tag),
      .hc_rd_data   (hc_rd_data),
      .hc_free_valid(hc_free_valid),
      .hc_free_tag  (hc_free_tag),
      .occ_voq      ('0),
      .occupancy    (occupancy)
  );

  logic unused_outputs;
  assign unused_outputs = ^{snap_count, occupancy, hc_rd_data[CELL_W-1:$bits(lps_itm_loc_t)]};

  // ===========================================================================
  // Control link
  // ===========================================================================

  // A grant word received in slot t is processed in slot t + DELAY - 1, which
  // is the grant delay D of the control link.
  lps_itm_grant_t [DELAY-1:0][G-1:0] received_q;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      recv_grant[g].valid = phase == PH_PENDING && grant[g];
      recv_grant[g].voq   = VOQ_W'(grant_pick[g]);
      proc_grant[g].valid = phase == PH_DEPART_A && received_q[DELAY-1][g].valid;
      proc_grant[g].voq   = received_q[DELAY-1][g].voq;
    end
    for (int k = 0; k < 2; k++) begin
      announce[k].valid = phase == PH_ANNOUNCE && announce_cell[k];
      announce[k].voq   = VOQ_W'(announce_pick[k]);
    end
  end

  // delay line, shifted in phase 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received_q <= '0;
    end else if (phase == PH_PENDING) begin
      received_q[0] <= recv_grant;
      for (int d = 1; d < DELAY; d++) received_q[d] <= received_q[d-1];
    end
  end

  // ===========================================================================
  // Queue manager
  // ===========================================================================

  // Fetch locations are answered in the next cycle, in the close order of
  // each VOQ, which the qm order proof establishes.
  serial_t [V-1:0] fetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched  <= '0;
      floc_rsp <= '0;
    end else begin
      floc_rsp.valid <= floc_req.valid;
      floc_rsp.voq   <= floc_req.voq;
      floc_rsp.loc   <= cell_loc(IDX_W'(floc_req.voq), fetched[IDX_W'(floc_req.voq)]);
      if (floc_req.valid) fetched[IDX_W'(floc_req.voq)] <= fetched[IDX_W'(floc_req.voq)] + 1'b1;
    end
  end

  // ===========================================================================
  // DRAM reads
  // ===========================================================================

  // Reads complete in order, at most one cell every other cycle.
  logic         [      H-1:0][ENTRY_W-1:0] read_tag;
  logic         [ENTRY_W-1:0]              read_rd;
  logic         [ENTRY_W-1:0]              read_wr;
  logic         [READS_W-1:0]              read_count;
  logic                                    read_go;
  logic                                    land_go;
  logic                                    land_last;
  lps_itm_loc_t [      H-1:0]              entry_loc;
  logic         [      H-1:0]              entry_landed;

  assign read_go = rd_valid && read_ready;
  assign land_go = land && read_count != '0 && !land_last;

  always_comb begin
    rd_cell       = '0;
    rd_cell.valid = land_go;
    rd_cell.tag   = TAG_W'(read_tag[read_rd]);
    rd_cell.err   = land_err;
    rd_cell.data  = CELL_W'(entry_loc[read_tag[read_rd]]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_rd    <= '0;
      read_wr    <= '0;
      read_count <= '0;
      land_last  <= 1'b0;
    end else begin
      read_wr    <= read_wr + ENTRY_W'(read_go);
      read_rd    <= read_rd + ENTRY_W'(land_go);
      read_count <= read_count + READS_W'(read_go) - READS_W'(land_go);
      land_last  <= land_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) read_tag[read_wr] <= ENTRY_W'(rd_req.tag);
  end

  // ===========================================================================
  // Cell port
  // ===========================================================================

  // Grant A's cell is read in phase 5 and freed in phase 6, grant B's cell is
  // read in phase 6 and freed in phase 7.
  always_comb begin
    hc_rd_valid   = 1'b0;
    hc_rd_tag     = '0;
    hc_free_valid = 1'b0;
    hc_free_tag   = '0;
    for (int g = 0; g < G; g++) begin
      if (phase == 3'(32'(PH_ANNOUNCE) + g) && depart[g].outcome == DEPART_LANDED) begin
        hc_rd_valid = 1'b1;
        hc_rd_tag   = depart[g].tag;
      end
      if (phase == 3'(32'(PH_ANNOUNCE) + g + 1) && depart[g].outcome == DEPART_LANDED) begin
        hc_free_valid = 1'b1;
        hc_free_tag   = depart[g].tag;
      end
    end
  end

  // ===========================================================================
  // Departure order
  // ===========================================================================

  serial_t [V-1:0] departed;
  logic    [G-1:0] landed_depart;
  logic    [G-1:0] depart_ok;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      landed_depart[g] = phase == PH_ANNOUNCE && depart[g].outcome == DEPART_LANDED;
    end
  end

  always_comb begin
    for (int g = 0; g < G; g++) begin
      logic    [IDX_W-1:0] voq;
      serial_t             serial;
      voq    = IDX_W'(depart[g].voq);
      serial = departed[voq];
      if (g > 0 && landed_depart[0] && depart[0].voq == depart[g].voq) serial = serial + 1'b1;
      depart_ok[g] = !landed_depart[g] ||
          (depart[g].loc == cell_loc(voq, serial) && entry_loc[ENTRY_W'(depart[g].tag)] ==
           cell_loc(voq, serial) && entry_landed[ENTRY_W'(depart[g].tag)]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      departed     <= '0;
      entry_landed <= '0;
      entry_loc    <= '0;
    end else begin
      for (int v = 0; v < V; v++) begin
        departed[v] <= departed[v] +
                       SERIAL_W'(landed_depart[0] && IDX_W'(depart[0].voq) == IDX_W'(v)) +
                       SERIAL_W'(G > 1 && landed_depart[G-1] &&
                                 IDX_W'(depart[G-1].voq) == IDX_W'(v));
      end
      if (read_go) begin
        entry_loc[ENTRY_W'(rd_req.tag)]    <= rd_req.loc;
        entry_landed[ENTRY_W'(rd_req.tag)] <= 1'b0;
      end
      if (land_go) entry_landed[read_tag[read_rd]] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) a_depart_order : assert (depart_ok == '1);
  end

  // Induction helpers. Each VOQ's list holds its fetched cells in order, the
  // location queue and the DRAM reads agree with the entries, and every
  // entry is free, listed, or departed and waiting for its free.
  localparam int unsigned QUEUE_DEPTH = 4;

  logic [H-1:0] listed;
  logic [H-1:0] queued;
  logic [H-1:0] reading;
  logic [H-1:0] leaving;
  logic         list_ok;
  logic         queue_ok;
  logic         entry_ok;

  always_comb begin
    logic        [ENTRY_W-1:0] entry;
    logic        [        2:0] count;
    int unsigned               total;
    listed  = '0;
    list_ok = 1'b1;
    total   = 0;
    for (int v = 0; v < V; v++) begin
      count = 3'(u_fetch.u_counts.fetched_q[v]);
      total = total + 32'(count);
      if (fetched[v] != departed[v] + SERIAL_W'(count)) list_ok = 1'b0;
      entry = u_fetch.head_q[v];
      for (int i = 0; i < H; i++) begin
        if (3'(i) < count) begin
          if (listed[entry]) list_ok = 1'b0;
          listed[entry] = 1'b1;
          if (floc_rsp.valid && u_fetch.queue_q[u_fetch.fill_slot].entry == entry) begin
            if (floc_rsp.loc != cell_loc(
                    IDX_W'(v), departed[v] + SERIAL_W'(i)
                ) || IDX_W'(floc_rsp.voq) != IDX_W'(v)) begin
              list_ok = 1'b0;
            end
          end else if (u_fetch.loc_q[entry] != cell_loc(
                  IDX_W'(v), departed[v] + SERIAL_W'(i)
              )) begin
            list_ok = 1'b0;
          end
          if (3'(i) == count - 1'b1 && u_fetch.tail_q[v] != entry) list_ok = 1'b0;
          entry = u_fetch.next_q[entry];
        end
      end
    end
    if (total > H) list_ok = 1'b0;
  end

  always_comb begin
    logic [1:0] slot;
    queued = '0;
    queue_ok = 3'(u_fetch.push_q - u_fetch.fill_q) == 3'(floc_rsp.valid) &&
               3'(u_fetch.fill_q - u_fetch.pop_q) <= 3'(QUEUE_DEPTH) &&
               (!floc_rsp.valid ||
                u_fetch.queue_q[u_fetch.fill_slot].voq == floc_rsp.voq);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      slot = 2'(u_fetch.pop_q) + 2'(i);
      if (3'(i) < 3'(u_fetch.push_q - u_fetch.pop_q)) begin
        if (queued[u_fetch.queue_q[slot].entry]) queue_ok = 1'b0;
        queued[u_fetch.queue_q[slot].entry] = 1'b1;
        if (3'(i) < 3'(u_fetch.fill_q - u_fetch.pop_q) &&
            u_fetch.queue_q[slot].loc != u_fetch.loc_q[u_fetch.queue_q[slot].entry]) begin
          queue_ok = 1'b0;
        end
      end
    end
    reading = '0;
    if (ENTRY_W'(read_wr - read_rd) != ENTRY_W'(read_count) || read_count > READS_W'(H)) begin
      queue_ok = 1'b0;
    end
    for (int i = 0; i < H; i++) begin
      if (READS_W'(i) < read_count) begin
        if (reading[read_tag[ENTRY_W'(read_rd+ENTRY_W'(i))]]) queue_ok = 1'b0;
        reading[read_tag[ENTRY_W'(read_rd+ENTRY_W'(i))]] = 1'b1;
      end
    end
  end

  always_comb begin
    leaving = '0;
    for (int g = 0; g < G; g++) begin
      // freed in phase 6 (grant A) or 7 (grant B)
      if (depart[g].outcome == DEPART_LANDED && phase >= 3'd6 && 32'(phase) <= 32'(6 + g)) begin
        leaving[ENTRY_W'(depart[g].tag)] = 1'b1;
      end
    end
    entry_ok = (listed & leaving) == '0 && (queued & ~listed) == '0 &&
               (reading & queued) == '0 && (reading & ~listed) == '0 &&
               (u_fetch.free_q == ~(listed | leaving)) &&
               (u_fetch.landed_q & (queued | reading)) == '0;
    for (int e = 0; e < H; e++) begin
      if (listed[e] && !queued[e] && !reading[e] &&
          (entry_loc[e] != u_fetch.loc_q[e] || entry_landed[e] != u_fetch.landed_q[e] ||
           !u_fetch.landed_q[e])) begin
        entry_ok = 1'b0;
      end
      if (reading[e] && entry_loc[e] != u_fetch.loc_q[e]) entry_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) a_induction_helper : assert (list_ok && queue_ok && entry_ok);
  end

  // landed cell data in the cell port read, one cycle after the read
  logic         read_q;
  lps_itm_loc_t read_loc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q     <= 1'b0;
      read_loc_q <= '0;
    end else begin
      read_q     <= hc_rd_valid;
      read_loc_q <= entry_loc[ENTRY_W'(hc_rd_tag)];
    end
  end

  // ===========================================================================
  // Concurrent form
  // ===========================================================================

`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  for (genvar g = 0; g < G; g++) begin : g_order
    p_depart_loc :
    assert property (landed_depart[g] |-> depart_ok[g]);
  end

  p_cell_data :
  assert property (read_q |-> hc_rd_data[$bits(lps_itm_loc_t)-1:0] == read_loc_q);

  p_loc_in_order :
  assert property (floc_req.valid |=> floc_rsp.valid && floc_rsp.voq == $past(floc_req.voq));
`endif

endmodule
