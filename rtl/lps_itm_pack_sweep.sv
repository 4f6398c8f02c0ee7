// =============================================================================
// lps_itm_pack_sweep.sv : flush sweep and close-rate bucket
// =============================================================================

module lps_itm_pack_sweep
  import lps_pkg::SLOT_W;
  import lps_pkg::PHASE_W;
  import lps_itm_pkg::*;
#(
    parameter  int unsigned V       = 256,
    parameter  int unsigned STAMP_W = SLOT_W + 1,
    localparam int unsigned ADDR_W  = $clog2(V)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  PHASE_W-1:0] phase,
    input logic [   SLOT_W-1:0] slot,
    input logic [  STAMP_W-1:0] stamp,
    input logic [TIMEOUT_W-1:0] flush_timeout,
    input logic [          7:0] bucket_rate,
    input logic [          7:0] bucket_depth,

    input logic [     V-1:0]              voq_open,
    input logic [     V-1:0][STAMP_W-1:0] voq_opened,
    input logic                           state_write,
    input logic [ADDR_W-1:0]              state_voq,

    output logic              cand_valid,
    output logic [ADDR_W-1:0] cand_voq,
    output logic              cand_live,
    input  logic              cand_pop,

    output logic token_ready,
    input  logic token_take
);

  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam logic [PHASE_W-1:0] PH_LAST = '1;

  // ===========================================================================
  // Close-rate bucket
  // ===========================================================================

  logic [7:0] tokens;
  logic [7:0] rate_count;
  logic       token_add;
  logic [8:0] token_kept;
  logic [8:0] token_spent;
  logic [7:0] tokens_kept;
  logic [7:0] tokens_spent;

  assign token_add = phase == PH_LAST && rate_count + 8'd1 >= bucket_rate;
  assign token_ready = tokens != '0;

  // The bucket is held to its depth, also when BUCKET.depth is lowered. Both
  // outcomes are formed ahead and the late take only selects.
  assign token_kept = {1'b0, tokens} + 9'(token_add);
  assign token_spent = token_kept - 9'd1;
  assign tokens_kept = token_kept > {1'b0, bucket_depth} ? bucket_depth : token_kept[7:0];
  assign tokens_spent = token_spent > {1'b0, bucket_depth} ? bucket_depth : token_spent[7:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens     <= '0;
      rate_count <= '0;
    end else begin
      if (phase == PH_LAST) rate_count <= token_add ? '0 : rate_count + 8'd1;

      tokens <= token_take ? tokens_spent : tokens_kept;
    end
  end

  // ===========================================================================
  // Visit
  // ===========================================================================

  // The visited entry is registered first and its age checked a cycle later.
  // A cell that closes in between is caught again when it is served.

  logic [ ADDR_W-1:0] visit_voq;
  logic               visit_open;
  logic [STAMP_W-1:0] visit_opened;
  logic [STAMP_W-1:0] visit_stamp;
  logic [      V-1:0] queued;
  logic               expired;

  assign expired = visit_open && visit_stamp - visit_opened >= STAMP_W'(flush_timeout) &&
                   !queued[visit_voq];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_voq    <= '0;
      visit_open   <= 1'b0;
      visit_opened <= '0;
      visit_stamp  <= '0;
    end else begin
      visit_voq    <= ADDR_W'({slot, phase});
      visit_open   <= voq_open[ADDR_W'({slot, phase})];
      visit_opened <= voq_opened[ADDR_W'({slot, phase})];
      visit_stamp  <= stamp;
    end
  end

  // ===========================================================================
  // Expired VOQ queue
  // ===========================================================================

  logic [ ADDR_W-1:0] fifo     [V];
  logic [ ADDR_W-1:0] head;
  logic [ ADDR_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic [ ADDR_W-1:0] head_voq;
  logic               head_ok;
  logic               live_now;

  always_ff @(posedge clk) begin
    if (expired) fifo[tail] <= visit_voq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head   <= '0;
      tail   <= '0;
      count  <= '0;
      queued <= '0;
    end else begin
      head  <= head + ADDR_W'(cand_pop);
      tail  <= tail + ADDR_W'(expired);
      count <= count + COUNT_W'(expired) - COUNT_W'(cand_pop);
      if (cand_pop) queued[cand_voq] <= 1'b0;
      if (expired) queued[visit_voq] <= 1'b1;
    end
  end

  // ===========================================================================
  // Head check
  // ===========================================================================

  // The head is read, checked and offered in three steps. An offer is dropped
  // when the head moved or its entry was written while it was checked.
  assign live_now = voq_open[head_voq] && stamp - voq_opened[head_voq] >= STAMP_W'(flush_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_voq   <= '0;
      head_ok    <= 1'b0;
      cand_valid <= 1'b0;
      cand_voq   <= '0;
      cand_live  <= 1'b0;
    end else begin
      head_voq   <= fifo[head];
      head_ok    <= count != '0 && !cand_pop;
      cand_valid <= head_ok && !cand_pop && !(state_write && state_voq == head_voq);
      cand_voq   <= head_voq;
      cand_live  <= live_now;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_fifo_no_overflow :
  assert property (expired |-> 32'(count) < V || cand_pop);

  a_pop_only_offer :
  assert property (cand_pop |-> cand_valid && queued[cand_voq]);

  a_token_available :
  assert property (token_take |-> token_ready);
`endif

endmodule
