// =============================================================================
// lps_slot_timer.sv : slot phase and slot number counter
// =============================================================================

module lps_slot_timer
  import lps_pkg::*;
#(
    parameter int unsigned SLOT_BITS = SLOT_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic [  PHASE_W-1:0] phase,
    output logic [SLOT_BITS-1:0] slot
);

  localparam logic [PHASE_W-1:0] PH_LAST = PHASE_W'(SLOT_CYCLES - 1);

  if (SLOT_CYCLES != 1 << PHASE_W) begin : g_bad_phase_width
    $error("lps_slot_timer: the phase counter must wrap at the slot length");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      slot  <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (phase == PH_LAST) slot <= slot + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_phase_step :
  assert property (1'b1 |=> phase == PHASE_W'($past(phase) + 1'b1));

  a_slot_step_on_wrap :
  assert property (phase == PH_LAST |=> phase == '0 && slot == SLOT_BITS'($past(slot) + 1'b1));

  a_slot_hold :
  assert property (phase != PH_LAST |=> slot == $past(slot));
`endif

endmodule
