// =============================================================================
// lps_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module lps_ram_1rw #(
    parameter  int unsigned DEPTH  = 128,
    parameter  type         data_t = logic         [63:0],
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               ce,
    input  logic               we,
    input  logic  [ADDR_W-1:0] addr,
    input  data_t              wdata,
    output data_t              rdata
);

`ifdef LPS_ASAP7_MACROS

  // ===========================================================================
  // ASAP7 single-port macros
  // ===========================================================================

  // The macro is taken to hold rd_out while ce_in is low and to return the old
  // word in a write cycle, as the behavioral model below does.

  localparam int unsigned DATA_W = $bits(data_t);

  // narrowest macro of this depth that holds the word, 0 when none does
  localparam int unsigned MACRO_W =
      (DEPTH == 64   && DATA_W <= 21)  ? 21  :
      (DEPTH == 64   && DATA_W <= 25)  ? 25  :
      (DEPTH == 64   && DATA_W <= 28)  ? 28  :
      (DEPTH == 64   && DATA_W <= 256) ? 256 :
      (DEPTH == 128  && DATA_W <= 64)  ? 64  :
      (DEPTH == 256  && DATA_W <= 32)  ? 32  :
      (DEPTH == 256  && DATA_W <= 34)  ? 34  :
      (DEPTH == 256  && DATA_W <= 256) ? 256 :
      (DEPTH == 2048 && DATA_W <= 39)  ? 39  : 0;

  localparam int unsigned PORT_W = (MACRO_W == 0) ? 1 : MACRO_W;

  logic [PORT_W-1:0] macro_wdata;
  logic [PORT_W-1:0] macro_rdata;

  assign macro_wdata = PORT_W'(wdata);
  assign rdata       = data_t'(macro_rdata[DATA_W-1:0]);

  if (MACRO_W == 0) begin : g_no_macro
    $fatal(1, "lps_ram_1rw: no single-port macro for %0d x %0d", DEPTH, DATA_W);
  end else if (DEPTH == 64 && MACRO_W == 21) begin : g_ram64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 64 && MACRO_W == 25) begin : g_ram64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 64 && MACRO_W == 28) begin : g_ram64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 64 && MACRO_W == 256) begin : g_ram64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 128 && MACRO_W == 64) begin : g_ram128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 256 && MACRO_W == 32) begin : g_ram256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 256 && MACRO_W == 34) begin : g_ram256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 256 && MACRO_W == 256) begin : g_ram256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 2048 && MACRO_W == 39) begin : g_ram2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end

`else

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  data_t mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) mem[addr] <= wdata;
      rdata <= mem[addr];
    end
  end

`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_enables_known :
  assert property (!$isunknown({ce, we}));

  a_addr_known :
  assert property (ce |-> !$isunknown(addr));

  a_addr_in_range :
  assert property (ce |-> 32'(addr) < DEPTH);
`endif

endmodule
