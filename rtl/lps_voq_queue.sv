// =============================================================================
// lps_voq_queue.sv : per-input operation queue and window sequencer
// =============================================================================

module lps_voq_queue
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    parameter  lps_cfg_t    CFG      = LPS_CFG_IQ64,
    parameter  type         rx_ops_t = lps_rx_ops_t,
    localparam int unsigned E        = CFG.engines
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic         [PHASE_W-1:0] phase,
    input  rx_ops_t                    rx_ops,
    input  logic                       link_down,
    input  logic                       res_ready,
    output logic                       queue_full,
    output logic                       res_take,
    output logic                       res_done,
    output lps_word_op_t               word_op
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned DEPTH = CFG.op_queue_words;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned OCCUPANCY_W = $clog2(DEPTH + 1);
  localparam int unsigned RES_USED_W = $clog2(RES_CAP + 1);
  localparam logic [SLOT_CYCLES-1:0] PICK = window_pick_phases(E);
  localparam logic [PHASE_W-1:0] PICK_LAST = window_last_pick(E);

  typedef struct packed {
    logic [SEQ_W:0]     res_left;
    logic               res_part;
    logic [SEQ_W-1:0]   seq;
    logic [2:0]         status;
    logic               snap_pending;
    logic [COUNT_W-1:0] snap_count;
    logic [1:0]         arr_left;
    lps_arrival_t       arr_next;
    lps_arrival_t       arr_last;
  } word_t;

  // ===========================================================================
  // Queue storage
  // ===========================================================================

  word_t                   words     [DEPTH];
  word_t                   arriving;
  logic  [    INDEX_W-1:0] head;
  logic  [    INDEX_W-1:0] tail;
  logic  [OCCUPANCY_W-1:0] occupancy;
  logic  [ RES_USED_W-1:0] res_used;

  always_comb begin
    arriving.res_left     = rx_ops.res_valid ? {1'b0, rx_ops.seq - rx_ops.res_first} + 1'b1 : '0;
    arriving.res_part     = 1'b0;
    arriving.seq          = rx_ops.seq;
    arriving.status       = rx_ops.status;
    arriving.snap_pending = 1'b1;
    arriving.snap_count   = rx_ops.snap_count;
    arriving.arr_left     = rx_ops.arr_count;
    arriving.arr_next     = rx_ops.arr0;
    arriving.arr_last     = rx_ops.arr1;
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic                            pick_phase;
  logic                            bypass;
  logic                            head_valid;
  word_t                           head_word;
  word_t                           head_next;
  lps_word_op_e                    head_kind;
  logic          [        SEQ_W:0] res_age;
  lps_res_kind_e                   res_kind;
  logic          [ RES_USED_W-1:0] res_used_now;
  logic                            res_allowed;
  logic          [      VOQ_W-1:0] pick_voq;
  logic                            issue;
  logic                            word_done;
  logic                            pop;
  logic                            push;
  logic          [OCCUPANCY_W-1:0] occupancy_next;

  // An empty queue serves the word arriving in the first pick phase directly,
  // so that a word after lost ones can still use all six picks.
  assign pick_phase = PICK[phase];
  assign bypass     = occupancy == '0 && rx_ops.valid;
  assign head_valid = (occupancy != '0 || bypass) && !link_down;
  assign head_word  = occupancy != '0 ? words[head] : arriving;

  always_comb begin
    if (head_word.res_left != '0) head_kind = WORD_RESOLVE;
    else if (head_word.snap_pending) head_kind = WORD_SNAPSHOT;
    else head_kind = WORD_ARRIVAL;
  end

  // resolution by the age of the position, seq - x
  assign res_age = head_word.res_left - 1'b1;

  always_comb begin
    if (res_age > (SEQ_W + 1)'(2)) res_kind = RES_AMBIGUOUS;
    else if (head_word.status[res_age[1:0]]) res_kind = RES_APPLIED;
    else res_kind = RES_MISSED;
  end

  assign res_used_now = phase == PH_PICK_FIRST ? '0 : res_used;

  // In CIOQ2 grant B of a position may fall into the next window.
  assign res_allowed = head_word.res_part || res_used_now < RES_USED_W'(RES_CAP);

  assign issue = pick_phase && head_valid &&
                 (head_kind != WORD_RESOLVE || (res_allowed && res_ready));

  always_comb begin
    head_next = head_word;
    unique case (head_kind)
      WORD_RESOLVE: begin
        if (E > 1 && !head_word.res_part) begin
          head_next.res_part = 1'b1;
        end else begin
          head_next.res_part = 1'b0;
          head_next.res_left = head_word.res_left - 1'b1;
        end
      end
      WORD_SNAPSHOT: head_next.snap_pending = 1'b0;
      default: begin
        head_next.arr_left = head_word.arr_left - 1'b1;
        head_next.arr_next = head_word.arr_last;
      end
    endcase
  end

  assign word_done = head_next.res_left == '0 && !head_next.snap_pending &&
                     head_next.arr_left == '0;

  assign pick_voq = head_kind == WORD_SNAPSHOT ? head_word.seq :
                    {head_word.arr_next.out_port, head_word.arr_next.tclass};

  assign res_take = issue && head_kind == WORD_RESOLVE;
  assign res_done = res_take && (E == 1 || head_word.res_part);

  // ===========================================================================
  // Queue update
  // ===========================================================================

  assign pop = issue && word_done && occupancy != '0;
  assign push = rx_ops.valid && !link_down && !(bypass && issue && word_done);
  assign occupancy_next = occupancy + OCCUPANCY_W'(push) - OCCUPANCY_W'(pop);

  always_ff @(posedge clk) begin
    if (issue && !word_done && occupancy != '0) words[head] <= head_next;
    if (push) words[tail] <= bypass && issue ? head_next : arriving;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= '0;
      tail       <= '0;
      occupancy  <= '0;
      res_used   <= '0;
      queue_full <= 1'b0;
    end else if (link_down) begin
      head       <= '0;
      tail       <= '0;
      occupancy  <= '0;
      res_used   <= '0;
      queue_full <= 1'b0;
    end else begin
      head      <= head + INDEX_W'(pop);
      tail      <= tail + INDEX_W'(push);
      occupancy <= occupancy_next;
      res_used  <= res_used_now + RES_USED_W'(res_take && !head_word.res_part);

      // the queue is final after the last pick, ahead of the next word
      if (phase == PICK_LAST) queue_full <= occupancy_next == OCCUPANCY_W'(DEPTH);
    end
  end

  // ===========================================================================
  // Picked operation
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_op <= '0;
    end else begin
      word_op.valid <= issue;
      word_op.kind <= head_kind;
      word_op.voq <= pick_voq;
      word_op.snap_count <= head_word.snap_count;
      word_op.res_kind <= res_kind;
      word_op.res_part <= head_word.res_part;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // cycle after the last pick of the window, and of its first half in CIOQ2
  localparam logic [SLOT_CYCLES-1:0] HALF_END = E == 1 ? 8'b0000_0001 : 8'b0010_0010;

  logic             stall;
  logic             half_stalled;
  logic             servable;
  logic             served_any;
  logic [SEQ_W-1:0] served_seq;
  logic [SEQ_W-1:0] seq_step;
  logic             resolved_any;
  logic [SEQ_W-1:0] resolved_pos;
  logic [SEQ_W-1:0] position;

  // A pick lost to a missing ring entry is harmless only when the half window
  // would have ended without it.
  assign stall = pick_phase && head_valid && head_kind == WORD_RESOLVE && res_allowed && !res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_stalled <= 1'b0;
    else if (link_down) half_stalled <= 1'b0;
    else half_stalled <= (half_stalled && !HALF_END[phase]) || stall;
  end

  assign servable = occupancy != '0 &&
                    (head_kind != WORD_RESOLVE || head_word.res_part ||
                     res_used < RES_USED_W'(RES_CAP));

  // served words and resolved positions, tracked apart from the queue
  assign position = head_word.seq - SEQ_W'(res_age);
  assign seq_step = head_word.seq - served_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_any   <= 1'b0;
      served_seq   <= '0;
      resolved_any <= 1'b0;
      resolved_pos <= '0;
    end else if (link_down) begin
      served_any   <= 1'b0;
      resolved_any <= 1'b0;
    end else if (issue) begin
      served_any <= 1'b1;
      served_seq <= head_word.seq;
      if (res_done) begin
        resolved_any <= 1'b1;
        resolved_pos <= position;
      end
    end
  end

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_ops_phase :
  assert property (rx_ops.valid |-> phase == PH_RX_OPS);

  a_ops_arrivals :
  assert property (rx_ops.valid |-> rx_ops.arr_count <= 2'd2);

  a_queue_overflow :
  assert property (rx_ops.valid && !link_down |-> occupancy < OCCUPANCY_W'(DEPTH));

  a_queue_full_stable :
  assert property (!(phase inside {PH_RX_OPS, PICK_LAST}) |=> $stable(queue_full));

  a_window_complete :
  assert property (HALF_END[phase] |-> !(half_stalled && servable));

  a_res_cap :
  assert property (res_used <= RES_USED_W'(RES_CAP));

  a_words_in_order :
  assert property (issue && served_any |-> !seq_step[SEQ_W-1]);

  a_positions_in_order :
  assert property (res_done && resolved_any |-> position == resolved_pos + 1'b1);
`endif

endmodule
