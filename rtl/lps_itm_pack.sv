// =============================================================================
// lps_itm_pack.sv : open cells, byte packing and cell closes
// =============================================================================

module lps_itm_pack
  import lps_pkg::PORT_W;
  import lps_pkg::SLOT_W;
  import lps_pkg::PHASE_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG         = LPS_ITM_CFG_IQ,
    parameter  type          pack_beat_t = lps_itm_pack_beat_t,
    parameter  type          pack_evt_t  = lps_itm_pack_evt_t,
    localparam int unsigned  V           = CFG.outputs * CFG.classes
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  PHASE_W-1:0] phase,
    input logic [   SLOT_W-1:0] slot,
    input logic [   PORT_W-1:0] card_port,
    input logic [TIMEOUT_W-1:0] flush_timeout,
    input logic [          7:0] bucket_rate,
    input logic [          7:0] bucket_depth,

    input  logic       pack_valid,
    output logic       pack_ready,
    input  pack_beat_t pack_beat,

    input  logic      [V-1:0] voq_held,
    output pack_evt_t         pack_evt,

    output logic              close_valid,
    input  logic              close_ready,
    output logic [CELL_W-1:0] close_cell,

    output logic cell_closed,
    output logic early_close
);

endmodule
