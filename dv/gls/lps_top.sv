// =============================================================================
// lps_top.sv : iq8 gate-level netlist in place of lps_top
// =============================================================================

// The testbench top instantiates lps_top by name. This file replaces
// rtl/lps_top.sv in the gate-level build and passes the ports to the netlist
// of lps_gls_top, which holds the iq8 configuration only.
module lps_top
  import lps_pkg::*;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ8,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned E = CFG.engines
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic      [P-1:0]             rx_valid,
    input  logic      [P-1:0][WORD_W-1:0] rx_word,
    output logic      [P-1:0]             tx_valid,
    output logic      [P-1:0][WORD_W-1:0] tx_word,
    output logic                          slot_start,
    output lps_xbar_t [E-1:0][     P-1:0] xbar_cfg,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [13:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  if (CFG != LPS_CFG_IQ8) begin : g_wrong_cfg
    $fatal(1, "lps_top: the gate-level netlist holds the iq8 configuration only");
  end

  lps_gls_top u_gates (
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

endmodule
