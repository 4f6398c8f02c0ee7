// =============================================================================
// lps_gls_fakeram.sv : single-port fake macro behaviour
// =============================================================================

module lps_gls_fakeram #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The Liberty view does not say what rd_out does while ce_in is low. The
  // word is held, as the wrapper expects. An unknown control or address makes
  // the output unknown, and the whole array too when a write cannot be ruled
  // out, so that an X in the netlist is not hidden by the macro in Icarus.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int row = 0; row < DEPTH; row++) mem[row] <= 'x;
      end
    end else if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule
