// =============================================================================
// lps_itm_link.sv : grant word checks, lock, delay line, ingress word
// =============================================================================

module lps_itm_link
  import lps_pkg::WORD_W;
  import lps_pkg::PHASE_W;
  import lps_pkg::COUNT_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      PHASE_W-1:0] phase,
    input logic                     enable,
    input logic [GRANT_DELAY_W-1:0] grant_delay,
    input logic [              7:0] lock_loss,

    input  logic              grant_valid,
    input  logic [WORD_W-1:0] grant_word,
    output logic              ing_valid,
    output logic [WORD_W-1:0] ing_word,

    input logic [3:0][7:0] eg_freed,
    input logic [3:0]      eg_empty,
    input logic            eg_xoff,

    output lps_itm_grant_t   [      G-1:0] recv_grant,
    output lps_itm_grant_t   [      G-1:0] proc_grant,
    output lps_itm_voq_req_t               snap_req,
    input  logic             [COUNT_W-1:0] snap_count,
    input  lps_itm_record_t  [        1:0] record_head,
    output logic             [        1:0] record_pop,
    output lps_itm_grant_t   [        1:0] announce,

    output logic       locked,
    output logic       withholding,
    output logic       grant_crc,
    output logic       grant_seq,
    output logic       grant_missing,
    output logic       lock_lost,
    output logic [1:0] cell_announced
);

endmodule
