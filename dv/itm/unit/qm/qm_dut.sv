// =============================================================================
// qm_dut.sv : lps_itm_qm with flat ports
// =============================================================================

module qm_dut
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter  string        CONFIG = "iq8",
    localparam lps_itm_cfg_t CFG    = CONFIG == "cioq8" ? LPS_ITM_CFG_CIOQ8 : LPS_ITM_CFG_IQ8,
    localparam int unsigned  V      = CFG.outputs * CFG.classes,
    localparam int unsigned  G      = CFG.grants
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            enable,
    input logic [PAGES_W-1:0]              dram_pages,
    input logic [PAGES_W-1:0]              adm_reserve,
    input logic [        3:0][CELLS_W-1:0] adm_cap,
    input logic [        3:0][ALPHA_W-1:0] adm_alpha,

    input  logic                   adm_req_valid,
    input  logic [      VOQ_W-1:0] adm_req_voq,
    input  logic [PKT_CELLS_W-1:0] adm_req_cells,
    input  logic [PKT_PAGES_W-1:0] adm_req_pages,
    output logic                   adm_rsp_valid,
    output logic                   adm_rsp_admit,

    input logic                   open_valid,
    input logic [      VOQ_W-1:0] open_voq,
    input logic                   end_valid,
    input logic [      VOQ_W-1:0] end_voq,
    input logic [PKT_CELLS_W-1:0] end_cells,
    input logic [PKT_PAGES_W-1:0] end_pages,
    input logic                   close_valid,
    input logic [      VOQ_W-1:0] close_voq,

    output logic [V-1:0] voq_held,

    output logic                  wdesc_valid,
    input  logic                  wdesc_ready,
    output logic [     VOQ_W-1:0] wdesc_voq,
    output logic [    PAGE_W-1:0] wdesc_page,
    output logic [CELL_IDX_W-1:0] wdesc_index,

    input  logic             wdone_valid,
    input  logic [VOQ_W-1:0] wdone_voq,
    input  logic             wdone_err,
    output logic             record_room,

    output logic [1:0]            head_valid,
    output logic [1:0][VOQ_W-1:0] head_voq,
    input  logic [1:0]            record_pop,

    input  logic                  floc_req_valid,
    input  logic [     VOQ_W-1:0] floc_req_voq,
    output logic                  floc_ready,
    output logic                  floc_rsp_valid,
    output logic [     VOQ_W-1:0] floc_rsp_voq,
    output logic [    PAGE_W-1:0] floc_rsp_page,
    output logic [CELL_IDX_W-1:0] floc_rsp_index,

    input logic [G-1:0]             release_valid,
    input logic [G-1:0][ VOQ_W-1:0] release_voq,
    input logic [G-1:0]             release_page_free,
    input logic [G-1:0][PAGE_W-1:0] release_page,

    input  logic               voq_rd_valid,
    input  logic [  VOQ_W-1:0] voq_rd_voq,
    output logic               voq_rd_rsp_valid,
    output logic [CELLS_W-1:0] voq_rd_rsp_cells,
    output logic [PAGES_W-1:0] voq_rd_rsp_pages,

    output logic               ready,
    output logic               building,
    output logic [PAGES_W-1:0] free_pages
);

  if (CONFIG != "iq8" && CONFIG != "cioq8") begin : g_config
    $error("qm_dut: unknown CONFIG %s", CONFIG);
  end

  lps_itm_adm_req_t            adm_req;
  lps_itm_adm_rsp_t            adm_rsp;
  lps_itm_pack_evt_t           pack_evt;
  lps_itm_wdesc_t              wdesc;
  lps_itm_wdone_t              wdone;
  lps_itm_record_t     [  1:0] record_head;
  lps_itm_voq_req_t            floc_req;
  lps_itm_floc_t               floc_rsp;
  lps_itm_release_t    [G-1:0] release_cell;
  lps_itm_voq_rd_req_t         voq_rd_req;
  lps_itm_voq_rd_rsp_t         voq_rd_rsp;

  assign adm_req = '{
          valid: adm_req_valid,
          voq: adm_req_voq,
          cells: adm_req_cells,
          pages: adm_req_pages
      };
  assign adm_rsp_valid = adm_rsp.valid;
  assign adm_rsp_admit = adm_rsp.admit;

  assign pack_evt = '{
          open_valid: open_valid,
          open_voq: open_voq,
          end_valid: end_valid,
          end_voq: end_voq,
          end_cells: end_cells,
          end_pages: end_pages,
          close_valid: close_valid,
          close_voq: close_voq
      };

  assign wdesc_voq = wdesc.voq;
  assign wdesc_page = wdesc.loc.page;
  assign wdesc_index = wdesc.loc.index;
  assign wdone = '{valid: wdone_valid, voq: wdone_voq, err: wdone_err};

  for (genvar k = 0; k < 2; k++) begin : g_head
    assign head_valid[k] = record_head[k].valid;
    assign head_voq[k]   = record_head[k].voq;
  end

  assign floc_req       = '{valid: floc_req_valid, voq: floc_req_voq};
  assign floc_rsp_valid = floc_rsp.valid;
  assign floc_rsp_voq   = floc_rsp.voq;
  assign floc_rsp_page  = floc_rsp.loc.page;
  assign floc_rsp_index = floc_rsp.loc.index;

  for (genvar g = 0; g < G; g++) begin : g_release
    assign release_cell[g] = '{
            valid: release_valid[g],
            voq: release_voq[g],
            page_free: release_page_free[g],
            page: release_page[g]
        };
  end

  assign voq_rd_req       = '{valid: voq_rd_valid, voq: voq_rd_voq};
  assign voq_rd_rsp_valid = voq_rd_rsp.valid;
  assign voq_rd_rsp_cells = voq_rd_rsp.cells;
  assign voq_rd_rsp_pages = voq_rd_rsp.pages;

  lps_itm_qm #(
      .CFG       (CFG),
      .adm_req_t (lps_itm_adm_req_t),
      .adm_rsp_t (lps_itm_adm_rsp_t),
      .pack_evt_t(lps_itm_pack_evt_t)
  ) u_qm (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .dram_pages  (dram_pages),
      .adm_reserve (adm_reserve),
      .adm_cap     (adm_cap),
      .adm_alpha   (adm_alpha),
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
      .record_pop  (record_pop),
      .floc_req    (floc_req),
      .floc_ready  (floc_ready),
      .floc_rsp    (floc_rsp),
      .release_cell(release_cell),
      .voq_rd_req  (voq_rd_req),
      .voq_rd_rsp  (voq_rd_rsp),
      .ready       (ready),
      .building    (building),
      .free_pages  (free_pages)
  );

endmodule
