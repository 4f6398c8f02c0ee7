// =============================================================================
// lps_itm_pack_close.sv : closed cell queue and header seal
// =============================================================================

module lps_itm_pack_close
  import lps_pkg::PORT_W;
  import lps_pkg::CLASS_W;
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter  int unsigned V       = 256,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned ADDR_W  = $clog2(V),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PORT_W-1:0] card_port,

    input logic                  push_valid,
    input logic [CELL_W-1:HDR_W] push_payload,
    input logic [    ADDR_W-1:0] push_voq,
    input logic [CELL_SEQ_W-1:0] push_seq,
    input logic [    FILL_W-1:0] push_used,

    output logic              close_valid,
    input  logic              close_ready,
    output logic [CELL_W-1:0] close_cell,

    output logic                           closed,
    output logic [  VOQ_W-1:0]             closed_voq,
    output logic [COUNT_W-1:0]             count,
    output logic [  DEPTH-1:0]             busy,
    output logic [  DEPTH-1:0][ADDR_W-1:0] busy_voq
);

  // ===========================================================================
  // Queue
  // ===========================================================================

  typedef struct packed {
    logic [CELL_W-1:HDR_W] payload;
    logic [ADDR_W-1:0]     voq;
    logic [CELL_SEQ_W-1:0] seq;
    logic [FILL_W-1:0]     used;
  } entry_t;

  entry_t               entries  [DEPTH];
  entry_t               arriving;
  logic                 pop;
  logic   [COUNT_W-1:0] land;

  assign arriving = '{payload: push_payload, voq: push_voq, seq: push_seq, used: push_used};
  assign pop = close_valid && close_ready;
  assign land = count - COUNT_W'(pop);

  // Entry 0 is the output and the queue shifts down on a pop, so that the
  // cell to dram leaves a flop.
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_valid && land == COUNT_W'(i)) entries[i] <= arriving;
      else if (pop && i + 1 < DEPTH) entries[i] <= entries[(i+1)%DEPTH];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(push_valid) - COUNT_W'(pop);
    end
  end

  // ===========================================================================
  // Sealed cell
  // ===========================================================================

  lps_itm_cell_hdr_t header;
  lps_itm_cell_hdr_t sealed;
  logic [VOQ_W-1:0] voq;

  assign voq = VOQ_W'(entries[0].voq);

  always_comb begin
    header          = '0;
    header.source   = card_port;
    header.out_port = voq[VOQ_W-1:CLASS_W];
    header.tclass   = voq[CLASS_W-1:0];
    header.seq      = entries[0].seq;
    header.used     = entries[0].used;
  end

  assign sealed      = lps_itm_hdr_seal(header);
  assign close_valid = count != '0;
  assign close_cell  = {entries[0].payload, sealed};
  assign closed      = pop;
  assign closed_voq  = voq;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      busy[i]     = count > COUNT_W'(i);
      busy_voq[i] = entries[i].voq;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_no_overflow :
  assert property (push_valid |-> count != COUNT_W'(DEPTH) || pop);

  a_count_in_range :
  assert property (32'(count) <= DEPTH);

  a_close_stable :
  assert property (close_valid && !close_ready |=> close_valid && $stable(close_cell));
`endif

endmodule
