// =============================================================================
// lps_reset_probe.sv : layout probe of the core reset distribution
// =============================================================================

module lps_reset_probe #(
    parameter  int unsigned COPIES     = 72,
    parameter  int unsigned LEAVES     = 8,
    parameter  bit          PORT_RESET = 1'b0,
    localparam int unsigned FLOPS      = COPIES * LEAVES
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [FLOPS-1:0] leaf_d,
    output logic [FLOPS-1:0] leaf_q
);

  logic [COPIES-1:0] copy_rst_n;

  // PORT_RESET drives every leaf from the port, as the core was reset before
  // lps_reset, to compare both trees on the same die.
  if (PORT_RESET) begin : g_port
    assign copy_rst_n = {COPIES{rst_n}};
  end else begin : g_registered
    lps_reset #(
        .COPIES(COPIES)
    ) u_reset (
        .clk       (clk),
        .rst_n     (rst_n),
        .copy_rst_n(copy_rst_n)
    );
  end

  // Leaf i belongs to copy i % COPIES. The leaf pins go round the die in index
  // order, so the leaves of every copy are spread evenly over all four edges.
  for (genvar i = 0; i < FLOPS; i++) begin : g_leaf
    logic q;

    always_ff @(posedge clk or negedge copy_rst_n[i%COPIES]) begin
      if (!copy_rst_n[i%COPIES]) q <= 1'b0;
      else q <= leaf_d[i];
    end

    assign leaf_q[i] = q;
  end

endmodule

// =============================================================================
// Port reset variant
// =============================================================================

module lps_reset_probe_port #(
    localparam int unsigned COPIES = 72,
    localparam int unsigned LEAVES = 8,
    localparam int unsigned FLOPS  = COPIES * LEAVES
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [FLOPS-1:0] leaf_d,
    output logic [FLOPS-1:0] leaf_q
);

  lps_reset_probe #(
      .COPIES    (COPIES),
      .LEAVES    (LEAVES),
      .PORT_RESET(1'b1)
  ) u_probe (
      .*
  );

endmodule
