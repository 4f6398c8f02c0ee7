// =============================================================================
// lps_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module lps_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  type         data_t = logic         [63:0],
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               re,
    input  logic  [ADDR_W-1:0] raddr,
    output data_t              rdata,
    input  logic               we,
    input  logic  [ADDR_W-1:0] waddr,
    input  data_t              wdata
);

`ifdef LPS_ASAP7_MACROS

  // ===========================================================================
  // ASAP7 register file macros
  // ===========================================================================

  // The macro is taken to hold rdata_out while ren_in is low and to return the
  // old word on a read and write of one row in the same cycle, as the
  // behavioral model below does.

  localparam int unsigned DATA_W = $bits(data_t);
  localparam int unsigned MACRO_W = 64;

  logic [MACRO_W-1:0] macro_wdata;
  logic [MACRO_W-1:0] macro_wmask;
  logic [MACRO_W-1:0] macro_rdata;

  assign macro_wdata = MACRO_W'(wdata);
  assign macro_wmask = MACRO_W'({DATA_W{1'b1}});
  assign rdata       = data_t'(macro_rdata[DATA_W-1:0]);

  if (DEPTH == 128 && DATA_W <= MACRO_W) begin : g_rf128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(macro_rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (macro_wdata),
        .wmask_in (macro_wmask)
    );
  end else if (DEPTH == 64 && DATA_W <= MACRO_W) begin : g_rf64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(macro_rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (macro_wdata),
        .wmask_in (macro_wmask)
    );
  end else begin : g_no_macro
    $fatal(1, "lps_ram_1r1w: no register file macro for %0d x %0d", DEPTH, DATA_W);
  end

`else

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  data_t mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
    if (re) rdata <= mem[raddr];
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
  assert property (!$isunknown({re, we}));

  a_read_addr_known :
  assert property (re |-> !$isunknown(raddr));

  a_write_addr_known :
  assert property (we |-> !$isunknown(waddr));

  a_read_addr_in_range :
  assert property (re |-> 32'(raddr) < DEPTH);

  a_write_addr_in_range :
  assert property (we |-> 32'(waddr) < DEPTH);
`endif

endmodule
