// =============================================================================
// lps_itm_qm_records.sv : arrival record queue
// =============================================================================

module lps_itm_qm_records
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        push_valid,
    input  logic            [VOQ_W-1:0] push_voq,
    output logic                        room,
    output lps_itm_record_t [      1:0] head,
    input  logic            [      1:0] pop
);

  localparam int unsigned DEPTH = CFG.record_depth;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned OCCUPANCY_W = $clog2(DEPTH + 1);

  if (DEPTH != 1 << INDEX_W) begin : g_bad_depth
    $error("lps_itm_qm_records: record_depth must be a power of two");
  end

  logic [VOQ_W-1:0] entries[DEPTH];
  logic [INDEX_W-1:0] rd;
  logic [INDEX_W-1:0] wr;
  logic [OCCUPANCY_W-1:0] count;
  logic [OCCUPANCY_W-1:0] popped;

  assign popped = OCCUPANCY_W'(pop[0]) + OCCUPANCY_W'(pop[1]);

  // ===========================================================================
  // Queue
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd    <= '0;
      wr    <= '0;
      count <= '0;
    end else begin
      wr    <= wr + INDEX_W'(push_valid);
      rd    <= rd + INDEX_W'(popped);
      count <= count + OCCUPANCY_W'(push_valid) - popped;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) entries[wr] <= push_voq;
  end

  // Room ignores a pop of the same cycle, so bready never depends on the link.
  assign room = count != OCCUPANCY_W'(DEPTH);

  assign head[0].valid = count != '0;
  assign head[0].voq = entries[rd];
  assign head[1].valid = count > OCCUPANCY_W'(1);
  assign head[1].voq = entries[rd+1'b1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_push_room :
  assert property (push_valid |-> room);

  a_pop_order :
  assert property (pop[1] |-> pop[0]);

  a_pop_held :
  assert property (pop != '0 |-> popped <= count);
`endif

endmodule
