// =============================================================================
// lps_test_top.sv : reduced 8-port test build with full-width ports
// =============================================================================

// The ports keep the shape of the 64-port builds, so that one testbench binary
// layout serves every build. Ports at or above CFG.ports are tied off.
module lps_test_top
  import lps_pkg::*;
#(
    parameter int unsigned  ENGINES = 1,
    localparam lps_cfg_t    CFG     = (ENGINES == 1) ? LPS_CFG_IQ8 : LPS_CFG_CIOQ8,
    localparam int unsigned P       = CFG.ports,
    localparam int unsigned E       = CFG.engines,
    localparam int unsigned WIDE    = 64
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             pclk,
    input  logic                             presetn,
    input  logic      [WIDE-1:0]             rx_valid,
    input  logic      [WIDE-1:0][WORD_W-1:0] rx_word,
    output logic      [WIDE-1:0]             tx_valid,
    output logic      [WIDE-1:0][WORD_W-1:0] tx_word,
    output logic                             slot_start,
    output lps_xbar_t [   E-1:0][  WIDE-1:0] xbar_cfg,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic      [    13:0]             paddr,
    input  logic      [    31:0]             pwdata,
    input  logic      [     3:0]             pstrb,
    input  logic      [     2:0]             pprot,
    output logic      [    31:0]             prdata,
    output logic                             pready,
    output logic                             pslverr,
    output logic                             irq
);

  logic      [P-1:0]             tx_valid_used;
  logic      [P-1:0][WORD_W-1:0] tx_word_used;
  lps_xbar_t [E-1:0][     P-1:0] xbar_used;

  lps_top #(
      .CFG(CFG)
  ) u_top (
      .clk       (clk),
      .rst_n     (rst_n),
      .pclk      (pclk),
      .presetn   (presetn),
      .rx_valid  (rx_valid[P-1:0]),
      .rx_word   (rx_word[P-1:0]),
      .tx_valid  (tx_valid_used),
      .tx_word   (tx_word_used),
      .slot_start(slot_start),
      .xbar_cfg  (xbar_used),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq)
  );

  assign tx_valid = WIDE'(tx_valid_used);
  assign tx_word  = (WIDE * WORD_W)'(tx_word_used);

  for (genvar e = 0; e < E; e++) begin : g_xbar
    assign xbar_cfg[e] = (WIDE * XBAR_W)'(xbar_used[e]);
  end

  // unused upper ports
  logic unused_rx;
  assign unused_rx = ^{rx_valid[WIDE-1:P], rx_word[WIDE-1:P]};

endmodule
