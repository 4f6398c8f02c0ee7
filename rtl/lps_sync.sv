// =============================================================================
// lps_sync.sv : multi-stage flop synchronizer
// =============================================================================

module lps_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  if (STAGES < 2) begin : g_bad_stages
    $error("lps_sync needs at least two stages");
  end

  logic [STAGES-1:0][WIDTH-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], d};
    end
  end

  assign q = stage[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Edges since reset are counted by a flop on the same asynchronous reset,
  // because a reset pulse between two edges is not seen by disable iff.
  logic [STAGES-1:0] filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) filled <= '0;
    else filled <= {filled[STAGES-2:0], 1'b1};
  end

  a_stage_delay :
  assert property (@(posedge clk) disable iff (!rst_n) filled[STAGES-1] |-> q == $past(d, STAGES));
`endif

endmodule
