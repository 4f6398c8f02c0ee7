// =============================================================================
// lps_cover_apb.sv : APB cover points of the register block
// =============================================================================

module lps_cover_apb (
    input logic pclk,
    input logic presetn,
    input logic rst_n,
    input logic psel,
    input logic pready,
    input logic pslverr
);

  // ===========================================================================
  // Reset history on pclk
  // ===========================================================================

  // Counted apart from the synchronizer of the block, so that a point does
  // not depend on the logic it covers.
  logic [1:0] core_reset_seen;
  logic       presetn_before;

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) core_reset_seen <= '0;
    else core_reset_seen <= {core_reset_seen[0], 1'b1};
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) presetn_before <= 1'b0;
    else presetn_before <= 1'b1;
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  default clocking cb @(posedge pclk);
  endclocking

  c_apb_error_in_core_reset :
  cover property (disable iff (!presetn) pready && pslverr && core_reset_seen != 2'b11);

  c_apb_error_core_up :
  cover property (disable iff (!presetn) pready && pslverr && core_reset_seen == 2'b11);

  c_apb_first_cycle_after_reset :
  cover property (psel && presetn && !presetn_before);

endmodule

// =============================================================================
// Binding
// =============================================================================

bind lps_csr lps_cover_apb u_cover_apb (
    .pclk   (pclk),
    .presetn(presetn),
    .rst_n  (rst_n),
    .psel   (psel),
    .pready (pready),
    .pslverr(pslverr)
);
