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

endmodule
