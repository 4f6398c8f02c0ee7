// =============================================================================
// lps_itm_link.sv : grant word checks, lock, delay line, ingress word
// =============================================================================

module lps_itm_link
  import lps_pkg::WORD_W;
  import lps_pkg::PHASE_W;
  import lps_pkg::COUNT_W;
  import lps_pkg::SEQ_W;
  import lps_pkg::CRC_W;
  import lps_pkg::VOQ_W;
  import lps_pkg::CLASS_W;
  import lps_pkg::lps_grant_t;
  import lps_pkg::lps_grant_word_t;
  import lps_pkg::lps_ingress_word_t;
  import lps_pkg::lps_crc16;
  import lps_pkg::lps_seal;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      PHASE_W-1:0] phase,
    input logic                     enable,
    input logic [GRANT_DELAY_W-1:0] grant_delay,
    input logic [              7:0] lock_loss,

    input  logic              grant_valid,
    input  logic [WORD_W-1:0] grant_word,
    output logic              ing_valid,
    output logic [WORD_W-1:0] ing_word,

    input logic [3:0][7:0] eg_freed,
    input logic [3:0]      eg_empty,
    input logic            eg_xoff,

    output lps_itm_grant_t   [      G-1:0] recv_grant,
    output lps_itm_grant_t   [      G-1:0] proc_grant,
    output lps_itm_voq_req_t               snap_req,
    input  logic             [COUNT_W-1:0] snap_count,
    input  lps_itm_record_t  [        1:0] record_head,
    output logic             [        1:0] record_pop,
    output lps_itm_grant_t   [        1:0] announce,

    output logic       locked,
    output logic       withholding,
    output logic       grant_crc,
    output logic       grant_seq,
    output logic       grant_missing,
    output logic       lock_lost,
    output logic [1:0] cell_announced
);

  localparam logic [PHASE_W-1:0] PH_CHECK = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] PH_BUILD = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] PH_SEAL = PHASE_W'(7);

  localparam int unsigned ROWS = CFG.delay_rows;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned WITHHOLD_W = $clog2(WITHHOLD_SLOTS) + 1;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned HISTORY = 3;

  // one delay line row, the upper word bits and the receipt flags
  typedef struct packed {
    logic [WORD_W-1:CRC_W] body;
    logic                  accepted;
    logic                  marker;    // accepted marker word
    logic [SEQ_W-1:0]      count;     // receive count of the slot
  } row_t;

  if (ROWS != 64 || DELAY_MAX >= ROWS) begin : g_bad_rows
    $error("lps_itm_link: the delay line must be one 64-row register file");
  end

  // ===========================================================================
  // Slot counters
  // ===========================================================================

  logic [SEQ_W-1:0] slot_count;
  logic [AGE_W-1:0] enabled_slots;
  logic             slot_enabled;
  logic             slot_end;

  assign slot_end = (phase == PH_SEAL);

  // The slot counter wraps with the receive count before the first lock and
  // addresses the delay line with its low bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count    <= '0;
      enabled_slots <= '0;
    end else if (slot_end) begin
      slot_count <= slot_count + 1'b1;
      if (slot_enabled && enabled_slots != '1) enabled_slots <= enabled_slots + 1'b1;
    end
  end

  // ===========================================================================
  // Grant word sample
  // ===========================================================================

  lps_grant_word_t rx_word;
  logic            rx_present;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_word      <= '0;
      rx_present   <= 1'b0;
      slot_enabled <= 1'b0;
    end else if (phase == PH_GRANT_SAMPLE) begin
      rx_word      <= grant_word;
      rx_present   <= grant_valid;
      slot_enabled <= enable;
    end
  end

  // ===========================================================================
  // Receipt checks and lock
  // ===========================================================================

  logic [     SEQ_W-1:0] recv_count;
  logic [           7:0] error_run;
  logic [WITHHOLD_W-1:0] withhold_left;
  logic                  slot_withheld;
  logic                  received;
  logic                  crc_good;
  logic                  good;
  logic                  take_marker;
  logic                  accept;
  logic                  seq_error;
  logic                  lose_lock;
  logic [           8:0] error_run_next;

  assign received       = slot_enabled && rx_present;
  assign crc_good       = (lps_crc16(rx_word[WORD_W-1:CRC_W]) == rx_word.crc);
  assign good           = received && crc_good && !slot_withheld;
  assign take_marker    = good && rx_word.marker;
  assign accept         = good && (rx_word.marker || (locked && rx_word.seq == recv_count));
  assign seq_error      = good && !rx_word.marker && locked && rx_word.seq != recv_count;
  assign error_run_next = {1'b0, error_run} + 9'd1;
  assign lose_lock      = seq_error && (error_run_next >= {1'b0, lock_loss});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_count <= '0;
      locked     <= 1'b0;
      error_run  <= '0;
    end else if (phase == PH_CHECK) begin
      if (take_marker) begin
        recv_count <= rx_word.seq;
        locked     <= 1'b1;
        error_run  <= '0;
      end else if (lose_lock) begin
        locked    <= 1'b0;
        error_run <= '0;
      end else if (seq_error) begin
        error_run <= error_run_next[7:0];
      end else if (accept) begin
        error_run <= '0;
      end
    end else if (slot_end) begin
      recv_count <= recv_count + 1'b1;
    end
  end

  // The last error is in slot s, and the ingress words of slots s + 1 to
  // s + 256 are withheld. withhold_left counts the slots still to withhold
  // after the current one, so the word built in this slot is sent only when
  // it is zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withhold_left <= '0;
      slot_withheld <= 1'b0;
    end else if (phase == PH_CHECK && lose_lock) begin
      withhold_left <= WITHHOLD_W'(WITHHOLD_SLOTS);
    end else if (slot_end) begin
      slot_withheld <= (withhold_left != '0);
      if (withhold_left != '0) withhold_left <= withhold_left - 1'b1;
    end
  end

  assign withholding = slot_withheld || (withhold_left != '0);

  // events and pending grants, one cycle in phase 2
  lps_grant_t [1:0] rx_grant;

  assign rx_grant = {rx_word.grant_a, rx_word.grant_b};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_crc     <= 1'b0;
      grant_seq     <= 1'b0;
      grant_missing <= 1'b0;
      lock_lost     <= 1'b0;
      recv_grant    <= '0;
    end else begin
      grant_crc     <= (phase == PH_CHECK) && received && !crc_good;
      grant_seq     <= (phase == PH_CHECK) && seq_error;
      grant_missing <= (phase == PH_CHECK) && slot_enabled && !rx_present;
      lock_lost     <= (phase == PH_CHECK) && lose_lock;
      for (int g = 0; g < G; g++) begin
        recv_grant[g].valid <= (phase == PH_CHECK) && accept && rx_grant[1-g].valid;
        recv_grant[g].voq   <= {rx_grant[1-g].out_port, rx_grant[1-g].tclass};
      end
    end
  end

  // ===========================================================================
  // Grant delay line
  // ===========================================================================

  row_t             write_row;
  row_t             read_row;
  row_t             idle_row;
  logic [ROW_W-1:0] read_addr;
  logic [SEQ_W-1:0] idle_count;
  logic             row_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row <= '0;
    end else if (phase == PH_CHECK) begin
      write_row.body     <= rx_word[WORD_W-1:CRC_W];
      write_row.accepted <= accept;
      write_row.marker   <= take_marker;
      write_row.count    <= take_marker ? rx_word.seq : recv_count;
    end
  end

  // row of slot t + 1 - D, with D at least 4 so never the row being written
  assign read_addr = slot_count[ROW_W-1:0] + ROW_W'(1) - ROW_W'(grant_delay);

  lps_ram_1r1w #(
      .DEPTH (ROWS),
      .data_t(row_t)
  ) u_delay_line (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (phase == PH_CHECK),
      .raddr(read_addr),
      .rdata(read_row),
      .we   (phase == PH_PENDING),
      .waddr(slot_count[ROW_W-1:0]),
      .wdata(write_row)
  );

  // A row holds a word only when its slot was enabled. Rows older than the
  // enable are never taken from the RAM, which is not reset and can hold rows
  // from before a core reset. Their receive count is the slot number, because
  // no lock can precede the enable.
  assign row_live   = slot_enabled && (enabled_slots >= AGE_W'(grant_delay - 1'b1));
  assign idle_count = slot_count + SEQ_W'(1) - SEQ_W'(grant_delay);
  assign idle_row   = '{body: '0, accepted: 1'b0, marker: 1'b0, count: idle_count};

  // ===========================================================================
  // Processed word
  // ===========================================================================

  row_t                   live_row;
  lps_grant_t [      1:0] proc_word_grant;
  logic                   proc_accepted;
  logic                   proc_marker;
  logic       [SEQ_W-1:0] proc_count;

  assign live_row        = row_live ? read_row : idle_row;
  assign proc_word_grant = {read_row.body[54:46], read_row.body[45:37]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_accepted <= 1'b0;
      proc_marker   <= 1'b0;
      proc_count    <= '0;
      proc_grant    <= '0;
    end else begin
      if (phase == PH_PENDING) begin
        proc_accepted <= live_row.accepted;
        proc_marker   <= live_row.marker;
        proc_count    <= live_row.count;
      end
      for (int g = 0; g < G; g++) begin
        proc_grant[g].valid <= (phase == PH_PENDING) && row_live && read_row.accepted &&
            proc_word_grant[1-g].valid;
        proc_grant[g].voq <= {proc_word_grant[1-g].out_port, proc_word_grant[1-g].tclass};
      end
    end
  end

  // applied status, cleared at the lock
  logic [HISTORY-1:0] history;
  logic               lock_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history   <= '0;
      lock_seen <= 1'b0;
    end else if (phase == PH_DEPART_A) begin
      if (proc_marker) begin
        history   <= HISTORY'(1);
        lock_seen <= 1'b1;
      end else begin
        history <= {history[HISTORY-2:0], proc_accepted};
      end
    end
  end

  // ===========================================================================
  // Snapshot and arrival records
  // ===========================================================================

  logic                  send;
  logic                  snap_inside;
  logic [1:0]            arr_count;
  logic [1:0][VOQ_W-1:0] arr_voq;

  assign snap_inside = (32'(proc_count[SEQ_W-1:CLASS_W]) < CFG.outputs);

  // The word built in this slot is sent when the slot saw the enable in
  // phase 0 and the next slot is not withheld.
  assign send = slot_enabled && (withhold_left == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_req <= '0;
    end else begin
      snap_req.valid <= (phase == PH_BUILD) && send && snap_inside;
      snap_req.voq   <= snap_inside ? proc_count : '0;
    end
  end

  // Pops read the queue head combinationally in phase 5, because a write
  // response accepted in phase 4 must still be counted.
  assign record_pop[0] = (phase == PH_ANNOUNCE) && send && record_head[0].valid;
  assign record_pop[1] = record_pop[0] && record_head[1].valid;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      announce[i].valid = record_pop[i];
      announce[i].voq   = record_head[i].voq;
    end
  end

  assign cell_announced = {1'b0, record_pop[0]} + {1'b0, record_pop[1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_count <= '0;
      arr_voq   <= '0;
    end else if (phase == PH_ANNOUNCE) begin
      arr_count  <= cell_announced;
      arr_voq[0] <= record_pop[0] ? record_head[0].voq : '0;
      arr_voq[1] <= record_pop[1] ? record_head[1].voq : '0;
    end
  end

  // ===========================================================================
  // Egress sample
  // ===========================================================================

  logic [COUNT_W-1:0] snap_value;
  logic [        7:0] egress_fc;
  logic               egress_empty;
  logic [        7:0] egress_fc_now;
  logic               egress_empty_now;

  if (G > 1) begin : g_credits
    logic unused_xoff;

    assign egress_fc_now    = eg_freed[proc_count[CLASS_W-1:0]];
    assign egress_empty_now = eg_empty[proc_count[CLASS_W-1:0]];
    assign unused_xoff      = eg_xoff;
  end else begin : g_xoff
    logic unused_credits;

    assign egress_fc_now    = {7'd0, eg_xoff};
    assign egress_empty_now = 1'b0;
    assign unused_credits   = ^{eg_freed, eg_empty};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_value   <= '0;
      egress_fc    <= '0;
      egress_empty <= 1'b0;
    end else if (phase == PH_EGRESS) begin
      snap_value   <= snap_inside ? snap_count : '0;
      egress_fc    <= egress_fc_now;
      egress_empty <= egress_empty_now;
    end
  end

  // ===========================================================================
  // Ingress word
  // ===========================================================================

  lps_ingress_word_t ing_body;

  always_comb begin
    ing_body              = '0;
    ing_body.seq          = proc_count;
    ing_body.arr_count    = arr_count;
    ing_body.arr0         = arr_voq[0];
    ing_body.arr1         = arr_voq[1];
    ing_body.snap_count   = snap_value;
    ing_body.status       = lock_seen ? history : '0;
    ing_body.egress_fc    = egress_fc;
    ing_body.egress_empty = egress_empty;
    ing_body.marker_echo  = proc_marker;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid <= 1'b0;
      ing_word  <= '0;
    end else begin
      ing_valid <= slot_end && send;
      if (slot_end && send) ing_word <= lps_seal(ing_body[WORD_W-1:CRC_W]);
    end
  end

  // reserved bits of the stored word, the CRC field before sealing, grant B
  // in ITM-IQ
  logic unused_row;

  assign unused_row = ^{live_row.body, read_row.body[63:55], read_row.body[36:16], ing_body.crc} ^
      (G > 1 ? 1'b0 : ^{rx_grant[0], proc_word_grant[0]});

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  logic [G-1:0] recv_valid;
  logic [G-1:0] proc_valid;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      recv_valid[g] = recv_grant[g].valid;
      proc_valid[g] = proc_grant[g].valid;
    end
  end

  // fixed phases
  a_ing_valid_phase :
  assert property (ing_valid |-> phase == PH_GRANT_SAMPLE && slot_enabled);

  a_recv_grant_phase :
  assert property (|recv_valid |-> phase == PH_PENDING);

  a_proc_grant_phase :
  assert property (|proc_valid |-> phase == PH_DEPART_A);

  a_pop_phase :
  assert property (|record_pop |-> phase == PH_ANNOUNCE && send);

  a_snap_phase :
  assert property (snap_req.valid |-> phase == PH_ANNOUNCE && send);

  a_events_phase :
  assert property ((grant_crc || grant_seq || grant_missing || lock_lost) |-> phase == PH_PENDING);

  // record queue handshake
  a_pop_in_order :
  assert property (record_pop[1] |-> record_pop[0]);

  a_pop_needs_record :
  assert property (record_pop[0] |-> record_head[0].valid);

  a_announce_with_pop :
  assert property (announce[0].valid == record_pop[0] && announce[1].valid == record_pop[1]);

  // word checks and lock
  a_delay_in_range :
  assert property (slot_enabled |-> 32'(grant_delay) >= DELAY_MIN && 32'(grant_delay) <= DELAY_MAX);

  a_delay_frozen :
  assert property (slot_enabled |=> $stable(grant_delay));

  a_lock_loss_nonzero :
  assert property (lock_loss != '0);

  a_no_lock_while_withholding :
  assert property (withholding |-> !locked);

  a_withhold_length :
  assert property (lock_lost |-> withhold_left == WITHHOLD_W'(WITHHOLD_SLOTS));

  a_withheld_not_accepted :
  assert property (phase == PH_CHECK && slot_withheld |-> !accept);

  a_receive_count_step :
  assert property (slot_end |=> recv_count == SEQ_W'($past(recv_count) + 1'b1));

  a_one_outcome :
  assert property (phase == PH_CHECK |-> !(accept && seq_error));

  a_unlocked_marker_only :
  assert property (phase == PH_CHECK && accept && !locked |-> rx_word.marker);

  // ingress word
  a_ing_word_sealed :
  assert property (ing_valid |-> ing_word[CRC_W-1:0] == lps_crc16(ing_word[WORD_W-1:CRC_W]));

  a_arrivals_zero_fill :
  assert property (ing_valid |-> (ing_word[55:54] != 2'd3) &&
      (ing_word[55:54] >= 2'd2 || ing_word[45:38] == '0) &&
      (ing_word[55:54] >= 2'd1 || ing_word[53:46] == '0));

  a_snap_inside :
  assert property (snap_req.valid |-> 32'(snap_req.voq[VOQ_W-1:CLASS_W]) < CFG.outputs);
`endif

endmodule
