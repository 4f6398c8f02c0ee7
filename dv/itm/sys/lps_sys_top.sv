// =============================================================================
// lps_sys_top.sv : 8-port scheduler with eight ITM line cards
// =============================================================================

// The links, the crossbar, the packet sources and the DRAM models live in the
// C++ harness, so every port of the nine blocks is brought out. Card ports are
// unpacked arrays indexed by the fabric port. The APB bus is shared, with a
// select and an enable per device, and device 8 is the scheduler.
module lps_sys_top
  import lps_pkg::PORT_W;
  import lps_pkg::CLASS_W;
  import lps_pkg::WORD_W;
  import lps_pkg::XBAR_W;
  import lps_itm_pkg::BEAT_W;
  import lps_itm_pkg::EMPTY_W;
  import lps_itm_pkg::PKT_LEN_W;
  import lps_itm_pkg::AXI_ID_W;
  import lps_itm_pkg::AXI_ADDR_W;
#(
    parameter  int unsigned ENGINES = 1,
    localparam int unsigned CARDS   = 8,
    localparam int unsigned DEVICES = CARDS + 1,
    localparam int unsigned WIDE_W  = 1024,
    localparam int unsigned WIDE    = 64
) (
    input logic clk,
    input logic rst_n,
    input logic card_rst_n[CARDS],
    input logic pclk,
    input logic presetn,

    input  logic              rx_valid  [CARDS],
    input  logic [WORD_W-1:0] rx_word   [CARDS],
    output logic              tx_valid  [CARDS],
    output logic [WORD_W-1:0] tx_word   [CARDS],
    output logic              slot_start,
    output logic [XBAR_W-1:0] xbar_cfg  [    2][CARDS],

    output logic card_slot_start[CARDS],

    input  logic                 pkt_valid   [CARDS],
    output logic                 pkt_ready   [CARDS],
    input  logic [   BEAT_W-1:0] pkt_data    [CARDS],
    input  logic                 pkt_sop     [CARDS],
    input  logic                 pkt_eop     [CARDS],
    input  logic [  EMPTY_W-1:0] pkt_empty   [CARDS],
    input  logic                 pkt_err     [CARDS],
    input  logic [   PORT_W-1:0] pkt_out_port[CARDS],
    input  logic [  CLASS_W-1:0] pkt_class   [CARDS],
    input  logic [PKT_LEN_W-1:0] pkt_length  [CARDS],

    input  logic              grant_valid[CARDS],
    input  logic [WORD_W-1:0] grant_word [CARDS],
    output logic              ing_valid  [CARDS],
    output logic [WORD_W-1:0] ing_word   [CARDS],

    output logic              cell_valid[CARDS],
    output logic              cell_first[CARDS],
    output logic [BEAT_W-1:0] cell_data [CARDS],

    input logic [31:0] eg_freed[CARDS],
    input logic [ 3:0] eg_empty[CARDS],
    input logic        eg_xoff [CARDS],

    output logic [  AXI_ID_W-1:0] awid   [CARDS],
    output logic [AXI_ADDR_W-1:0] awaddr [CARDS],
    output logic [           7:0] awlen  [CARDS],
    output logic [           2:0] awsize [CARDS],
    output logic [           1:0] awburst[CARDS],
    output logic                  awlock [CARDS],
    output logic [           3:0] awcache[CARDS],
    output logic [           2:0] awprot [CARDS],
    output logic [           3:0] awqos  [CARDS],
    output logic                  awvalid[CARDS],
    input  logic                  awready[CARDS],

    output logic [  WIDE_W-1:0] wdata [CARDS],
    output logic [WIDE_W/8-1:0] wstrb [CARDS],
    output logic                wlast [CARDS],
    output logic                wvalid[CARDS],
    input  logic                wready[CARDS],

    input  logic [AXI_ID_W-1:0] bid   [CARDS],
    input  logic [         1:0] bresp [CARDS],
    input  logic                bvalid[CARDS],
    output logic                bready[CARDS],

    output logic [  AXI_ID_W-1:0] arid   [CARDS],
    output logic [AXI_ADDR_W-1:0] araddr [CARDS],
    output logic [           7:0] arlen  [CARDS],
    output logic [           2:0] arsize [CARDS],
    output logic [           1:0] arburst[CARDS],
    output logic                  arlock [CARDS],
    output logic [           3:0] arcache[CARDS],
    output logic [           2:0] arprot [CARDS],
    output logic [           3:0] arqos  [CARDS],
    output logic                  arvalid[CARDS],
    input  logic                  arready[CARDS],

    input  logic [AXI_ID_W-1:0] rid   [CARDS],
    input  logic [  WIDE_W-1:0] rdata [CARDS],
    input  logic [         1:0] rresp [CARDS],
    input  logic                rlast [CARDS],
    input  logic                rvalid[CARDS],
    output logic                rready[CARDS],

    input  logic        psel   [DEVICES],
    input  logic        penable[DEVICES],
    input  logic        pwrite,
    input  logic [13:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata [DEVICES],
    output logic        pready [DEVICES],
    output logic        pslverr[DEVICES],
    output logic        irq    [DEVICES]
);

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  logic [   WIDE-1:0]             sch_rx_valid;
  logic [   WIDE-1:0][WORD_W-1:0] sch_rx_word;
  logic [   WIDE-1:0]             sch_tx_valid;
  logic [   WIDE-1:0][WORD_W-1:0] sch_tx_word;
  logic [ENGINES-1:0][  WIDE-1:0] [XBAR_W-1:0] sch_xbar;

  always_comb begin
    sch_rx_valid = '0;
    sch_rx_word  = '0;
    for (int p = 0; p < CARDS; p++) begin
      sch_rx_valid[p] = rx_valid[p];
      sch_rx_word[p]  = rx_word[p];
    end
  end

  lps_test_top #(
      .ENGINES(ENGINES)
  ) u_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .pclk      (pclk),
      .presetn   (presetn),
      .rx_valid  (sch_rx_valid),
      .rx_word   (sch_rx_word),
      .tx_valid  (sch_tx_valid),
      .tx_word   (sch_tx_word),
      .slot_start(slot_start),
      .xbar_cfg  (sch_xbar),
      .psel      (psel[CARDS]),
      .penable   (penable[CARDS]),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (3'b000),
      .prdata    (prdata[CARDS]),
      .pready    (pready[CARDS]),
      .pslverr   (pslverr[CARDS]),
      .irq       (irq[CARDS])
  );

  always_comb begin
    for (int p = 0; p < CARDS; p++) begin
      tx_valid[p] = sch_tx_valid[p];
      tx_word[p]  = sch_tx_word[p];
      for (int e = 0; e < 2; e++) xbar_cfg[e][p] = e < ENGINES ? sch_xbar[e%ENGINES][p] : '0;
    end
  end

  // ===========================================================================
  // Line cards
  // ===========================================================================

  for (genvar c = 0; c < CARDS; c++) begin : g_card
    lps_itm_test_top #(
        .GRANTS(ENGINES)
    ) u_card (
        .clk         (clk),
        .rst_n       (card_rst_n[c]),
        .pclk        (pclk),
        .presetn     (presetn),
        .card_port   (PORT_W'(c)),
        .slot_start  (card_slot_start[c]),
        .pkt_valid   (pkt_valid[c]),
        .pkt_ready   (pkt_ready[c]),
        .pkt_data    (pkt_data[c]),
        .pkt_sop     (pkt_sop[c]),
        .pkt_eop     (pkt_eop[c]),
        .pkt_empty   (pkt_empty[c]),
        .pkt_err     (pkt_err[c]),
        .pkt_out_port(pkt_out_port[c]),
        .pkt_class   (pkt_class[c]),
        .pkt_length  (pkt_length[c]),
        .grant_valid (grant_valid[c]),
        .grant_word  (grant_word[c]),
        .ing_valid   (ing_valid[c]),
        .ing_word    (ing_word[c]),
        .cell_valid  (cell_valid[c]),
        .cell_first  (cell_first[c]),
        .cell_data   (cell_data[c]),
        .eg_freed    (eg_freed[c]),
        .eg_empty    (eg_empty[c]),
        .eg_xoff     (eg_xoff[c]),
        .awid        (awid[c]),
        .awaddr      (awaddr[c]),
        .awlen       (awlen[c]),
        .awsize      (awsize[c]),
        .awburst     (awburst[c]),
        .awlock      (awlock[c]),
        .awcache     (awcache[c]),
        .awprot      (awprot[c]),
        .awqos       (awqos[c]),
        .awvalid     (awvalid[c]),
        .awready     (awready[c]),
        .wdata       (wdata[c]),
        .wstrb       (wstrb[c]),
        .wlast       (wlast[c]),
        .wvalid      (wvalid[c]),
        .wready      (wready[c]),
        .bid         (bid[c]),
        .bresp       (bresp[c]),
        .bvalid      (bvalid[c]),
        .bready      (bready[c]),
        .arid        (arid[c]),
        .araddr      (araddr[c]),
        .arlen       (arlen[c]),
        .arsize      (arsize[c]),
        .arburst     (arburst[c]),
        .arlock      (arlock[c]),
        .arcache     (arcache[c]),
        .arprot      (arprot[c]),
        .arqos       (arqos[c]),
        .arvalid     (arvalid[c]),
        .arready     (arready[c]),
        .rid         (rid[c]),
        .rdata       (rdata[c]),
        .rresp       (rresp[c]),
        .rlast       (rlast[c]),
        .rvalid      (rvalid[c]),
        .rready      (rready[c]),
        .psel        (psel[c]),
        .penable     (penable[c]),
        .pwrite      (pwrite),
        .paddr       (paddr[11:0]),
        .pwdata      (pwdata),
        .pstrb       (pstrb),
        .pprot       (3'b000),
        .prdata      (prdata[c]),
        .pready      (pready[c]),
        .pslverr     (pslverr[c]),
        .irq         (irq[c])
    );
  end

  logic unused_upper;
  assign unused_upper = ^{sch_tx_valid[WIDE-1:CARDS], sch_tx_word[WIDE-1:CARDS], paddr[13:12]};

endmodule
