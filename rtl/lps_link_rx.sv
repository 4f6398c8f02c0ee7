// =============================================================================
// lps_link_rx.sv : ingress control link receiver, one port
// =============================================================================

module lps_link_rx
  import lps_pkg::*;
#(
    parameter lps_cfg_t CFG      = LPS_CFG_IQ64,
    parameter type      rx_ops_t = lps_rx_ops_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic             [PHASE_W-1:0] phase,
    input  logic             [ SLOT_W-1:0] slot,
    input  logic                           rx_valid,
    input  logic             [ WORD_W-1:0] rx_word,
    input  lps_global_cfg_t                global_cfg,
    input  lps_port_cfg_t                  port_cfg,
    input  logic             [  RTT_W-1:0] rtt_max,
    input  logic                           hold,
    input  logic                           queue_full,
    output rx_ops_t                        ops,
    output lps_link_t                      link,
    output lps_port_events_t               events
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [PHASE_W-1:0] PH_RX_CHECK = 3'd1;

  localparam int unsigned HOLD_SLOTS = 64;
  localparam int unsigned HOLD_W = $clog2(HOLD_SLOTS + 1);
  localparam int unsigned MARKER_SLOTS = 128;
  localparam int unsigned AGE_LIMIT = 120;
  localparam int unsigned THRESH_W = 8;

  localparam bit FC_CREDITS = CFG.engines > 1;

  // ===========================================================================
  // Control copies
  // ===========================================================================

  // Each receiver registers its own copy of the shared controls, to avoid one
  // register of lps_csr or lps_align driving logic in all 64 receivers. The
  // state machine reads them in phase 1, and R and its pending flag only
  // change at the end of phase 7, so the copies give the same result there.
  logic [THRESH_W-1:0] up_setting;
  logic [THRESH_W-1:0] down_setting;
  logic [THRESH_W-1:0] window_setting;
  logic                force_down;
  logic                rtt_hold;
  logic [   RTT_W-1:0] rtt_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_setting     <= '0;
      down_setting   <= '0;
      window_setting <= '0;
      force_down     <= 1'b0;
      rtt_hold       <= 1'b1;
      rtt_limit      <= RTT_W'(CFG.max_rtt);
    end else begin
      up_setting     <= global_cfg.up_thresh;
      down_setting   <= global_cfg.down_thresh;
      window_setting <= global_cfg.down_window;
      force_down     <= port_cfg.force_down;
      rtt_hold       <= hold;
      rtt_limit      <= rtt_max;
    end
  end

  // ===========================================================================
  // Word sampling
  // ===========================================================================

  logic                           sampled_valid;
  logic              [WORD_W-1:0] sampled_word;
  lps_ingress_word_t              word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_valid <= 1'b0;
      sampled_word  <= '0;
    end else if (phase == PH_RX_SAMPLE) begin
      sampled_valid <= rx_valid;
      sampled_word  <= rx_word;
    end
  end

  assign word = lps_ingress_word_t'(sampled_word);

  // ===========================================================================
  // Link registers
  // ===========================================================================

  lps_link_state_e                state;
  logic                           link_up;
  logic            [  HOLD_W-1:0] hold_slots;
  logic            [THRESH_W-1:0] train_count;
  logic            [   SEQ_W-1:0] train_seq;
  logic            [   SEQ_W-1:0] marker_seq;
  logic            [   RTT_W-1:0] marker_wait;
  logic                           marker_req;
  logic            [   RTT_W-1:0] rtt;
  logic            [ DELAY_W-1:0] delay;
  logic            [   SEQ_W-1:0] first_uncovered;
  logic            [THRESH_W-1:0] bad_count;
  logic            [THRESH_W-1:0] window_left;
  logic            [THRESH_W-1:0] good_run;
  logic                           suspect;
  logic                           xoff;
  logic                           fc_valid;
  logic            [         7:0] egress_fc;
  logic                           egress_empty;
  logic            [ CLASS_W-1:0] fc_class;
  logic                           went_down;

  // ===========================================================================
  // Word checks (phase 1)
  // ===========================================================================

  logic                           crc_ok;
  logic                           records_bad;
  logic                           fc_bits_bad;
  logic                           range_bad;
  logic                           word_clean;
  logic            [   SEQ_W-1:0] slot_seq;
  logic            [   SEQ_W-1:0] expected_seq;
  logic                           seq_ok;
  logic                           up_good;
  logic                           echo_word;

  function automatic logic arrival_bad(input lps_arrival_t arrival);
    return 32'(arrival.out_port) >= CFG.ports || 32'(arrival.tclass) >= CFG.classes;
  endfunction

  assign crc_ok = lps_crc16(sampled_word[WORD_W-1:CRC_W]) == word.crc;

  always_comb begin
    unique case (word.arr_count)
      2'd0:    records_bad = word.arr0 != '0 || word.arr1 != '0;
      2'd1:    records_bad = arrival_bad(word.arr0) || word.arr1 != '0;
      2'd2:    records_bad = arrival_bad(word.arr0) || arrival_bad(word.arr1);
      default: records_bad = 1'b1;
    endcase
  end

  // IQ64 carries XOFF alone in the flow-control field
  assign fc_bits_bad = !FC_CREDITS && (word.egress_fc[7:1] != '0 || word.egress_empty);
  assign range_bad = records_bad || fc_bits_bad;
  assign word_clean = sampled_valid && crc_ok && !range_bad && !word.marker_echo;

  assign slot_seq = slot[SEQ_W-1:0];
  assign expected_seq = slot_seq - SEQ_W'(rtt);
  assign seq_ok = word.seq == expected_seq;
  assign up_good = word_clean && seq_ok;

  assign echo_word = sampled_valid && crc_ok && !range_bad && word.marker_echo &&
                     word.seq == marker_seq;

  // ===========================================================================
  // Thresholds, window and ring age
  // ===========================================================================

  logic [THRESH_W-1:0] up_threshold;
  logic [THRESH_W-1:0] down_threshold;
  logic [THRESH_W-1:0] down_window;
  logic [  THRESH_W:0] train_run;
  logic                train_done;
  logic                window_open;
  logic [THRESH_W-1:0] bad_before;
  logic                bad_reaches;
  logic [   SEQ_W-1:0] age_stale;
  logic [   SEQ_W-1:0] age_fresh;
  logic                aged_stale;
  logic                aged_fresh;

  assign up_threshold = up_setting == '0 ? THRESH_W'(1) : up_setting;
  assign down_threshold = down_setting == '0 ? THRESH_W'(1) : down_setting;
  assign down_window = window_setting == '0 ? THRESH_W'(1) : window_setting;

  // a word out of sequence starts a new run
  assign train_run = train_count != '0 && word.seq == train_seq + 1'b1 ?
                     {1'b0, train_count} + 1'b1 : (THRESH_W + 1)'(1);
  assign train_done = train_run >= {1'b0, up_threshold};

  assign window_open = bad_count != '0 && window_left != '0;
  assign bad_before = window_open ? bad_count : '0;
  assign bad_reaches = {1'b0, bad_before} + 1'b1 >= {1'b0, down_threshold};

  // Ages of 128 and up mean that the first uncovered position has not departed
  // yet (r = 0), so only 120 to 127 force the link down.
  assign age_stale = slot_seq - first_uncovered;
  assign age_fresh = slot_seq - word.seq - 1'b1;
  assign aged_stale = age_stale >= SEQ_W'(AGE_LIMIT) && !age_stale[SEQ_W-1];
  assign aged_fresh = age_fresh >= SEQ_W'(AGE_LIMIT) && !age_fresh[SEQ_W-1];

  // ===========================================================================
  // RTT check
  // ===========================================================================

  logic [RTT_W:0] rtt_margin;
  logic           rtt_in_range;

  assign rtt_margin   = {1'b0, rtt_limit} - {1'b0, marker_wait};
  assign rtt_in_range = rtt_margin[RTT_W:DELAY_W] == '0;

  // ===========================================================================
  // Link state machine
  // ===========================================================================

  logic                           held;
  logic                           checked;
  logic                           accept;
  logic                           up_bad;
  logic                           aged;
  logic                           emit;
  logic                           leave_up;
  logic                           forced_down;
  logic                           rtt_error;
  lps_link_state_e                state_next;
  logic            [  HOLD_W-1:0] hold_slots_next;
  logic            [THRESH_W-1:0] train_count_next;
  logic            [   SEQ_W-1:0] marker_seq_next;
  logic            [   RTT_W-1:0] marker_wait_next;
  logic                           marker_req_next;
  logic            [   RTT_W-1:0] rtt_next;
  logic            [ DELAY_W-1:0] delay_next;
  logic            [   SEQ_W-1:0] uncovered_next;
  logic            [THRESH_W-1:0] bad_count_next;
  logic            [THRESH_W-1:0] window_left_next;

  // A pending change of R takes an up link down too, because the change waits
  // for every port to stay out of LINK_UP.
  assign held    = force_down || rtt_hold;
  assign checked = state == LINK_UP && !held;
  assign accept  = up_good && !queue_full;
  assign up_bad  = checked && !accept;
  assign aged    = accept ? aged_fresh : aged_stale;

  // marker_wait is 0 in the departure slot of the marker, so it equals r when
  // the echo is sampled. first_uncovered is set to the marker position at the
  // request, which lets the echo word resolve exactly that position.
  always_comb begin
    state_next       = state;
    hold_slots_next  = hold_slots;
    train_count_next = train_count;
    marker_seq_next  = marker_seq;
    marker_wait_next = marker_wait;
    marker_req_next  = 1'b0;
    rtt_next         = rtt;
    delay_next       = delay;
    uncovered_next   = first_uncovered;
    bad_count_next   = '0;
    window_left_next = '0;
    emit             = 1'b0;
    leave_up         = 1'b0;
    forced_down      = 1'b0;
    rtt_error        = 1'b0;

    unique case (state)
      LINK_DOWN, LINK_RTT_ERR: begin
        if (hold_slots != HOLD_W'(HOLD_SLOTS)) hold_slots_next = hold_slots + 1'b1;
        if (hold_slots >= HOLD_W'(HOLD_SLOTS - 1) && !held) begin
          state_next       = LINK_TRAIN;
          train_count_next = '0;
        end
      end

      LINK_TRAIN: begin
        if (held) begin
          state_next      = LINK_DOWN;
          hold_slots_next = '0;
        end else if (!word_clean) begin
          train_count_next = '0;
        end else if (train_done) begin
          state_next       = LINK_MARKER;
          marker_req_next  = 1'b1;
          marker_seq_next  = slot_seq + 1'b1;
          marker_wait_next = '0;
          uncovered_next   = slot_seq + 1'b1;
        end else begin
          train_count_next = train_run[THRESH_W-1:0];
        end
      end

      LINK_MARKER: begin
        if (held) begin
          state_next      = LINK_DOWN;
          hold_slots_next = '0;
        end else if (echo_word) begin
          rtt_next = marker_wait;
          if (rtt_in_range) begin
            state_next     = LINK_UP;
            delay_next     = rtt_margin[DELAY_W-1:0];
            uncovered_next = word.seq + 1'b1;
            emit           = 1'b1;
          end else begin
            state_next      = LINK_RTT_ERR;
            hold_slots_next = '0;
            rtt_error       = 1'b1;
          end
        end else if (marker_wait == RTT_W'(MARKER_SLOTS - 1)) begin
          marker_req_next  = 1'b1;
          marker_seq_next  = slot_seq + 1'b1;
          marker_wait_next = '0;
          uncovered_next   = slot_seq + 1'b1;
        end else begin
          marker_wait_next = marker_wait + 1'b1;
        end
      end

      LINK_UP: begin
        if (up_bad) begin
          bad_count_next   = bad_before + 1'b1;
          window_left_next = window_open ? window_left - 1'b1 : down_window - 1'b1;
        end else if (window_open) begin
          bad_count_next   = bad_count;
          window_left_next = window_left - 1'b1;
        end

        if (held || (up_bad && bad_reaches) || aged) begin
          state_next       = LINK_DOWN;
          hold_slots_next  = '0;
          bad_count_next   = '0;
          window_left_next = '0;
          leave_up         = 1'b1;
          forced_down      = held ? force_down : !(up_bad && bad_reaches);
        end else if (accept) begin
          uncovered_next = word.seq + 1'b1;
          emit           = 1'b1;
        end
      end

      default: begin
        state_next      = LINK_DOWN;
        hold_slots_next = '0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= LINK_DOWN;
      link_up         <= 1'b0;
      hold_slots      <= '0;
      train_count     <= '0;
      train_seq       <= '0;
      marker_seq      <= '0;
      marker_wait     <= '0;
      marker_req      <= 1'b0;
      rtt             <= '0;
      delay           <= '0;
      first_uncovered <= '0;
      bad_count       <= '0;
      window_left     <= '0;
    end else if (phase == PH_RX_CHECK) begin
      state           <= state_next;
      link_up         <= state_next == LINK_UP;
      hold_slots      <= hold_slots_next;
      train_count     <= train_count_next;
      train_seq       <= word.seq;
      marker_seq      <= marker_seq_next;
      marker_wait     <= marker_wait_next;
      marker_req      <= marker_req_next;
      rtt             <= rtt_next;
      delay           <= delay_next;
      first_uncovered <= uncovered_next;
      bad_count       <= bad_count_next;
      window_left     <= window_left_next;
    end
  end

  // ===========================================================================
  // Suspect flag and flow control
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_run     <= '0;
      suspect      <= 1'b0;
      xoff         <= 1'b0;
      fc_valid     <= 1'b0;
      egress_fc    <= '0;
      egress_empty <= 1'b0;
      fc_class     <= '0;
    end else if (phase == PH_RX_CHECK) begin
      if (up_bad) begin
        suspect  <= 1'b1;
        good_run <= '0;
      end else if (emit) begin
        if (good_run == '1) suspect <= 1'b0;
        else good_run <= good_run + 1'b1;
      end

      if (leave_up) xoff <= 1'b0;
      else if (emit) xoff <= !FC_CREDITS && word.egress_fc[0];

      fc_valid <= emit;
      if (emit) begin
        egress_fc    <= word.egress_fc;
        egress_empty <= word.egress_empty;
        fc_class     <= word.seq[CLASS_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Operations and event pulses (phase 2)
  // ===========================================================================

  // Check order is CRC, range, sequence. A good word dropped on a full queue
  // counts as a range error.
  logic crc_fail;
  logic range_fail;
  logic seq_fail;

  assign crc_fail = checked && sampled_valid && !crc_ok;
  assign range_fail = checked && sampled_valid && crc_ok &&
                      (range_bad || word.marker_echo || (seq_ok && queue_full));
  assign seq_fail   = checked && (!sampled_valid || (crc_ok && !range_bad &&
                      !word.marker_echo && !seq_ok));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops       <= '0;
      events    <= '0;
      went_down <= 1'b0;
    end else if (phase == PH_RX_CHECK) begin
      ops.valid          <= emit;
      ops.seq            <= word.seq;
      ops.res_valid      <= emit;
      ops.res_first      <= first_uncovered;
      ops.status         <= word.status;
      ops.snap_count     <= word.snap_count;
      ops.arr_count      <= word.arr_count;
      ops.arr0           <= word.arr0;
      ops.arr1           <= word.arr1;

      events.crc_err     <= crc_fail;
      events.range_err   <= range_fail;
      events.seq_err     <= seq_fail;
      events.link_down   <= leave_up;
      events.missed      <= 1'b0;
      events.ambiguous   <= 1'b0;
      events.forced_down <= forced_down;
      events.rtt_err     <= rtt_error;

      went_down          <= leave_up;
    end else begin
      ops.valid <= 1'b0;
      events    <= '0;
      went_down <= 1'b0;
    end
  end

  // ===========================================================================
  // Link view
  // ===========================================================================

  always_comb begin
    link              = '0;
    link.state        = state;
    link.up           = link_up;
    link.went_down    = went_down;
    link.suspect      = suspect;
    link.rtt          = rtt;
    link.delay        = delay;
    link.fc_valid     = fc_valid;
    link.egress_fc    = egress_fc;
    link.egress_empty = egress_empty;
    link.fc_class     = fc_class;
    link.xoff         = xoff;
    link.marker_req   = marker_req;
  end

  logic unused_inputs;
  assign unused_inputs = ^{slot[SLOT_W-1:SEQ_W], global_cfg.enable, global_cfg.rtt_max,
                           global_cfg.credit_cap, port_cfg.enable, port_cfg.quantum};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  lps_link_t link_levels;

  always_comb begin
    link_levels           = link;
    link_levels.went_down = 1'b0;
  end

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_ops_phase :
  assert property (ops.valid |-> phase == PH_RX_OPS && link.up);

  a_ops_span :
  assert property (ops.valid |-> SEQ_W'(ops.seq - ops.res_first) < SEQ_W'(AGE_LIMIT));

  a_events_phase :
  assert property (events != '0 |-> phase == PH_RX_OPS);

  a_went_down_pulse :
  assert property (link.went_down |-> phase == PH_RX_OPS && !link.up && events.link_down);

  a_went_down_once :
  assert property (link.went_down |=> !link.went_down);

  a_link_levels :
  assert property (phase != PH_RX_CHECK |=> $stable(link_levels));

  a_up_state :
  assert property (link.up == (link.state == LINK_UP));

  a_up_delay :
  assert property (link.up |-> {1'b0, link.rtt} + (RTT_W + 1)'(link.delay) == {1'b0, rtt_limit});

  a_marker_state :
  assert property (link.marker_req |-> link.state == LINK_MARKER);

  a_echo_queue_empty :
  assert property (phase == PH_RX_CHECK && state == LINK_MARKER && echo_word |-> !queue_full);

  a_up_age :
  assert property (phase == PH_RX_OPS && link.up |-> !aged_stale);

  a_xoff_up :
  assert property (link.xoff |-> link.up);

  a_one_check_event :
  assert property ($onehot0({events.crc_err, events.range_err, events.seq_err}));
`endif

endmodule
