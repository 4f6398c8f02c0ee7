// =============================================================================
// lps_reset.sv : registered distribution of the core reset
// =============================================================================

module lps_reset
  import lps_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] copy_rst_n
);

  if (RESET_STAGES != 2) begin : g_bad_stages
    $error("lps_reset: the distribution has a root stage and a copy stage");
  end

  logic root_rst_n;

  // Each flop is cleared by the stage before it and loads 1, so the assertion
  // of rst_n reaches every copy without a clock edge. The release takes one
  // clk edge per stage, and each stage is timed as a path of one cycle.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) root_rst_n <= 1'b0;
    else root_rst_n <= 1'b1;
  end

  // The copies have the same inputs, so each is kept from being merged with
  // the others in synthesis.
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge root_rst_n) begin
      if (!root_rst_n) copy_rst_n[c] <= 1'b0;
      else copy_rst_n[c] <= 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_copies_equal :
  assert property (@(posedge clk) copy_rst_n == {COPIES{copy_rst_n[0]}});

  a_root_after_port :
  assert property (@(posedge clk) $rose(root_rst_n) |-> $past(rst_n));

  a_copies_after_root :
  assert property (@(posedge clk) $rose(copy_rst_n[0]) |-> $past(root_rst_n));
`endif

endmodule
