// =============================================================================
// lps_itm_qm_counts.sv : per-VOQ held cells, pages and open cursors
// =============================================================================

module lps_itm_qm_counts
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

    input  logic             open_valid,
    input  logic [VOQ_W-1:0] open_voq,
    output logic             page_take,
    input  logic             close_valid,
    input  logic [VOQ_W-1:0] close_voq,

    input lps_itm_release_t [G-1:0] release_cell,

    output logic [V-1:0] voq_held,

    input  logic [  IDX_W-1:0] window_voq,
    output logic [PAGES_W-1:0] window_pages
);

  localparam int unsigned STEP_W = 3;  // signed step of a held or page count

  logic [         V-1:0][   CELLS_W-1:0] held;
  logic [         V-1:0][   PAGES_W-1:0] pages;
  logic [         V-1:0][CELL_IDX_W-1:0] cursor;

  logic [         V-1:0][   CELLS_W-1:0] held_next;
  logic [         V-1:0][   PAGES_W-1:0] pages_next;
  logic [         V-1:0][CELL_IDX_W-1:0] cursor_next;
  logic [         V-1:0][    STEP_W-1:0] held_step;
  logic [         V-1:0][    STEP_W-1:0] pages_step;

  // ===========================================================================
  // Opens
  // ===========================================================================

  // An open reaches the counts a cycle late, to keep the packer's take off
  // the per-VOQ adders. A cell opening at index 0 takes a page out of the
  // reservation, and the open of the last cycle is added to the cursor read.
  logic                                  last_open;
  logic [     VOQ_W-1:0]                 last_voq;
  logic                                  open_take;
  logic [CELL_IDX_W-1:0]                 open_index;

  assign open_index = cursor[open_voq[IDX_W-1:0]] + CELL_IDX_W'(last_open && last_voq == open_voq);
  assign open_take  = open_valid && open_index == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_open <= 1'b0;
      last_voq  <= '0;
      page_take <= 1'b0;
    end else begin
      last_open <= open_valid;
      last_voq  <= open_voq;
      page_take <= open_take;
    end
  end

  // ===========================================================================
  // Update
  // ===========================================================================

  // small signed steps first, then one adder per count
  always_comb begin
    for (int v = 0; v < V; v++) begin
      held_step[v]   = '0;
      pages_step[v]  = '0;
      cursor_next[v] = cursor[v];

      if (close_valid && close_voq == VOQ_W'(v)) begin
        held_step[v] = held_step[v] + 1'b1;
      end
      if (last_open && last_voq == VOQ_W'(v)) begin
        cursor_next[v] = cursor[v] + 1'b1;
        if (page_take) pages_step[v] = pages_step[v] + 1'b1;
      end
      for (int g = 0; g < G; g++) begin
        if (release_cell[g].valid && release_cell[g].voq == VOQ_W'(v)) begin
          held_step[v] = held_step[v] - 1'b1;
          if (release_cell[g].page_free) pages_step[v] = pages_step[v] - 1'b1;
        end
      end

      held_next[v]  = held[v] + {{(CELLS_W - STEP_W) {held_step[v][STEP_W-1]}}, held_step[v]};
      pages_next[v] = pages[v] + {{(PAGES_W - STEP_W) {pages_step[v][STEP_W-1]}}, pages_step[v]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held   <= '0;
      pages  <= '0;
      cursor <= '0;
    end else begin
      held   <= held_next;
      pages  <= pages_next;
      cursor <= cursor_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_held <= '0;
    end else begin
      for (int v = 0; v < V; v++) voq_held[v] <= held_next[v] != '0;
    end
  end

  assign window_pages = pages[window_voq];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  for (genvar g = 0; g < G; g++) begin : g_release_checks
    a_release_held :
    assert property (release_cell[g].valid |-> held[release_cell[g].voq[IDX_W-1:0]] != '0);

    a_release_page_held :
    assert property (release_cell[g].valid && release_cell[g].page_free |->
                     pages[release_cell[g].voq[IDX_W-1:0]] != '0);
  end
`endif

endmodule
