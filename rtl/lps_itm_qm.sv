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
  localparam int unsigned SLACK_W = SHARE_W + 2;
  localparam int unsigned CAP_W = CELLS_W + 2;
  localparam int unsigned FREE_W = PAGES_W + 2;
  localparam int unsigned REL_W = $clog2(G + 1);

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

  logic       [  IDX_W-1:0] req_idx;
  logic       [  IDX_W-1:0] adm_idx;
  logic       [  IDX_W-1:0] window_idx;

  // ===========================================================================
  // Admission
  // ===========================================================================

  adm_req_t                 req_q;
  logic       [  CELLS_W:0] room_q;
  logic       [  PAGES_W:0] need_q;
  logic       [ALPHA_W-1:0] alpha_q;
  logic       [CELLS_W-1:0] claim_q;
  logic       [SHARE_W-1:0] share;
  logic       [SHARE_W-1:0] share_ret;
  logic       [SLACK_W-1:0] share_slack;
  logic       [  CAP_W-1:0] cap_slack;
  logic       [ FREE_W-1:0] reserve_slack;
  logic       [PAGES_W-1:0] avail;
  logic       [PAGES_W-1:0] free_count;
  logic                     fits_reserve;
  logic                     fits_cap;
  logic                     fits_share;
  logic                     admit;

  logic       [CLASS_W-1:0] req_class;

  // Packed ends reach the counts a cycle late, to keep the packer's plan off
  // the claim read. An end registered in the answer cycle belongs to the
  // packet before the request and is taken off the claim read for it.
  logic                     end_q;
  logic       [  IDX_W-1:0] end_idx;
  pkt_cells_t               end_cells_q;
  pkt_cells_t               end_claim;
  pkt_pages_t               end_ret;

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

  // Cell claims, read for the request. An admission writes its claim a cycle
  // after the answer, to keep admit off the per-VOQ claim registers. A request
  // to that VOQ in that cycle gets the claim beside the read, taken off the
  // cap and added to n.
  logic       [  CELLS_W-1:0] claim_read;
  logic       [  CELLS_W-1:0] window_claim;
  logic                       admit_q;
  logic       [    IDX_W-1:0] admit_idx;
  pkt_cells_t                 admit_cells;
  pkt_cells_t                 claim_fix;
  logic       [    CELLS_W:0] cap_left;
  logic       [PKT_CELLS_W:0] cells_q;

  assign claim_fix = admit_q && admit_idx == req_idx ? admit_cells : '0;
  assign cap_left  = {1'b0, adm_cap[req_class]} - (CELLS_W + 1)'(claim_fix);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q     <= 1'b0;
      admit_idx   <= '0;
      admit_cells <= '0;
    end else begin
      admit_q     <= admit;
      admit_idx   <= adm_idx;
      admit_cells <= req_q.cells;
    end
  end

  lps_itm_qm_claims #(
      .CFG(CFG)
  ) u_claims (
      .clk         (clk),
      .rst_n       (rst_n),
      .end_valid   (end_q),
      .end_voq     (end_idx),
      .end_cells   (end_cells_q),
      .release_cell(release_cell),
      .read_voq    (req_idx),
      .read_claim  (claim_read),
      .admit       (admit_q),
      .admit_voq   (admit_idx),
      .admit_cells (admit_cells),
      .window_voq  (window_idx),
      .window_claim(window_claim)
  );

  // cap - n goes negative when the packet and a pending claim are over the cap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= '0;
      claim_q <= '0;
      cells_q <= '0;
      room_q  <= '0;
      need_q  <= '0;
      alpha_q <= '0;
    end else begin
      req_q   <= adm_req;
      claim_q <= claim_read;
      cells_q <= (PKT_CELLS_W + 1)'(adm_req.cells) + (PKT_CELLS_W + 1)'(claim_fix);
      room_q  <= cap_left - (CELLS_W + 1)'(adm_req.cells);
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
                         SLACK_W'(claim_q) - SLACK_W'(cells_q);
  assign fits_reserve = !reserve_slack[FREE_W-1];
  assign fits_cap = !room_q[CELLS_W] && !cap_slack[CAP_W-1];
  assign fits_share = !share_slack[SLACK_W-1];
  assign admit = req_q.valid && fits_reserve && fits_cap && fits_share;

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
  logic                   page_take;
  logic [    PAGES_W-1:0] window_pages;

  // held cells, pages and the open cursor that tells a page take
  lps_itm_qm_counts #(
      .CFG(CFG)
  ) u_counts (
      .clk         (clk),
      .rst_n       (rst_n),
      .open_valid  (pack_evt.open_valid),
      .open_voq    (pack_evt.open_voq),
      .page_take   (page_take),
      .close_valid (pack_evt.close_valid),
      .close_voq   (pack_evt.close_voq),
      .release_cell(release_cell),
      .voq_held    (voq_held),
      .window_voq  (window_idx),
      .window_pages(window_pages)
  );

  // A page take reaches the counts a cycle after its open. One seen in the
  // answer cycle belongs to the packet before the request, as does a
  // registered end, so an end returns the take of its own cycle as well.
  assign pages_base = admit ? req_q.pages : pkt_pages;
  assign taken_now  = admit ? '0 : pkt_taken + PKT_PAGES_W'(page_take);
  assign end_ret    = end_q ? pkt_pages - pkt_taken - PKT_PAGES_W'(page_take) : '0;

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
      free_count <= free_count - PAGES_W'(page_take) + PAGES_W'(pages_returned);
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
  logic                      floc_wait;
  logic                      head_wait;
  logic                      same_handoff;
  logic                      follow_busy;
  logic         [ VOQ_W-1:0] follow_voq;
  logic         [PAGE_W-1:0] follow_page;
  logic                      follow_done;
  logic         [PAGE_W-1:0] follow_next;

  assign floc_go = floc_req.valid && floc_ready;

  // Leaving the last cell of the tail page, the fetch pointer cannot follow a
  // link that is not written yet. It waits instead, and the next page placed
  // for the VOQ is handed to it directly, with no link write. This also keeps
  // link writes off pages already back in the free list.
  assign same_handoff = alloc && floc_go && floc_last && head_voq == floc_req.voq &&
                        head_tail.page == floc_at.page;
  assign handoff = head_wait || same_handoff;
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

  lps_itm_qm_pointers #(
      .CFG(CFG)
  ) u_pointers (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_voq     (head_voq),
      .head_tail    (head_tail),
      .head_wait    (head_wait),
      .place        (place),
      .place_loc    (place_loc),
      .place_handoff(alloc && handoff),
      .handoff_page (page_next),
      .floc_go      (floc_go),
      .floc_voq     (floc_req.voq),
      .floc_at      (floc_at),
      .floc_last    (floc_last),
      .floc_at_tail (floc_at_tail),
      .floc_wait    (floc_wait),
      .same_handoff (same_handoff),
      .follow_done  (follow_done),
      .follow_voq   (follow_voq),
      .follow_next  (follow_next)
  );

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
      voq_rd_rsp.cells <= window_claim;
      voq_rd_rsp.pages <= window_pages;
    end
  end

  // ===========================================================================
  // Index selection
  // ===========================================================================

  // VOQs above the build's outputs never reach the unit, so the index is
  // taken from the low bits.
  assign req_idx    = adm_req.voq[IDX_W-1:0];
  assign adm_idx    = req_q.voq[IDX_W-1:0];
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
  assert property (end_q |-> 32'(pkt_taken) + 32'(page_take) <= 32'(pkt_pages));

  a_alpha_range :
  assert property (req_q.valid |-> alpha_q <= ALPHA_W'(ALPHA_MAX));

  a_close_room :
  assert property (pack_evt.close_valid |-> close_count < (CLOSE_W + 1)'(CLOSE_DEPTH) || head_load);

  a_close_queue_bound :
  assert property (close_count <= (CLOSE_W + 1)'(CLOSE_DEPTH));

  a_floc_on_ready :
  assert property (floc_req.valid |-> floc_ready);

  a_floc_announced :
  assert property (floc_go |-> !floc_wait);

  a_wdesc_hold :
  assert property (wdesc_valid && !wdesc_ready |=> wdesc_valid && $stable(wdesc));

  a_place_ready :
  assert property (head_valid |-> ready);
`endif

endmodule
