// =============================================================================
// lps_itm_rx.sv : packet input, metadata checks and cell claims
// =============================================================================

module lps_itm_rx
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG         = LPS_ITM_CFG_IQ,
    parameter type          pkt_beat_t  = lps_itm_pkt_beat_t,
    parameter type          pack_beat_t = lps_itm_pack_beat_t,
    parameter type          adm_req_t   = lps_itm_adm_req_t,
    parameter type          adm_rsp_t   = lps_itm_adm_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic ready,

    input  logic      pkt_valid,
    output logic      pkt_ready,
    input  pkt_beat_t pkt_beat,

    output adm_req_t adm_req,
    input  adm_rsp_t adm_rsp,

    output logic       pack_valid,
    input  logic       pack_ready,
    output pack_beat_t pack_beat,

    output logic pkt_accepted,
    output logic drop_meta,
    output logic drop_not_ready,
    output logic drop_admission,
    output logic aborted
);

endmodule
