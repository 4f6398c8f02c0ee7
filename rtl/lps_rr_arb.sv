// =============================================================================
// lps_rr_arb.sv : round-robin arbiter with a start mask
// =============================================================================

module lps_rr_arb #(
    parameter  int unsigned N       = 64,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    input  logic [      N-1:0] start_mask,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] index,
    output logic               valid
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // log-depth inclusive prefix OR, bit 0 first
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic logic [N-1:0] index_mask(input int unsigned bit_pos);
    logic [N-1:0] mask;
    for (int unsigned position = 0; position < N; position++) begin
      mask[position] = ((position >> bit_pos) & 1) != 0;
    end
    return mask;
  endfunction

  // ===========================================================================
  // First request in each half
  // ===========================================================================

  logic [N-1:0] req_ahead;
  logic [N-1:0] req_wrapped;
  logic [N-1:0] ahead_seen;
  logic [N-1:0] wrapped_seen;
  logic [N-1:0] ahead_first;
  logic [N-1:0] wrapped_first;

  assign req_ahead     = req & start_mask;
  assign req_wrapped   = req & ~start_mask;
  assign ahead_seen    = prefix_or(req_ahead);
  assign wrapped_seen  = prefix_or(req_wrapped);
  assign ahead_first   = req_ahead & ~(ahead_seen << 1);
  assign wrapped_first = req_wrapped & ~(wrapped_seen << 1);

  // ===========================================================================
  // Grant
  // ===========================================================================

  logic ahead_valid;

  assign ahead_valid = ahead_seen[N-1];
  assign grant       = ahead_valid ? ahead_first : wrapped_first;
  assign valid       = ahead_valid || wrapped_seen[N-1];

  // The index is reduced per half and muxed after, so the half select drives
  // a few bits instead of the whole one-hot vector.
  for (genvar b = 0; b < INDEX_W; b++) begin : g_index
    localparam logic [N-1:0] INDEX_MASK = index_mask(b);
    assign index[b] = ahead_valid ? |(ahead_first & INDEX_MASK) : |(wrapped_first & INDEX_MASK);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // requesters that come before the grant in the round-robin order
  logic [N-1:0] passed;

  assign passed = (grant & start_mask) != '0 ? start_mask & (grant - 1'b1)
                                              : start_mask | (grant - 1'b1);

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_grant_onehot :
  assert property ($onehot0(grant));

  a_grant_requested :
  assert property ((grant & ~req) == '0);

  a_valid_any_request :
  assert property (valid == (req != '0) && valid == (grant != '0));

  a_grant_first :
  assert property (valid |-> (req & passed) == '0);

  a_index_of_grant :
  assert property (valid |-> grant == N'(1) << index);
`endif

endmodule
