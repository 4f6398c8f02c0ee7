// =============================================================================
// lps_itm_pack_close.sv : closed cell queue and header seal
// =============================================================================

module lps_itm_pack_close
  import lps_pkg::PORT_W;
  import lps_pkg::CLASS_W;
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter  int unsigned V      = 256,
    localparam int unsigned ADDR_W = $clog2(V)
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

    output logic                         closed,
    output logic [VOQ_W-1:0]             closed_voq,
    output logic [      1:0]             count,
    output logic [      1:0]             busy,
    output logic [      1:0][ADDR_W-1:0] busy_voq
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

  entry_t entries  [2];
  entry_t arriving;
  logic   pop;

  assign arriving = '{payload: push_payload, voq: push_voq, seq: push_seq, used: push_used};
  assign pop = close_valid && close_ready;

  // Entry 0 is the output. A push lands in entry 0 when it is empty or
  // leaving, and in entry 1 otherwise.
  always_ff @(posedge clk) begin
    if (pop && count == 2'd2) entries[0] <= entries[1];
    else if (push_valid && (count == 2'd0 || (count == 2'd1 && pop))) entries[0] <= arriving;

    if (push_valid && ((count == 2'd1 && !pop) || (count == 2'd2 && pop))) entries[1] <= arriving;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + 2'(push_valid) - 2'(pop);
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
  assign busy        = {count == 2'd2, count != '0};
  assign busy_voq    = {entries[1].voq, entries[0].voq};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_no_overflow :
  assert property (push_valid |-> count != 2'd2 || pop);

  a_count_in_range :
  assert property (count <= 2'd2);

  a_close_stable :
  assert property (close_valid && !close_ready |=> close_valid && $stable(close_cell));
`endif

endmodule
