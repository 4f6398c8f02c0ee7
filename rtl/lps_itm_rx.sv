// =============================================================================
// lps_itm_rx.sv : packet input, metadata checks and cell claims
// =============================================================================

module lps_itm_rx
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG         = LPS_ITM_CFG_IQ,
    parameter type          pkt_beat_t  = lps_itm_pkt_beat_t,
    parameter type          pack_beat_t = lps_itm_pack_beat_t,
    parameter type          adm_req_t   = lps_itm_adm_req_t,
    parameter type          adm_rsp_t   = lps_itm_adm_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic ready,

    input  logic      pkt_valid,
    output logic      pkt_ready,
    input  pkt_beat_t pkt_beat,

    output adm_req_t adm_req,
    input  adm_rsp_t adm_rsp,

    output logic       pack_valid,
    input  logic       pack_ready,
    output pack_beat_t pack_beat,

    output logic                        pkt_accepted,
    output logic                        drop_meta,
    output logic                        drop_not_ready,
    output logic                        drop_admission,
    output logic                        aborted,
    output logic [lps_pkg::CLASS_W-1:0] event_class,
    output logic [       PKT_LEN_W-1:0] event_length
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [BYTES_W-1:0] FULL_BEAT = BYTES_W'(BEAT_BYTES);

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_KEEP,
    IN_DROP
  } in_state_e;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_FORWARD,
    OUT_DISCARD
  } out_state_e;

  // ===========================================================================
  // Cell and page claim
  // ===========================================================================

  // Same result as lps_itm_pkt_cells, formed from one row of threshold
  // compares, because it is on the path from the input port to qm.
  function automatic logic [PKT_CELLS_W-1:0] claim_cells(input logic [PKT_LEN_W-1:0] length);
    logic [PKT_CELLS_MAX:0] above;
    logic [PKT_CELLS_W-1:0] cells;
    for (int k = 0; k < PKT_CELLS_MAX; k++) above[k] = 32'(length) > k * SEG_DATA_MAX;
    above[PKT_CELLS_MAX] = 1'b0;
    cells = '0;
    for (int c = 1; c <= PKT_CELLS_MAX; c++) begin
      if (above[c-1] && !above[c]) cells = cells | PKT_CELLS_W'(c);
    end
    return cells;
  endfunction

  // ===========================================================================
  // Input checks
  // ===========================================================================

  in_state_e                   in_state;
  logic                        running;
  logic      [            1:0] start_age;
  logic                        take;
  logic                        start;
  logic                        meta_bad;
  logic                        not_ready;
  logic                        keep_start;
  logic                        push;
  logic                        pop;
  logic                        handed;
  logic                        end_leaving;
  logic                        pop_early;
  logic                        flow_room;
  logic                        owed;
  logic                        start_clear;
  logic      [      VOQ_W-1:0] start_voq;
  logic      [PKT_CELLS_W-1:0] start_cells;

  logic      [      VOQ_W-1:0] pkt_voq;
  logic      [  PKT_LEN_W-1:0] pkt_length;
  logic      [  PKT_LEN_W-1:0] remaining;
  logic                        overrun;

  // A start beat is taken only once every beat of the packet before it has
  // left for the packer, so that its admission is decided in the next cycle
  // against that packet's end. A beat is taken only into an empty beat
  // register or one that leaves in the same cycle, so no backlog is left to
  // hold the next start beat once the write buffer has room again.
  assign start_clear = !owed || end_leaving;
  assign pkt_ready = running &&
                     (in_state == IN_IDLE ? start_age == 2'd2 && start_clear :
                      in_state == IN_DROP || flow_room);

  assign take = pkt_valid && pkt_ready;
  assign start = take && in_state == IN_IDLE && pkt_beat.sop;

  assign meta_bad = 32'(pkt_beat.meta.out_port) >= CFG.outputs ||
                    32'(pkt_beat.meta.length) < PKT_LEN_MIN ||
                    32'(pkt_beat.meta.length) > PKT_LEN_MAX;
  assign not_ready = !enable || !ready;
  assign keep_start = start && !meta_bad && !not_ready;
  assign push = keep_start || (take && in_state == IN_KEEP);

  assign start_voq = {pkt_beat.meta.out_port, pkt_beat.meta.tclass};
  assign start_cells = claim_cells(pkt_beat.meta.length);

  // ===========================================================================
  // Byte count and trimming
  // ===========================================================================

  logic                 at_start;
  logic [  BYTES_W-1:0] beat_bytes;
  logic [PKT_LEN_W-1:0] remaining_in;
  logic [  BYTES_W-1:0] keep_bytes;
  logic                 overrun_next;
  logic [PKT_LEN_W-1:0] remaining_next;
  logic                 beat_aborted;

  // The beat is read as a start beat from the state alone, so that pkt_ready
  // only enables the results below.
  assign at_start     = in_state == IN_IDLE;
  assign beat_bytes   = pkt_beat.eop ? FULL_BEAT - BYTES_W'(pkt_beat.empty) : FULL_BEAT;
  assign remaining_in = at_start ? pkt_beat.meta.length : remaining;

  always_comb begin
    if (PKT_LEN_W'(beat_bytes) > remaining_in) begin
      keep_bytes   = BYTES_W'(remaining_in);
      overrun_next = 1'b1;
    end else begin
      keep_bytes   = beat_bytes;
      overrun_next = !at_start && overrun;
    end
  end

  assign remaining_next = remaining_in - PKT_LEN_W'(keep_bytes);
  assign beat_aborted   = pkt_beat.eop && (pkt_beat.err || overrun_next || remaining_next != '0);

  // ===========================================================================
  // Input state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running        <= 1'b0;
      in_state       <= IN_IDLE;
      start_age      <= 2'd2;
      owed           <= 1'b0;
      pkt_voq        <= '0;
      pkt_length     <= '0;
      remaining      <= '0;
      overrun        <= 1'b0;
      drop_meta      <= 1'b0;
      drop_not_ready <= 1'b0;
      event_class    <= '0;
      event_length   <= '0;
    end else begin
      running        <= 1'b1;
      drop_meta      <= start && meta_bad;
      drop_not_ready <= start && !meta_bad && not_ready;
      owed           <= (owed && !handed) || keep_start;

      // class and length field of the packet counted by the events
      if (start) begin
        event_class  <= pkt_beat.meta.tclass;
        event_length <= pkt_beat.meta.length;
      end

      if (start) start_age <= '0;
      else if (start_age != 2'd2) start_age <= start_age + 1'b1;

      if (keep_start) begin
        pkt_voq    <= start_voq;
        pkt_length <= pkt_beat.meta.length;
      end

      if (push) begin
        remaining <= remaining_next;
        overrun   <= overrun_next;
      end

      if (take) begin
        unique case (in_state)
          IN_IDLE: begin
            if (start && !pkt_beat.eop) in_state <= keep_start ? IN_KEEP : IN_DROP;
          end
          default: begin
            if (pkt_beat.eop) in_state <= IN_IDLE;
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Beat register
  // ===========================================================================

  pack_beat_t arriving;
  pack_beat_t head_beat;
  logic       head_valid;

  always_comb begin
    arriving         = '0;
    arriving.data    = pkt_beat.data;
    arriving.sop     = at_start;
    arriving.eop     = pkt_beat.eop;
    arriving.bytes   = keep_bytes;
    arriving.aborted = beat_aborted;
    arriving.voq     = at_start ? start_voq : pkt_voq;
    arriving.length  = at_start ? pkt_beat.meta.length : pkt_length;
  end

  always_ff @(posedge clk) begin
    if (push) head_beat <= arriving;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= push || (head_valid && !pop);
    end
  end

  // ===========================================================================
  // Admission requests
  // ===========================================================================

  logic                   decision_held;
  logic                   decision_admit;
  logic                   decision_ready;
  logic                   decision_now;
  logic [PKT_CELLS_W-1:0] decision_cells;
  logic [PKT_PAGES_W-1:0] decision_pages;
  logic                   consume;

  // The request leaves with the start beat. The packet before it has handed
  // its end beat to the packer by then, and qm counts that end first.
  always_comb begin
    adm_req       = '0;
    adm_req.valid = keep_start;
    adm_req.voq   = start_voq;
    adm_req.cells = start_cells;
    adm_req.pages = lps_itm_pkt_pages(start_cells);
  end

  assign decision_ready = decision_held || adm_rsp.valid;
  assign decision_now   = decision_held ? decision_admit : adm_rsp.admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_held  <= 1'b0;
      decision_admit <= 1'b0;
      decision_cells <= '0;
      decision_pages <= '0;
    end else begin
      if (keep_start) begin
        decision_cells <= adm_req.cells;
        decision_pages <= adm_req.pages;
      end

      if (consume) decision_held <= 1'b0;
      else if (adm_rsp.valid) decision_held <= 1'b1;
      if (adm_rsp.valid) decision_admit <= adm_rsp.admit;
    end
  end

  assign pkt_accepted   = adm_rsp.valid && adm_rsp.admit;
  assign drop_admission = adm_rsp.valid && !adm_rsp.admit;

  // ===========================================================================
  // Beats to the packer
  // ===========================================================================

  out_state_e out_state;
  logic       head_start;
  logic       start_sent;

  // A start beat never follows a start beat directly, because the packer
  // writes the cell register of the previous VOQ back in that cycle.
  assign head_start = head_valid && out_state == OUT_IDLE && head_beat.sop && decision_ready &&
                      !start_sent;

  assign consume = head_start && (!decision_now || pack_ready);

  always_comb begin
    pack_beat       = head_beat;
    pack_beat.cells = decision_cells;
    pack_beat.pages = decision_pages;
  end

  assign pack_valid = head_valid && (out_state == OUT_FORWARD || (head_start && decision_now));

  always_comb begin
    pop = 1'b0;
    unique case (out_state)
      OUT_IDLE:    pop = consume;
      OUT_FORWARD: pop = head_valid && pack_ready;
      OUT_DISCARD: pop = head_valid;
      default:     pop = 1'b0;
    endcase
  end

  // The answer of qm is kept off pkt_ready, so a start beat answered in this
  // cycle is counted as leaving only while the packer is ready for it.
  assign handed = pop && head_beat.eop;
  assign pop_early = head_valid && (out_state == OUT_DISCARD || (out_state == OUT_FORWARD && pack_ready) ||
                                    (out_state == OUT_IDLE && !start_sent &&
                                     ((decision_held && !decision_admit) || pack_ready)));
  assign flow_room = !head_valid || pop_early;
  assign end_leaving = pop_early && head_beat.eop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state  <= OUT_IDLE;
      start_sent <= 1'b0;
    end else begin
      start_sent <= pack_valid && pack_ready && pack_beat.sop;
      if (pop) begin
        if (head_beat.eop) out_state <= OUT_IDLE;
        else if (out_state == OUT_IDLE) out_state <= decision_now ? OUT_FORWARD : OUT_DISCARD;
      end
    end
  end

  assign aborted = pack_valid && pack_ready && pack_beat.eop && pack_beat.aborted;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_start_spacing :
  assert property (start |=> !start ##1 !start);

  a_push_room :
  assert property (push |-> !head_valid || pop);

  a_pop_foreseen :
  assert property (pop_early |-> pop);

  a_answer_due :
  assert property (head_valid && out_state == OUT_IDLE && !decision_held |->
                   adm_rsp.valid || !head_beat.sop);

  a_start_alone :
  assert property (keep_start |-> !head_valid || handed);

  a_claim_cells :
  assert property (keep_start |-> start_cells == lps_itm_pkt_cells(pkt_beat.meta.length));

  a_pack_stable :
  assert property (pack_valid && !pack_ready |=> pack_valid && $stable(pack_beat));

  a_adm_rsp_answers :
  assert property (adm_rsp.valid |-> $past(adm_req.valid));

  a_decided_in_time :
  assert property (keep_start |=> adm_rsp.valid);

  a_start_decided :
  assert property (keep_start |=> head_valid && head_beat.sop);

  a_starts_apart :
  assert property (pack_valid && pack_ready && pack_beat.sop |=> !(pack_valid && pack_beat.sop));

  a_bytes_in_range :
  assert property (pack_valid |-> 32'(pack_beat.bytes) <= BEAT_BYTES);

  a_start_not_empty :
  assert property (pack_valid && pack_beat.sop |-> pack_beat.bytes != '0);
`endif

endmodule
