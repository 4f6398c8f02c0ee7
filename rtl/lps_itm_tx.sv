// =============================================================================
// lps_itm_tx.sv : header checks, cell port and cell release
// =============================================================================

module lps_itm_tx
  import lps_pkg::PORT_W;
  import lps_pkg::PHASE_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants
) (
    input logic               clk,
    input logic               rst_n,
    input logic [PHASE_W-1:0] phase,
    input logic [ PORT_W-1:0] card_port,

    input lps_itm_depart_t [G-1:0] depart,

    output logic              hc_rd_valid,
    output logic [ TAG_W-1:0] hc_rd_tag,
    input  logic [CELL_W-1:0] hc_rd_data,
    output logic              hc_free_valid,
    output logic [ TAG_W-1:0] hc_free_tag,

    output lps_itm_release_t [G-1:0] release_cell,

    output logic              cell_valid,
    output logic              cell_first,
    output logic [BEAT_W-1:0] cell_data,

    output logic [1:0] cell_departed,
    output logic [1:0] null_late,
    output logic [1:0] null_phantom,
    output logic [1:0] null_read_err
);

endmodule
