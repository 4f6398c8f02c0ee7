// =============================================================================
// lps_itm_qm_pointers.sv : per-VOQ tail and fetch cell pointers
// =============================================================================

module lps_itm_qm_pointers
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG   = LPS_ITM_CFG_IQ,
    localparam int unsigned  V     = CFG.outputs * CFG.classes,
    localparam int unsigned  IDX_W = $clog2(V)
) (
    input logic clk,
    input logic rst_n,

    input  logic         [VOQ_W-1:0] head_voq,
    output lps_itm_loc_t             head_tail,
    output logic                     head_wait,

    input logic                      place,
    input lps_itm_loc_t              place_loc,
    input logic                      place_handoff,
    input logic         [PAGE_W-1:0] handoff_page,

    input  logic                     floc_go,
    input  logic         [VOQ_W-1:0] floc_voq,
    output lps_itm_loc_t             floc_at,
    output logic                     floc_last,
    output logic                     floc_at_tail,
    output logic                     floc_wait,
    input  logic                     same_handoff,

    input logic              follow_done,
    input logic [ VOQ_W-1:0] follow_voq,
    input logic [PAGE_W-1:0] follow_next
);

  localparam logic [CELL_IDX_W-1:0] LAST_INDEX = CELL_IDX_W'(PAGE_CELLS - 1);

  lps_itm_loc_t [V-1:0] tail;
  lps_itm_loc_t [V-1:0] fetch;
  logic         [V-1:0] fetch_wait;

  lps_itm_loc_t [V-1:0] tail_next;
  lps_itm_loc_t [V-1:0] fetch_next;
  logic         [V-1:0] fetch_wait_next;

  // ===========================================================================
  // Reads
  // ===========================================================================

  // VOQs above the build's outputs never reach the unit, so the index is
  // taken from the low bits.
  assign head_tail    = tail[head_voq[IDX_W-1:0]];
  assign head_wait    = fetch_wait[head_voq[IDX_W-1:0]];
  assign floc_at      = fetch[floc_voq[IDX_W-1:0]];
  assign floc_last    = floc_at.index == LAST_INDEX;
  assign floc_at_tail = tail[floc_voq[IDX_W-1:0]].page == floc_at.page;
  assign floc_wait    = fetch_wait[floc_voq[IDX_W-1:0]];

  // ===========================================================================
  // Update
  // ===========================================================================

  always_comb begin
    for (int v = 0; v < V; v++) begin
      tail_next[v]       = tail[v];
      fetch_next[v]      = fetch[v];
      fetch_wait_next[v] = fetch_wait[v];

      if (place && head_voq == VOQ_W'(v)) begin
        tail_next[v].page  = place_loc.page;
        tail_next[v].index = place_loc.index + 1'b1;
        if (place_handoff) begin
          fetch_next[v].page  = handoff_page;
          fetch_next[v].index = '0;
          fetch_wait_next[v]  = 1'b0;
        end
      end

      if (floc_go && floc_voq == VOQ_W'(v)) begin
        if (!floc_last) begin
          fetch_next[v].index = floc_at.index + 1'b1;
        end else if (floc_at_tail && !same_handoff) begin
          fetch_next[v].index = '0;
          fetch_wait_next[v]  = 1'b1;
        end
      end

      if (follow_done && follow_voq == VOQ_W'(v)) begin
        fetch_next[v].page  = follow_next;
        fetch_next[v].index = '0;
      end
    end
  end

  // An empty VOQ starts with its fetch pointer waiting for the first page.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail       <= '0;
      fetch      <= '0;
      fetch_wait <= '1;
    end else begin
      tail       <= tail_next;
      fetch      <= fetch_next;
      fetch_wait <= fetch_wait_next;
    end
  end

endmodule
