// =============================================================================
// lps_itm_iq_top.sv : ITM-IQ build of the ingress traffic manager
// =============================================================================

module lps_itm_iq_top
  import lps_pkg::PORT_W;
  import lps_pkg::WORD_W;
  import lps_itm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic [PORT_W-1:0] card_port,
    output logic              slot_start,

    input  logic              pkt_valid,
    output logic              pkt_ready,
    input  lps_itm_pkt_beat_t pkt_beat,

    input  logic              grant_valid,
    input  logic [WORD_W-1:0] grant_word,
    output logic              ing_valid,
    output logic [WORD_W-1:0] ing_word,

    output logic              cell_valid,
    output logic              cell_first,
    output logic [BEAT_W-1:0] cell_data,

    input logic [3:0][7:0] eg_freed,
    input logic [3:0]      eg_empty,
    input logic            eg_xoff,

    output lps_itm_axi_a_t    m_axi_aw,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,
    output lps_itm_axi_w512_t m_axi_w,
    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    input  lps_itm_axi_b_t    m_axi_b,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,
    output lps_itm_axi_a_t    m_axi_ar,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    input  lps_itm_axi_r512_t m_axi_r,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,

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
    output logic        irq
);

  lps_itm_top #(
      .CFG       (LPS_ITM_CFG_IQ),
      .axi_w_t   (lps_itm_axi_w512_t),
      .axi_r_t   (lps_itm_axi_r512_t),
      .pkt_beat_t(lps_itm_pkt_beat_t)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .card_port    (card_port),
      .slot_start   (slot_start),
      .pkt_valid    (pkt_valid),
      .pkt_ready    (pkt_ready),
      .pkt_beat     (pkt_beat),
      .grant_valid  (grant_valid),
      .grant_word   (grant_word),
      .ing_valid    (ing_valid),
      .ing_word     (ing_word),
      .cell_valid   (cell_valid),
      .cell_first   (cell_first),
      .cell_data    (cell_data),
      .eg_freed     (eg_freed),
      .eg_empty     (eg_empty),
      .eg_xoff      (eg_xoff),
      .m_axi_aw     (m_axi_aw),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_w      (m_axi_w),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_b      (m_axi_b),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_ar     (m_axi_ar),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_r      (m_axi_r),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

endmodule
