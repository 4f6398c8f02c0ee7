// =============================================================================
// lps_itm_formal_order.sv : close and fetch order harness of lps_itm_qm
// =============================================================================

module lps_itm_formal_order
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter int unsigned PAGES = 8,
    localparam lps_itm_cfg_t CFG = '{
        outputs: 2,
        classes: 2,
        grants: 1,
        axi_data_w: 512,
        pages: PAGES,
        head_cells: 4,
        wbuf_cells: 2,
        record_depth: 4,
        delay_rows: 4,
        build_id: LPS_ITM_CFG_IQ.build_id
    },
    localparam int unsigned V = CFG.outputs * CFG.classes,
    localparam int unsigned IDX_W = $clog2(V),
    localparam int unsigned H = CFG.head_cells
) (
    input logic clk,
    input logic rst_n,

    input logic             close,
    input logic [IDX_W-1:0] close_pick,
    input logic             desc_ready,
    input logic             fetch,
    input logic [IDX_W-1:0] fetch_pick,
    input logic             release_head,
    input logic             watch,
    input logic [IDX_W-1:0] watch_pick
);

  localparam int unsigned CELL_COUNT_W = $clog2(PAGES * PAGE_CELLS + 1);
  localparam int unsigned HELD_W = $clog2(H + 1);
  localparam int unsigned HELD_INDEX_W = $clog2(H);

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

  lps_itm_adm_req_t                  adm_req;
  lps_itm_adm_rsp_t                  adm_rsp;
  lps_itm_pack_evt_t                 pack_evt;
  logic                [      V-1:0] voq_held;
  logic                              wdesc_valid;
  logic                              wdesc_ready;
  lps_itm_wdesc_t                    wdesc;
  lps_itm_wdone_t                    wdone;
  logic                              record_room;
  lps_itm_record_t     [        1:0] record_head;
  lps_itm_voq_req_t                  floc_req;
  logic                              floc_ready;
  lps_itm_floc_t                     floc_rsp;
  lps_itm_release_t    [        0:0] release_cell;
  lps_itm_voq_rd_rsp_t               voq_rd_rsp;
  logic                              ready;
  logic                              building;
  logic                [PAGES_W-1:0] free_pages;

  lps_itm_qm #(
      .CFG(CFG)
  ) u_qm (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (1'b1),
      .dram_pages  (PAGES_W'(PAGES)),
      .adm_reserve ('0),
      .adm_cap     ({4{CELLS_W'('1)}}),
      .adm_alpha   ({4{ALPHA_W'(ALPHA_MAX)}}),
      .adm_req     (adm_req),
      .adm_rsp     (adm_rsp),
      .pack_evt    (pack_evt),
      .voq_held    (voq_held),
      .wdesc_valid (wdesc_valid),
      .wdesc_ready (wdesc_ready),
      .wdesc       (wdesc),
      .wdone       (wdone),
      .record_room (record_room),
      .record_head (record_head),
      .record_pop  (2'b00),
      .floc_req    (floc_req),
      .floc_ready  (floc_ready),
      .floc_rsp    (floc_rsp),
      .release_cell(release_cell),
      .voq_rd_req  ('0),
      .voq_rd_rsp  (voq_rd_rsp),
      .ready       (ready),
      .building    (building),
      .free_pages  (free_pages)
  );

  assign wdone = '0;

  logic unused_outputs;
  assign unused_outputs = ^{voq_held, record_room, record_head, voq_rd_rsp, building, free_pages};

  // ===========================================================================
  // Packets and closes
  // ===========================================================================

  // Every packet is one cell. Its request is answered in the next cycle, and
  // an admitted packet opens and ends in the answer cycle and closes in the
  // cycle after, when the close queue has room. The next request waits for
  // the close and comes at least three cycles after the one before, as rx
  // takes start beats.
  logic             adm_req_q;
  logic             adm_rsp_q;
  logic [VOQ_W-1:0] adm_voq_q;
  logic             close_wait;
  logic [VOQ_W-1:0] close_voq;
  logic             close_room;
  logic             desc_go;

  assign close_room = u_qm.close_count < 2'(CFG.wbuf_cells) || u_qm.head_load;

  always_comb begin
    adm_req       = '0;
    adm_req.valid = ready && close && !adm_req_q && !adm_rsp_q && (!close_wait || close_room);
    adm_req.voq   = VOQ_W'(close_pick);
    adm_req.cells = PKT_CELLS_W'(1);
    adm_req.pages = PKT_PAGES_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_req_q  <= 1'b0;
      adm_rsp_q  <= 1'b0;
      adm_voq_q  <= '0;
      close_wait <= 1'b0;
      close_voq  <= '0;
    end else begin
      adm_req_q <= adm_req.valid;
      adm_rsp_q <= adm_rsp.valid;
      adm_voq_q <= adm_req.voq;
      if (adm_rsp.valid && adm_rsp.admit) begin
        close_wait <= 1'b1;
        close_voq  <= adm_voq_q;
      end else if (close_wait && close_room) begin
        close_wait <= 1'b0;
      end
    end
  end

  always_comb begin
    pack_evt             = '0;
    pack_evt.open_valid  = adm_rsp.valid && adm_rsp.admit;
    pack_evt.open_voq    = adm_voq_q;
    pack_evt.end_valid   = adm_rsp.valid && adm_rsp.admit;
    pack_evt.end_voq     = adm_voq_q;
    pack_evt.end_cells   = '0;
    pack_evt.end_pages   = PKT_PAGES_W'(1);
    pack_evt.close_valid = close_wait && close_room;
    pack_evt.close_voq   = close_voq;
  end

  assign wdesc_ready = desc_ready;
  assign desc_go     = wdesc_valid && wdesc_ready;

  // ===========================================================================
  // Fetches and releases
  // ===========================================================================

  // A VOQ is fetched only while it has written cells not yet fetched, and at
  // most H cells are fetched and not yet released, as in the head cache.
  // Releases leave in fetch order, so every VOQ releases in its own order.
  logic         [           V-1:0][CELL_COUNT_W-1:0] written;
  logic                                              floc_go;
  lps_itm_loc_t [           H-1:0]                   held_loc;
  logic         [           H-1:0][       VOQ_W-1:0] held_voq;
  logic         [HELD_INDEX_W-1:0]                   held_rd;
  logic         [HELD_INDEX_W-1:0]                   held_wr;
  logic         [      HELD_W-1:0]                   held_count;
  logic                                              release_go;
  logic                                              rsp_pending;

  assign floc_go = floc_req.valid;

  always_comb begin
    floc_req = '0;
    floc_req.voq = VOQ_W'(fetch_pick);
    floc_req.valid = fetch && floc_ready && written[fetch_pick] != '0 &&
                     32'(held_count) + 32'(rsp_pending) < H;
  end

  assign release_go = phase == '0 && release_head && held_count != '0;

  always_comb begin
    release_cell[0]           = '0;
    release_cell[0].valid     = release_go;
    release_cell[0].voq       = held_voq[held_rd];
    release_cell[0].page      = held_loc[held_rd].page;
    release_cell[0].page_free = held_loc[held_rd].index == CELL_IDX_W'(PAGE_CELLS - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written     <= '0;
      held_rd     <= '0;
      held_wr     <= '0;
      held_count  <= '0;
      rsp_pending <= 1'b0;
    end else begin
      for (int v = 0; v < V; v++) begin
        written[v] <= written[v] +
                      CELL_COUNT_W'(desc_go && wdesc.voq == VOQ_W'(v)) -
                      CELL_COUNT_W'(floc_go && floc_req.voq == VOQ_W'(v));
      end
      rsp_pending <= floc_go;
      held_wr     <= held_wr + HELD_INDEX_W'(floc_rsp.valid);
      held_rd     <= held_rd + HELD_INDEX_W'(release_go);
      held_count  <= held_count + HELD_W'(floc_rsp.valid) - HELD_W'(release_go);
    end
  end

  always_ff @(posedge clk) begin
    if (floc_rsp.valid) begin
      held_loc[held_wr] <= floc_rsp.loc;
      held_voq[held_wr] <= floc_rsp.voq;
    end
  end

  // ===========================================================================
  // Tracked cell
  // ===========================================================================

  // One VOQ, chosen in reset, is watched. One of its write descriptors is
  // tracked, with the count of its cells written ahead of it. Every fetch of
  // the VOQ lowers the count, and the fetch at zero must return the tracked
  // location.
  logic         [       IDX_W-1:0] watch_voq;
  logic                            tracking;
  logic                            expect_rsp;
  logic         [CELL_COUNT_W-1:0] ahead;
  lps_itm_loc_t                    tracked_loc;
  logic                            track_start;
  logic                            watch_fetch;

  always_ff @(posedge clk) begin
    if (!rst_n) watch_voq <= watch_pick;
  end

  assign track_start = !tracking && !expect_rsp && watch && desc_go &&
                       wdesc.voq == VOQ_W'(watch_voq);
  assign watch_fetch = floc_go && floc_req.voq == VOQ_W'(watch_voq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking    <= 1'b0;
      expect_rsp  <= 1'b0;
      ahead       <= '0;
      tracked_loc <= '0;
    end else begin
      expect_rsp <= 1'b0;
      if (track_start) begin
        tracking    <= 1'b1;
        tracked_loc <= wdesc.loc;
        ahead       <= written[watch_voq] - CELL_COUNT_W'(watch_fetch);
      end else if (tracking && watch_fetch) begin
        if (ahead == '0) begin
          tracking   <= 1'b0;
          expect_rsp <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic order_ok;

  assign order_ok = !expect_rsp ||
                    (floc_rsp.valid && floc_rsp.voq == VOQ_W'(watch_voq) &&
                     floc_rsp.loc == tracked_loc);

  always_comb begin
    if (rst_n) a_fetch_order : assert (order_ok);
  end

`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  p_fetch_order :
  assert property (tracking && watch_fetch && ahead == '0 |=>
                   floc_rsp.valid && floc_rsp.loc == $past(
      tracked_loc
  ));

  p_fetch_written :
  assert property (floc_go |-> written[floc_req.voq[IDX_W-1:0]] != '0);
`endif

endmodule
