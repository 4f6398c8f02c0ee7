// =============================================================================
// lps_cioq2_top.sv : CIOQ2 build of the scheduler
// =============================================================================

module lps_cioq2_top
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_CIOQ2,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          pclk,
    input  logic                          presetn,
    input  logic      [P-1:0]             rx_valid,
    input  logic      [P-1:0][WORD_W-1:0] rx_word,
    output logic      [P-1:0]             tx_valid,
    output logic      [P-1:0][WORD_W-1:0] tx_word,
    output logic                          slot_start,
    output lps_xbar_t [E-1:0][     P-1:0] xbar_cfg,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic      [ 13:0]             paddr,
    input  logic      [ 31:0]             pwdata,
    input  logic      [  3:0]             pstrb,
    input  logic      [  2:0]             pprot,
    output logic      [ 31:0]             prdata,
    output logic                          pready,
    output logic                          pslverr,
    output logic                          irq
);

  lps_top #(
      .CFG(CFG)
  ) u_top (
      .clk       (clk),
      .rst_n     (rst_n),
      .pclk      (pclk),
      .presetn   (presetn),
      .rx_valid  (rx_valid),
      .rx_word   (rx_word),
      .tx_valid  (tx_valid),
      .tx_word   (tx_word),
      .slot_start(slot_start),
      .xbar_cfg  (xbar_cfg),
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

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_tx_every_port :
  assert property (|tx_valid |-> &tx_valid);

  a_tx_at_slot_start :
  assert property (|tx_valid |-> slot_start);
`endif

endmodule
