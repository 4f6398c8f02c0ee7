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

    output logic pkt_accepted,
    output logic drop_meta,
    output logic drop_not_ready,
    output logic drop_admission,
    output logic aborted
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned DEPTH = 8;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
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

  typedef struct packed {
    logic [VOQ_W-1:0] voq;
    logic [PKT_LEN_W-1:0] length;
  } meta_entry_t;

  // ===========================================================================
  // Input checks
  // ===========================================================================

  in_state_e                 in_state;
  logic                      running;
  logic      [          1:0] start_age;
  logic                      take;
  logic                      start;
  logic                      meta_bad;
  logic                      not_ready;
  logic                      keep_start;
  logic                      push;
  logic      [  COUNT_W-1:0] beat_count;

  logic      [    VOQ_W-1:0] pkt_voq;
  logic      [PKT_LEN_W-1:0] pkt_length;
  logic      [PKT_LEN_W-1:0] remaining;
  logic                      overrun;

  // A start beat is held off for two cycles after the one before it, and only
  // while no packet is open, so that body beats are never stalled by it.
  assign pkt_ready = running && !(in_state == IN_IDLE && start_age != 2'd2) &&
                     (in_state == IN_DROP || beat_count < COUNT_W'(DEPTH));

  assign take = pkt_valid && pkt_ready;
  assign start = take && in_state == IN_IDLE && pkt_beat.sop;

  assign meta_bad = 32'(pkt_beat.meta.out_port) >= CFG.outputs ||
                    32'(pkt_beat.meta.length) < PKT_LEN_MIN ||
                    32'(pkt_beat.meta.length) > PKT_LEN_MAX;
  assign not_ready = !enable || !ready;
  assign keep_start = start && !meta_bad && !not_ready;
  assign push = keep_start || (take && in_state == IN_KEEP);

  // ===========================================================================
  // Byte count and trimming
  // ===========================================================================

  logic [  BYTES_W-1:0] beat_bytes;
  logic [PKT_LEN_W-1:0] remaining_in;
  logic [  BYTES_W-1:0] keep_bytes;
  logic                 overrun_next;
  logic [PKT_LEN_W-1:0] remaining_next;
  logic                 beat_aborted;

  assign beat_bytes   = pkt_beat.eop ? FULL_BEAT - BYTES_W'(pkt_beat.empty) : FULL_BEAT;
  assign remaining_in = keep_start ? pkt_beat.meta.length : remaining;

  always_comb begin
    if (PKT_LEN_W'(beat_bytes) > remaining_in) begin
      keep_bytes   = BYTES_W'(remaining_in);
      overrun_next = 1'b1;
    end else begin
      keep_bytes   = beat_bytes;
      overrun_next = !keep_start && overrun;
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
      pkt_voq        <= '0;
      pkt_length     <= '0;
      remaining      <= '0;
      overrun        <= 1'b0;
      drop_meta      <= 1'b0;
      drop_not_ready <= 1'b0;
    end else begin
      running        <= 1'b1;
      drop_meta      <= start && meta_bad;
      drop_not_ready <= start && !meta_bad && not_ready;

      if (start) start_age <= '0;
      else if (start_age != 2'd2) start_age <= start_age + 1'b1;

      if (keep_start) begin
        pkt_voq    <= {pkt_beat.meta.out_port, pkt_beat.meta.tclass};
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
  // Beat queue
  // ===========================================================================

  pack_beat_t               beat_queue[DEPTH];
  pack_beat_t               arriving;
  logic       [INDEX_W-1:0] beat_head;
  logic       [INDEX_W-1:0] beat_tail;
  logic                     pop;

  always_comb begin
    arriving         = '0;
    arriving.data    = pkt_beat.data;
    arriving.sop     = keep_start;
    arriving.eop     = pkt_beat.eop;
    arriving.bytes   = keep_bytes;
    arriving.aborted = beat_aborted;
    arriving.voq     = keep_start ? {pkt_beat.meta.out_port, pkt_beat.meta.tclass} : pkt_voq;
    arriving.length  = keep_start ? pkt_beat.meta.length : pkt_length;
  end

  always_ff @(posedge clk) begin
    if (push) beat_queue[beat_tail] <= arriving;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_head  <= '0;
      beat_tail  <= '0;
      beat_count <= '0;
    end else begin
      beat_head  <= beat_head + INDEX_W'(pop);
      beat_tail  <= beat_tail + INDEX_W'(push);
      beat_count <= beat_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ===========================================================================
  // Admission requests
  // ===========================================================================

  meta_entry_t               meta_queue     [DEPTH];
  meta_entry_t               meta_head;
  logic        [INDEX_W-1:0] meta_rd;
  logic        [INDEX_W-1:0] meta_wr;
  logic        [COUNT_W-1:0] meta_count;
  logic                      ask;
  logic                      pkt_open;
  logic                      end_taken;
  logic                      decision_held;
  logic                      decision_admit;
  logic                      decision_ready;
  logic                      decision_now;
  logic                      consume;

  assign meta_head = meta_queue[meta_rd];

  // The packer reports the end of a packet in the cycle it takes the end
  // beat, so a request issued from that cycle on sees the returned claim.
  assign end_taken = pack_valid && pack_ready && pack_beat.eop;

  assign decision_ready = decision_held || adm_rsp.valid;
  assign decision_now = decision_held ? decision_admit : adm_rsp.admit;

  // One request is in flight at a time, none goes out while an admitted
  // packet has not ended, and at most one answer waits for its start beat.
  assign ask = meta_count != '0 && !adm_req.valid &&
               (!(pkt_open || (adm_rsp.valid && adm_rsp.admit)) || end_taken) &&
               !(decision_ready && !consume);

  always_ff @(posedge clk) begin
    if (keep_start) meta_queue[meta_wr] <= '{voq: arriving.voq, length: pkt_beat.meta.length};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_rd        <= '0;
      meta_wr        <= '0;
      meta_count     <= '0;
      adm_req        <= '0;
      pkt_open       <= 1'b0;
      decision_held  <= 1'b0;
      decision_admit <= 1'b0;
    end else begin
      meta_rd       <= meta_rd + INDEX_W'(ask);
      meta_wr       <= meta_wr + INDEX_W'(keep_start);
      meta_count    <= meta_count + COUNT_W'(keep_start) - COUNT_W'(ask);

      adm_req.valid <= ask;
      if (ask) begin
        adm_req.voq   <= meta_head.voq;
        adm_req.cells <= lps_itm_pkt_cells(meta_head.length);
        adm_req.pages <= lps_itm_pkt_pages(lps_itm_pkt_cells(meta_head.length));
      end

      pkt_open <= (pkt_open || (adm_rsp.valid && adm_rsp.admit)) && !end_taken;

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
  pack_beat_t head_beat;
  logic       head_valid;
  logic       head_start;

  assign head_beat = beat_queue[beat_head];
  assign head_valid = beat_count != '0;
  assign head_start = head_valid && out_state == OUT_IDLE && head_beat.sop && decision_ready;

  assign consume = head_start && (!decision_now || pack_ready);

  always_comb begin
    pack_beat       = head_beat;
    pack_beat.cells = adm_req.cells;
    pack_beat.pages = adm_req.pages;
  end

  assign pack_valid = head_valid && (out_state == OUT_FORWARD || (head_start && decision_now));

  always_comb begin
    pop = 1'b0;
    unique case (out_state)
      OUT_IDLE:    pop = head_start && (!decision_now || pack_ready);
      OUT_FORWARD: pop = head_valid && pack_ready;
      OUT_DISCARD: pop = head_valid;
      default:     pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state <= OUT_IDLE;
    end else if (pop) begin
      if (head_beat.eop) out_state <= OUT_IDLE;
      else if (out_state == OUT_IDLE) out_state <= decision_now ? OUT_FORWARD : OUT_DISCARD;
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

  a_queue_no_overflow :
  assert property (push |-> beat_count < COUNT_W'(DEPTH));

  a_meta_no_overflow :
  assert property (keep_start |-> meta_count < COUNT_W'(DEPTH));

  a_pack_stable :
  assert property (pack_valid && !pack_ready |=> pack_valid && $stable(pack_beat));

  a_adm_req_pulse :
  assert property (adm_req.valid |=> !adm_req.valid);

  a_adm_rsp_answers :
  assert property (adm_rsp.valid |-> $past(adm_req.valid));

  a_one_packet_open :
  assert property (adm_req.valid |-> !pkt_open);

  a_bytes_in_range :
  assert property (pack_valid |-> 32'(pack_beat.bytes) <= BEAT_BYTES);

  a_start_not_empty :
  assert property (pack_valid && pack_beat.sop |-> pack_beat.bytes != '0);
`endif

endmodule
