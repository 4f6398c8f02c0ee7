// =============================================================================
// lps_voq_prefetch.sv : history ring prefetch for one input
// =============================================================================

module lps_voq_prefetch
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    parameter  lps_cfg_t    CFG     = LPS_CFG_IQ64,
    parameter  type         grant_t = lps_grant_t,
    localparam int unsigned E       = CFG.engines
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic   [PHASE_W-1:0] phase,
    input  logic   [  SEQ_W-1:0] slot_seq,
    input  logic                 word_valid,
    input  logic   [  SEQ_W-1:0] word_first,
    input  logic   [  SEQ_W-1:0] word_seq,
    input  logic                 link_down,
    input  logic                 res_take,
    input  logic                 res_done,
    output logic                 res_ready,
    output grant_t [      E-1:0] res_grants,
    output logic                 ring_re,
    output logic                 ring_now,
    output logic   [  POS_W-1:0] ring_raddr,
    input  logic                 ring_grant,
    input  grant_t [      E-1:0] ring_rdata
);

  // ===========================================================================
  // Pointers
  // ===========================================================================

  typedef grant_t [E-1:0] record_t;

  logic                         synced;
  logic    [         SEQ_W-1:0] res_ptr;
  logic    [         SEQ_W-1:0] fetch_pos;
  logic    [PREFETCH_DEPTH-1:0] fetched;
  logic                         head_empty;
  record_t                      buffer     [PREFETCH_DEPTH];
  logic                         land_valid;
  logic    [    PREFETCH_W-1:0] land_slot;
  logic    [    PREFETCH_W-1:0] take_slot;
  logic                         take_empty;

  logic    [         SEQ_W-1:0] ahead;
  logic    [         SEQ_W-1:0] behind;
  logic                         departed;
  logic                         fetch;

  // Positions run ahead of the words so that a word after lost ones finds its
  // first records already fetched. A position is read only once its grant
  // word has left, which also keeps the read off the row written in phase 0.
  assign ahead      = fetch_pos - res_ptr;
  assign behind     = slot_seq - fetch_pos;
  assign departed   = !behind[SEQ_W-1] && !(phase == PH_TX_DRIVE && behind == '0);

  assign ring_re    = synced && !link_down && ahead < SEQ_W'(PREFETCH_DEPTH) && departed;
  assign ring_now   = behind == '0;
  assign ring_raddr = fetch_pos[POS_W-1:0];
  assign fetch      = ring_re && ring_grant;

  // The marker position carries no grants, so the echo word resolves it
  // without a ring read and can be picked in the cycle it arrives.
  assign res_ready  = synced ? head_empty || fetched[res_ptr[PREFETCH_W-1:0]] : word_valid;

  // ===========================================================================
  // Fetch and consume
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced     <= 1'b0;
      res_ptr    <= '0;
      fetch_pos  <= '0;
      fetched    <= '0;
      head_empty <= 1'b0;
    end else if (link_down) begin
      synced     <= 1'b0;
      fetched    <= '0;
      head_empty <= 1'b0;
    end else if (!synced) begin
      if (word_valid) begin
        synced     <= 1'b1;
        res_ptr    <= word_first + SEQ_W'(res_done);
        fetch_pos  <= word_first + 1'b1;
        fetched    <= '0;
        head_empty <= !res_done;
      end
    end else begin
      if (fetch) begin
        fetched[fetch_pos[PREFETCH_W-1:0]] <= 1'b1;
        fetch_pos                          <= fetch_pos + 1'b1;
      end
      if (res_done) begin
        fetched[res_ptr[PREFETCH_W-1:0]] <= 1'b0;
        res_ptr                          <= res_ptr + 1'b1;
        head_empty                       <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid <= 1'b0;
      land_slot  <= '0;
      take_slot  <= '0;
      take_empty <= 1'b0;
    end else begin
      land_valid <= fetch;
      land_slot  <= fetch_pos[PREFETCH_W-1:0];
      if (res_take) begin
        take_slot  <= res_ptr[PREFETCH_W-1:0];
        take_empty <= !synced || head_empty;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land_valid) buffer[land_slot] <= ring_rdata;
  end

  // A record is fetched at least one cycle before its pick, so it is in the
  // buffer by the bank read.
  assign res_grants = take_empty ? '0 : buffer[take_slot];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] cover_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cover_next <= '0;
    else if (word_valid) cover_next <= word_seq + 1'b1;
  end

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_take_ready :
  assert property (res_take |-> res_ready);

  a_done_taken :
  assert property (res_done |-> res_take);

  a_window :
  assert property (synced |-> ahead <= SEQ_W'(PREFETCH_DEPTH));

  a_words_contiguous :
  assert property (synced && word_valid && !link_down |-> word_first == cover_next);

  // the echo word opens a session and resolves the marker position alone
  a_session_echo :
  assert property (!synced && word_valid && !link_down |-> word_first == word_seq);
`endif

endmodule
