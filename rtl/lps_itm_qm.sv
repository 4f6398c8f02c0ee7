// =============================================================================
// lps_itm_qm.sv : admission, VOQ counts, pages and arrival records
// =============================================================================

module lps_itm_qm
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

endmodule
