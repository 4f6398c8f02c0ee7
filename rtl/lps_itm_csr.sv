// =============================================================================
// lps_itm_csr.sv : APB4 registers, counters and interrupt
// =============================================================================

module lps_itm_csr
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG   = LPS_ITM_CFG_IQ,
    parameter type          req_t = lps_itm_csr_req_t,
    parameter type          rsp_t = lps_itm_csr_rsp_t
) (
    input  logic        pclk,
    input  logic        presetn,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    input logic clk,
    input logic rst_n,

    output lps_itm_settings_t settings,
    input  lps_itm_status_t   status,
    input  lps_itm_events_t   events,

    output lps_itm_voq_rd_req_t               voq_rd_req,
    input  lps_itm_voq_rd_rsp_t               voq_rd_rsp,
    input  logic                [CELLS_W-1:0] voq_occupancy
);

endmodule
