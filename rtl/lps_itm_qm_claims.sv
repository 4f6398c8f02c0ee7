// =============================================================================
// lps_itm_qm_claims.sv : per-VOQ cell claims and their admission reads
// =============================================================================

module lps_itm_qm_claims
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG   = LPS_ITM_CFG_IQ,
    localparam int unsigned  V     = CFG.outputs * CFG.classes,
    localparam int unsigned  G     = CFG.grants,
    localparam int unsigned  IDX_W = $clog2(V)
) (
    input logic clk,
    input logic rst_n,

    input logic                               end_valid,
    input logic             [      IDX_W-1:0] end_voq,
    input logic             [PKT_CELLS_W-1:0] end_cells,
    input lps_itm_release_t [          G-1:0] release_cell,

    input  logic [  IDX_W-1:0] read_voq,
    output logic [CELLS_W-1:0] read_claim,

    input logic                   admit,
    input logic [      IDX_W-1:0] admit_voq,
    input logic [PKT_CELLS_W-1:0] admit_cells,

    input  logic [  IDX_W-1:0] window_voq,
    output logic [CELLS_W-1:0] window_claim
);

  localparam int unsigned DELTA_W = PKT_CELLS_W + 2;  // signed change of C_v in one cycle

  logic [V-1:0][CELLS_W-1:0] cells;
  logic [V-1:0][CELLS_W-1:0] cells_step;
  logic [V-1:0][CELLS_W-1:0] cells_next;
  logic [V-1:0][DELTA_W-1:0] cells_delta;

  // ===========================================================================
  // Changes of the cycle
  // ===========================================================================

  always_comb begin
    for (int v = 0; v < V; v++) begin
      cells_delta[v] = '0;
      if (end_valid && end_voq == IDX_W'(v)) begin
        cells_delta[v] = cells_delta[v] - DELTA_W'(end_cells);
      end
      for (int g = 0; g < G; g++) begin
        if (release_cell[g].valid && release_cell[g].voq == VOQ_W'(v)) begin
          cells_delta[v] = cells_delta[v] - 1'b1;
        end
      end
    end
  end

  // The admitted VOQ takes its claim in the answer cycle from one shared adder,
  // with its other changes of the cycle folded in.
  logic [CELLS_W-1:0] claim_next;
  logic [DELTA_W-1:0] admit_delta;

  assign admit_delta = cells_delta[admit_voq];
  assign claim_next = cells[admit_voq] + CELLS_W'(admit_cells) +
                      {{(CELLS_W - DELTA_W) {admit_delta[DELTA_W-1]}}, admit_delta};

  always_comb begin
    for (int v = 0; v < V; v++) begin
      cells_step[v] = cells[v] + {{(CELLS_W - DELTA_W) {cells_delta[v][DELTA_W-1]}}, cells_delta[v]};
      cells_next[v] = admit && admit_voq == IDX_W'(v) ? claim_next : cells_step[v];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells <= '0;
    end else begin
      cells <= cells_next;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // the request sees the changes of its own cycle
  assign read_claim   = cells_step[read_voq];
  assign window_claim = cells[window_voq];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  for (genvar g = 0; g < G; g++) begin : g_release_checks
    a_release_claimed :
    assert property (release_cell[g].valid |-> cells[release_cell[g].voq[IDX_W-1:0]] != '0);
  end
`endif

endmodule
