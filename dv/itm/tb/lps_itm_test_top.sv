// =============================================================================
// lps_itm_test_top.sv : ITM testbench top with flat AXI and packet ports
// =============================================================================

// The data ports are 1,024 bits wide in every build, so that one testbench
// source serves both AXI widths. The upper half is unused with 512-bit AXI.
// LPS_ITM_WRAPPER selects the shipped wrapper of the GRANTS build instead of
// lps_itm_top with the 8-output test configuration.
module lps_itm_test_top
  import lps_pkg::PORT_W;
  import lps_pkg::CLASS_W;
  import lps_pkg::WORD_W;
  import lps_itm_pkg::*;
#(
    parameter  int unsigned  GRANTS = 1,
    localparam lps_itm_cfg_t CFG    = (GRANTS == 1) ? LPS_ITM_CFG_IQ8 : LPS_ITM_CFG_CIOQ8,
    localparam int unsigned  AXI_W  = (GRANTS == 1) ? 512 : 1024,
    localparam int unsigned  WIDE_W = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic [PORT_W-1:0] card_port,
    output logic              slot_start,

    input  logic                 pkt_valid,
    output logic                 pkt_ready,
    input  logic [   BEAT_W-1:0] pkt_data,
    input  logic                 pkt_sop,
    input  logic                 pkt_eop,
    input  logic [  EMPTY_W-1:0] pkt_empty,
    input  logic                 pkt_err,
    input  logic [   PORT_W-1:0] pkt_out_port,
    input  logic [  CLASS_W-1:0] pkt_class,
    input  logic [PKT_LEN_W-1:0] pkt_length,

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

    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awlock,
    output logic [           3:0] awcache,
    output logic [           2:0] awprot,
    output logic [           3:0] awqos,
    output logic                  awvalid,
    input  logic                  awready,

    output logic [  WIDE_W-1:0] wdata,
    output logic [WIDE_W/8-1:0] wstrb,
    output logic                wlast,
    output logic                wvalid,
    input  logic                wready,

    input  logic [AXI_ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,

    output logic [  AXI_ID_W-1:0] arid,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic [           7:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    output logic                  arlock,
    output logic [           3:0] arcache,
    output logic [           2:0] arprot,
    output logic [           3:0] arqos,
    output logic                  arvalid,
    input  logic                  arready,

    input  logic [AXI_ID_W-1:0] rid,
    input  logic [  WIDE_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rvalid,
    output logic                rready,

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

  // ===========================================================================
  // Channel types of the build
  // ===========================================================================

  typedef struct packed {
    logic [AXI_W-1:0]   data;
    logic [AXI_W/8-1:0] strb;
    logic               last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_W-1:0]    data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  lps_itm_pkt_beat_t beat;
  lps_itm_axi_a_t    aw;
  lps_itm_axi_a_t    ar;
  axi_w_t            w;
  axi_r_t            r;
  lps_itm_axi_b_t    b;

  assign beat.data          = pkt_data;
  assign beat.sop           = pkt_sop;
  assign beat.eop           = pkt_eop;
  assign beat.empty         = pkt_empty;
  assign beat.err           = pkt_err;
  assign beat.meta.out_port = pkt_out_port;
  assign beat.meta.tclass   = pkt_class;
  assign beat.meta.length   = pkt_length;

  assign r.id               = rid;
  assign r.data             = rdata[AXI_W-1:0];
  assign r.resp             = rresp;
  assign r.last             = rlast;
  assign b.id               = bid;
  assign b.resp             = bresp;

  // ===========================================================================
  // Design under test
  // ===========================================================================

`ifdef LPS_ITM_WRAPPER
  if (GRANTS == 1) begin : g_iq
    lps_itm_iq_top u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .pclk         (pclk),
        .presetn      (presetn),
        .card_port    (card_port),
        .slot_start   (slot_start),
        .pkt_valid    (pkt_valid),
        .pkt_ready    (pkt_ready),
        .pkt_beat     (beat),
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
        .m_axi_aw     (aw),
        .m_axi_awvalid(awvalid),
        .m_axi_awready(awready),
        .m_axi_w      (w),
        .m_axi_wvalid (wvalid),
        .m_axi_wready (wready),
        .m_axi_b      (b),
        .m_axi_bvalid (bvalid),
        .m_axi_bready (bready),
        .m_axi_ar     (ar),
        .m_axi_arvalid(arvalid),
        .m_axi_arready(arready),
        .m_axi_r      (r),
        .m_axi_rvalid (rvalid),
        .m_axi_rready (rready),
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
  end else begin : g_cioq2
    lps_itm_cioq2_top u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .pclk         (pclk),
        .presetn      (presetn),
        .card_port    (card_port),
        .slot_start   (slot_start),
        .pkt_valid    (pkt_valid),
        .pkt_ready    (pkt_ready),
        .pkt_beat     (beat),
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
        .m_axi_aw     (aw),
        .m_axi_awvalid(awvalid),
        .m_axi_awready(awready),
        .m_axi_w      (w),
        .m_axi_wvalid (wvalid),
        .m_axi_wready (wready),
        .m_axi_b      (b),
        .m_axi_bvalid (bvalid),
        .m_axi_bready (bready),
        .m_axi_ar     (ar),
        .m_axi_arvalid(arvalid),
        .m_axi_arready(arready),
        .m_axi_r      (r),
        .m_axi_rvalid (rvalid),
        .m_axi_rready (rready),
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
  end
`else
  lps_itm_top #(
      .CFG    (CFG),
      .axi_w_t(axi_w_t),
      .axi_r_t(axi_r_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .card_port    (card_port),
      .slot_start   (slot_start),
      .pkt_valid    (pkt_valid),
      .pkt_ready    (pkt_ready),
      .pkt_beat     (beat),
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
      .m_axi_aw     (aw),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_w      (w),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_b      (b),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_ar     (ar),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_r      (r),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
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
`endif

  // ===========================================================================
  // Flat AXI outputs
  // ===========================================================================

  assign awid    = aw.id;
  assign awaddr  = aw.addr;
  assign awlen   = aw.len;
  assign awsize  = aw.size;
  assign awburst = aw.burst;
  assign awlock  = aw.lock;
  assign awcache = aw.cache;
  assign awprot  = aw.prot;
  assign awqos   = aw.qos;
  assign arid    = ar.id;
  assign araddr  = ar.addr;
  assign arlen   = ar.len;
  assign arsize  = ar.size;
  assign arburst = ar.burst;
  assign arlock  = ar.lock;
  assign arcache = ar.cache;
  assign arprot  = ar.prot;
  assign arqos   = ar.qos;
  assign wdata   = WIDE_W'(w.data);
  assign wstrb   = (WIDE_W / 8)'(w.strb);
  assign wlast   = w.last;

  logic unused_wide;
  assign unused_wide = ^rdata;

endmodule
