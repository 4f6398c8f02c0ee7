// =============================================================================
// lps_itm_qm.sv : admission, VOQ counts, pages and arrival records
// =============================================================================

module lps_itm_qm
  import lps_pkg::VOQ_W;
  import lps_pkg::CLASS_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG        = LPS_ITM_CFG_IQ,
    parameter  type          adm_req_t  = lps_itm_adm_req_t,
    parameter  type          adm_rsp_t  = lps_itm_adm_rsp_t,
    parameter  type          pack_evt_t = lps_itm_pack_evt_t,
    localparam int unsigned  V          = CFG.outputs * CFG.classes,
    localparam int unsigned  G          = CFG.grants
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            enable,
    input logic [PAGES_W-1:0]              dram_pages,
    input logic [PAGES_W-1:0]              adm_reserve,
    input logic [        3:0][CELLS_W-1:0] adm_cap,
    input logic [        3:0][ALPHA_W-1:0] adm_alpha,

    input  adm_req_t adm_req,
    output adm_rsp_t adm_rsp,

    input  pack_evt_t         pack_evt,
    output logic      [V-1:0] voq_held,

    output logic           wdesc_valid,
    input  logic           wdesc_ready,
    output lps_itm_wdesc_t wdesc,
    input  lps_itm_wdone_t wdone,
    output logic           record_room,

    output lps_itm_record_t [1:0] record_head,
    input  logic            [1:0] record_pop,

    input  lps_itm_voq_req_t floc_req,
    output logic             floc_ready,
    output lps_itm_floc_t    floc_rsp,

    input lps_itm_release_t [G-1:0] release_cell,

    input  lps_itm_voq_rd_req_t voq_rd_req,
    output lps_itm_voq_rd_rsp_t voq_rd_rsp,

    output logic               ready,
    output logic               building,
    output logic [PAGES_W-1:0] free_pages
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned IDX_W = $clog2(V);
  localparam int unsigned CLOSE_DEPTH = CFG.wbuf_cells;
  localparam int unsigned CLOSE_W = $clog2(CLOSE_DEPTH);
  localparam int unsigned SHARE_W = PAGES_W + ALPHA_MAX;  // F x 2^a
  localparam int unsigned DELTA_W = PKT_CELLS_W + 2;  // signed change of C_v in one cycle
  localparam int unsigned SLACK_W = SHARE_W + 2;
  localparam int unsigned CAP_W = CELLS_W + 2;
  localparam int unsigned FREE_W = PAGES_W + 2;
  localparam int unsigned REL_W = $clog2(G + 1);
  localparam int unsigned STEP_W = 3;  // signed step of a held or page count
  localparam logic [CELL_IDX_W-1:0] LAST_INDEX = CELL_IDX_W'(PAGE_CELLS - 1);

  typedef logic [PKT_CELLS_W-1:0] pkt_cells_t;
  typedef logic [PKT_PAGES_W-1:0] pkt_pages_t;

  if (V != 1 << IDX_W || IDX_W > VOQ_W) begin : g_bad_voqs
    $error("lps_itm_qm: the VOQ count must be a power of two");
  end

  if (CLOSE_DEPTH != 1 << CLOSE_W) begin : g_bad_wbuf
    $error("lps_itm_qm: wbuf_cells must be a power of two");
  end

  // ===========================================================================
  // VOQ indices
  // ===========================================================================

  logic         [  IDX_W-1:0]                 req_idx;
  logic         [  IDX_W-1:0]                 adm_idx;
  logic         [  IDX_W-1:0]                 open_idx;
  logic         [  IDX_W-1:0]                 floc_idx;
  logic         [  IDX_W-1:0]                 head_idx;
  logic         [  IDX_W-1:0]                 window_idx;

  // ===========================================================================
  // Per-VOQ state
  // ===========================================================================

  logic         [      V-1:0][   CELLS_W-1:0] cells;
  logic         [      V-1:0][   CELLS_W-1:0] held;
  logic         [      V-1:0][   PAGES_W-1:0] pages;
  logic         [      V-1:0][CELL_IDX_W-1:0] cursor;
  lps_itm_loc_t [      V-1:0]                 tail;
  lps_itm_loc_t [      V-1:0]                 fetch;
  logic         [      V-1:0]                 fetch_wait;

  logic         [      V-1:0][   CELLS_W-1:0] cells_next;
  logic         [      V-1:0][   CELLS_W-1:0] cells_step;
  logic         [      V-1:0][   CELLS_W-1:0] held_next;
  logic         [      V-1:0][   PAGES_W-1:0] pages_next;
  logic         [      V-1:0][CELL_IDX_W-1:0] cursor_next;
  lps_itm_loc_t [      V-1:0]                 tail_next;
  lps_itm_loc_t [      V-1:0]                 fetch_next;
  logic         [      V-1:0]                 fetch_wait_next;
  logic         [      V-1:0][   DELTA_W-1:0] cells_delta;
  logic         [      V-1:0][    STEP_W-1:0] held_step;
  logic         [      V-1:0][    STEP_W-1:0] pages_step;

  // ===========================================================================
  // Admission
  // ===========================================================================

  adm_req_t                                   req_q;
  logic         [  CELLS_W:0]                 room_q;
  logic         [  PAGES_W:0]                 need_q;
  logic         [ALPHA_W-1:0]                 alpha_q;
  logic         [CELLS_W-1:0]                 claim_q;
  logic         [SHARE_W-1:0]                 share;
  logic         [SHARE_W-1:0]                 share_ret;
  logic         [SLACK_W-1:0]                 share_slack;
  logic         [  CAP_W-1:0]                 cap_slack;
  logic         [ FREE_W-1:0]                 reserve_slack;
  logic         [PAGES_W-1:0]                 avail;
  logic         [PAGES_W-1:0]                 free_count;
  logic                                       fits_reserve;
  logic                                       fits_cap;
  logic                                       fits_share;
  logic                                       admit;

  logic         [CLASS_W-1:0]                 req_class;

  // Packed ends reach the counts a cycle late, to keep the packer's plan off
  // the claim read. An end registered in the answer cycle belongs to the
  // packet before the request and is taken off the claim read for it.
  logic                                       end_q;
  logic         [  IDX_W-1:0]                 end_idx;
  pkt_cells_t                                 end_cells_q;
  pkt_cells_t                                 end_claim;
  pkt_pages_t                                 end_ret;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q       <= 1'b0;
      end_idx     <= '0;
      end_cells_q <= '0;
    end else begin
      end_q       <= pack_evt.end_valid;
      end_idx     <= pack_evt.end_voq[IDX_W-1:0];
      end_cells_q <= pack_evt.end_cells;
    end
  end

  assign req_class = adm_req.voq[CLASS_W-1:0];

  // cap - n goes negative when the packet alone is over the cap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= '0;
      claim_q <= '0;
      room_q  <= '0;
      need_q  <= '0;
      alpha_q <= '0;
    end else begin
      req_q   <= adm_req;
      claim_q <= cells_step[req_idx];
      room_q  <= {1'b0, adm_cap[req_class]} - (CELLS_W + 1)'(adm_req.cells);
      need_q  <= {1'b0, adm_reserve} + (PAGES_W + 1)'(adm_req.pages);
      alpha_q <= adm_alpha[req_class];
    end
  end

  // The claim is read in the request cycle with the changes of that cycle. An
  // admission answered in the request cycle itself is not counted.
  // Each rule is one signed sum of every term, to keep the late end off a
  // chain of adders.
  assign end_claim = end_q && end_idx == adm_idx ? end_cells_q : '0;
  assign share = SHARE_W'(avail) << alpha_q;
  assign share_ret = SHARE_W'(end_ret) << alpha_q;
  assign reserve_slack = FREE_W'(avail) + FREE_W'(end_ret) - FREE_W'(need_q);
  assign cap_slack = CAP_W'(room_q[CELLS_W-1:0]) + CAP_W'(end_claim) - CAP_W'(claim_q);
  assign share_slack   = SLACK_W'(share) + SLACK_W'(share_ret) + SLACK_W'(end_claim) -
                         SLACK_W'(claim_q) - SLACK_W'(req_q.cells);
  assign fits_reserve = !reserve_slack[FREE_W-1];
  assign fits_cap = !room_q[CELLS_W] && !cap_slack[CAP_W-1];
  assign fits_share = !share_slack[SLACK_W-1];
  assign admit = req_q.valid && fits_reserve && fits_cap && fits_share;

  // The admitted VOQ takes its claim in the answer cycle from one shared adder,
  // with its other changes of the cycle folded in.
  logic [CELLS_W-1:0] claim_next;
  logic [DELTA_W-1:0] adm_delta;

  assign adm_delta = cells_delta[adm_idx];
  assign claim_next = cells[adm_idx] + CELLS_W'(req_q.cells) +
                      {{(CELLS_W - DELTA_W) {adm_delta[DELTA_W-1]}}, adm_delta};

  always_comb begin
    adm_rsp       = '0;
    adm_rsp.valid = req_q.valid;
    adm_rsp.admit = admit;
  end

  // ===========================================================================
  // Packet in progress
  // ===========================================================================

  logic [PKT_PAGES_W-1:0] pkt_pages;
  logic [PKT_PAGES_W-1:0] pkt_taken;
  logic [PKT_PAGES_W-1:0] pages_base;
  logic [PKT_PAGES_W-1:0] taken_now;
  logic                   open_take;

  // a cell opening at index 0 takes a page out of the reservation
  assign open_take  = pack_evt.open_valid && cursor[open_idx] == '0;

  // An open in the answer cycle already belongs to the new packet, and a
  // registered end to the one before it.
  assign pages_base = admit ? req_q.pages : pkt_pages;
  assign taken_now  = (admit ? '0 : pkt_taken) + PKT_PAGES_W'(open_take);
  assign end_ret    = end_q ? pkt_pages - pkt_taken : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_pages <= '0;
      pkt_taken <= '0;
    end else begin
      pkt_pages <= pages_base;
      pkt_taken <= taken_now;
    end
  end

  // ===========================================================================
  // Page counts
  // ===========================================================================

  logic [  REL_W-1:0] pages_returned;
  logic               build_done;
  logic [PAGES_W-1:0] avail_kept;
  logic [PAGES_W-1:0] avail_admitted;

  always_comb begin
    pages_returned = '0;
    for (int g = 0; g < G; g++) begin
      pages_returned = pages_returned + REL_W'(release_cell[g].valid && release_cell[g].page_free);
    end
  end

  // Both outcomes of the request are summed ahead and the late admit only
  // selects, to keep the compare off the adder.
  assign avail_kept = avail + PAGES_W'(pages_returned) + PAGES_W'(end_ret);
  assign avail_admitted = avail_kept - PAGES_W'(req_q.pages);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= '0;
      avail      <= '0;
    end else if (build_done) begin
      free_count <= dram_pages;
      avail      <= dram_pages;
    end else begin
      free_count <= free_count - PAGES_W'(open_take) + PAGES_W'(pages_returned);
      avail      <= admit ? avail_admitted : avail_kept;
    end
  end

  assign free_pages = free_count;

  // ===========================================================================
  // Close placement
  // ===========================================================================

  logic         [  VOQ_W-1:0] close_queue [CLOSE_DEPTH];
  logic         [CLOSE_W-1:0] close_rd;
  logic         [CLOSE_W-1:0] close_wr;
  logic         [  CLOSE_W:0] close_count;
  logic                       head_free;
  logic                       head_load;
  logic                       head_bypass;
  logic                       head_valid;
  logic         [  VOQ_W-1:0] head_voq;
  lps_itm_loc_t               head_tail;
  logic                       need_page;
  logic                       place;
  logic                       alloc;
  logic                       handoff;
  lps_itm_loc_t               place_loc;

  logic                       page_valid;
  logic         [ PAGE_W-1:0] page_next;
  logic                       chain_valid;

  // close queue with its head in a register, so the tail lookup starts at a flop
  assign head_free   = !head_valid || place;
  assign head_load   = head_free && close_count != '0;
  assign head_bypass = head_free && close_count == '0 && pack_evt.close_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_rd    <= '0;
      close_wr    <= '0;
      close_count <= '0;
      head_valid  <= 1'b0;
      head_voq    <= '0;
    end else begin
      close_wr <= close_wr + CLOSE_W'(pack_evt.close_valid && !head_bypass);
      close_rd <= close_rd + CLOSE_W'(head_load);
      close_count <= close_count + (CLOSE_W + 1)'(pack_evt.close_valid && !head_bypass) -
                     (CLOSE_W + 1)'(head_load);
      head_valid <= !head_free || head_load || head_bypass;
      if (head_load) head_voq <= close_queue[close_rd];
      else if (head_bypass) head_voq <= pack_evt.close_voq;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_evt.close_valid && !head_bypass) close_queue[close_wr] <= pack_evt.close_voq;
  end

  assign head_tail = tail[head_idx];
  assign need_page = head_tail.index == '0;
  assign place     = head_valid && (!wdesc_valid || wdesc_ready) && (!need_page || page_valid);
  assign alloc     = place && need_page;

  always_comb begin
    place_loc = head_tail;
    if (need_page) begin
      place_loc.page  = page_next;
      place_loc.index = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdesc_valid <= 1'b0;
      wdesc       <= '0;
    end else if (place) begin
      wdesc_valid <= 1'b1;
      wdesc.voq   <= head_voq;
      wdesc.loc   <= place_loc;
    end else if (wdesc_ready) begin
      wdesc_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Fetch locations
  // ===========================================================================

  logic                      floc_go;
  lps_itm_loc_t              floc_at;
  logic                      floc_last;
  logic                      floc_at_tail;
  logic                      same_handoff;
  logic                      follow_busy;
  logic         [ VOQ_W-1:0] follow_voq;
  logic         [PAGE_W-1:0] follow_page;
  logic                      follow_done;
  logic         [PAGE_W-1:0] follow_next;

  assign floc_go = floc_req.valid && floc_ready;
  assign floc_at = fetch[floc_idx];
  assign floc_last = floc_at.index == LAST_INDEX;
  assign floc_at_tail = tail[floc_idx].page == floc_at.page;

  // Leaving the last cell of the tail page, the fetch pointer cannot follow a
  // link that is not written yet. It waits instead, and the next page placed
  // for the VOQ is handed to it directly, with no link write. This also keeps
  // link writes off pages already back in the free list.
  assign same_handoff = alloc && floc_go && floc_last && head_voq == floc_req.voq &&
                        head_tail.page == floc_at.page;
  assign handoff = fetch_wait[head_idx] || same_handoff;
  assign chain_valid = alloc && !handoff;

  assign floc_ready = !follow_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_busy <= 1'b0;
      follow_voq  <= '0;
      follow_page <= '0;
    end else if (floc_go && floc_last && !floc_at_tail) begin
      follow_busy <= 1'b1;
      follow_voq  <= floc_req.voq;
      follow_page <= floc_at.page;
    end else if (follow_done) begin
      follow_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floc_rsp <= '0;
    end else begin
      floc_rsp.valid <= floc_go;
      floc_rsp.voq   <= floc_req.voq;
      floc_rsp.loc   <= floc_at;
    end
  end

  // ===========================================================================
  // Free pages and links
  // ===========================================================================

  logic [G-1:0]             return_valid;
  logic [G-1:0][PAGE_W-1:0] return_page;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      return_valid[g] = release_cell[g].valid && release_cell[g].page_free;
      return_page[g]  = release_cell[g].page;
    end
  end

  lps_itm_qm_pages #(
      .CFG(CFG)
  ) u_pages (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .dram_pages  (dram_pages),
      .ready       (ready),
      .building    (building),
      .build_done  (build_done),
      .page_valid  (page_valid),
      .page_next   (page_next),
      .page_take   (alloc),
      .chain_valid (chain_valid),
      .chain_page  (head_tail.page),
      .chain_next  (page_next),
      .follow_valid(follow_busy),
      .follow_page (follow_page),
      .follow_done (follow_done),
      .follow_next (follow_next),
      .return_valid(return_valid),
      .return_page (return_page)
  );

  // ===========================================================================
  // Per-VOQ update
  // ===========================================================================

  always_comb begin
    for (int v = 0; v < V; v++) begin
      cells_delta[v] = '0;
      if (end_q && end_idx == IDX_W'(v)) begin
        cells_delta[v] = cells_delta[v] - DELTA_W'(end_cells_q);
      end
      for (int g = 0; g < G; g++) begin
        if (release_cell[g].valid && release_cell[g].voq == VOQ_W'(v)) begin
          cells_delta[v] = cells_delta[v] - 1'b1;
        end
      end
    end
  end

  // small signed steps first, then one adder per count
  always_comb begin
    for (int v = 0; v < V; v++) begin
      held_step[v]   = '0;
      pages_step[v]  = '0;
      cursor_next[v] = cursor[v];

      if (pack_evt.close_valid && pack_evt.close_voq == VOQ_W'(v)) begin
        held_step[v] = held_step[v] + 1'b1;
      end
      if (pack_evt.open_valid && pack_evt.open_voq == VOQ_W'(v)) begin
        cursor_next[v] = cursor[v] + 1'b1;
        if (open_take) pages_step[v] = pages_step[v] + 1'b1;
      end
      for (int g = 0; g < G; g++) begin
        if (release_cell[g].valid && release_cell[g].voq == VOQ_W'(v)) begin
          held_step[v] = held_step[v] - 1'b1;
          if (release_cell[g].page_free) pages_step[v] = pages_step[v] - 1'b1;
        end
      end

      held_next[v] = held[v] + {{(CELLS_W - STEP_W) {held_step[v][STEP_W-1]}}, held_step[v]};
      pages_next[v] = pages[v] + {{(PAGES_W - STEP_W) {pages_step[v][STEP_W-1]}}, pages_step[v]};
      cells_step[v] = cells[v] + {{(CELLS_W - DELTA_W) {cells_delta[v][DELTA_W-1]}}, cells_delta[v]};
      cells_next[v] = admit && adm_idx == IDX_W'(v) ? claim_next : cells_step[v];
    end
  end

  always_comb begin
    for (int v = 0; v < V; v++) begin
      tail_next[v]       = tail[v];
      fetch_next[v]      = fetch[v];
      fetch_wait_next[v] = fetch_wait[v];

      if (place && head_voq == VOQ_W'(v)) begin
        tail_next[v].page  = place_loc.page;
        tail_next[v].index = place_loc.index + 1'b1;
        if (alloc && handoff) begin
          fetch_next[v].page  = page_next;
          fetch_next[v].index = '0;
          fetch_wait_next[v]  = 1'b0;
        end
      end

      if (floc_go && floc_req.voq == VOQ_W'(v)) begin
        if (!floc_last) begin
          fetch_next[v].index = floc_at.index + 1'b1;
        end else if (floc_at_tail && !same_handoff) begin
          fetch_next[v].index = '0;
          fetch_wait_next[v]  = 1'b1;
        end
      end

      if (follow_done && follow_voq == VOQ_W'(v)) begin
        fetch_next[v].page  = follow_next;
        fetch_next[v].index = '0;
      end
    end
  end

  // An empty VOQ starts with its fetch pointer waiting for the first page.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells      <= '0;
      held       <= '0;
      pages      <= '0;
      cursor     <= '0;
      tail       <= '0;
      fetch      <= '0;
      fetch_wait <= '1;
    end else begin
      cells      <= cells_next;
      held       <= held_next;
      pages      <= pages_next;
      cursor     <= cursor_next;
      tail       <= tail_next;
      fetch      <= fetch_next;
      fetch_wait <= fetch_wait_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_held <= '0;
    end else begin
      for (int v = 0; v < V; v++) voq_held[v] <= held_next[v] != '0;
    end
  end

  // ===========================================================================
  // Arrival records
  // ===========================================================================

  lps_itm_qm_records #(
      .CFG(CFG)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wdone.valid),
      .push_voq  (wdone.voq),
      .room      (record_room),
      .head      (record_head),
      .pop       (record_pop)
  );

  // ===========================================================================
  // Status window
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_rd_rsp <= '0;
    end else begin
      voq_rd_rsp.valid <= voq_rd_req.valid;
      voq_rd_rsp.cells <= cells[window_idx];
      voq_rd_rsp.pages <= pages[window_idx];
    end
  end

  // ===========================================================================
  // Index selection
  // ===========================================================================

  // VOQs above the build's outputs never reach the unit, so the index is
  // taken from the low bits.
  assign req_idx    = adm_req.voq[IDX_W-1:0];
  assign adm_idx    = req_q.voq[IDX_W-1:0];
  assign open_idx   = pack_evt.open_voq[IDX_W-1:0];
  assign floc_idx   = floc_req.voq[IDX_W-1:0];
  assign head_idx   = head_voq[IDX_W-1:0];
  assign window_idx = voq_rd_req.voq[IDX_W-1:0];

  if (IDX_W < VOQ_W) begin : g_short_index
    logic unused_voq_high;
    assign unused_voq_high = ^voq_rd_req.voq[VOQ_W-1:IDX_W];
  end

  logic unused_inputs;
  assign unused_inputs = ^{pack_evt.end_pages, wdone.err};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_free_bound :
  assert property (ready |-> free_count <= dram_pages);

  a_reserved_bound :
  assert property (avail <= free_count);

  a_end_pages :
  assert property (end_q |-> pkt_taken <= pkt_pages);

  a_end_before_open :
  assert property (end_q && open_take |-> admit);

  a_alpha_range :
  assert property (req_q.valid |-> alpha_q <= ALPHA_W'(ALPHA_MAX));

  a_close_room :
  assert property (pack_evt.close_valid |-> close_count < (CLOSE_W + 1)'(CLOSE_DEPTH) || head_load);

  a_close_queue_bound :
  assert property (close_count <= (CLOSE_W + 1)'(CLOSE_DEPTH));

  a_floc_on_ready :
  assert property (floc_req.valid |-> floc_ready);

  a_floc_announced :
  assert property (floc_go |-> !fetch_wait[floc_idx]);

  a_wdesc_hold :
  assert property (wdesc_valid && !wdesc_ready |=> wdesc_valid && $stable(wdesc));

  a_place_ready :
  assert property (head_valid |-> ready);

  for (genvar g = 0; g < G; g++) begin : g_release_checks
    a_release_claimed :
    assert property (release_cell[g].valid |->
                     cells[release_cell[g].voq[IDX_W-1:0]] != '0 &&
                     held[release_cell[g].voq[IDX_W-1:0]] != '0);

    a_release_page_held :
    assert property (release_cell[g].valid && release_cell[g].page_free |->
                     pages[release_cell[g].voq[IDX_W-1:0]] != '0);
  end
`endif

endmodule
