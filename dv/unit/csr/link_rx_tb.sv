// =============================================================================
// link_rx_tb.sv : ingress link receiver directed testbench
// =============================================================================

// Checks compare fields of any width as integers.
/* verilator lint_off WIDTHEXPAND */
module link_rx_tb;
  import lps_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam lps_cfg_t CFG = LPS_CFG_IQ8;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned CLK_HALF = 1000;
  localparam int unsigned HOLD_SLOTS = 64;
  localparam int unsigned AGE_LIMIT = 120;
  localparam int unsigned SUSPECT_WORDS = 256;
  localparam int unsigned ALIGN_R = 40;
  localparam int unsigned LINK_RTT = 20;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  logic             [PHASE_W-1:0] phase;
  logic             [ SLOT_W-1:0] slot;
  logic                           rx_valid;
  logic             [ WORD_W-1:0] rx_word;
  lps_global_cfg_t                global_cfg;
  lps_port_cfg_t                  port_cfg;
  logic             [  RTT_W-1:0] rtt_max;
  logic                           hold;
  logic                           queue_full;
  lps_rx_ops_t                    ops;
  lps_link_t                      link;
  lps_port_events_t               events;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  lps_link_rx #(
      .CFG(CFG)
  ) u_link_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .slot      (slot),
      .rx_valid  (rx_valid),
      .rx_word   (rx_word),
      .global_cfg(global_cfg),
      .port_cfg  (port_cfg),
      .rtt_max   (rtt_max),
      .hold      (hold),
      .queue_full(queue_full),
      .ops       (ops),
      .link      (link),
      .events    (events)
  );

  // ===========================================================================
  // Checks and random numbers
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  int unsigned random_state;
  int unsigned current_slot;

  function automatic void check(input string name, input int got, input int expected);
    if (got == expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %0d, expected %0d (slot %0d)", name, got, expected, current_slot);
    end
  endfunction

  function automatic int unsigned random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // ===========================================================================
  // Line card
  // ===========================================================================

  typedef enum int {
    WORD_GOOD,
    WORD_NONE,
    WORD_CRC,
    WORD_COUNT3,
    WORD_UNUSED_RECORD,
    WORD_OUTPUT,
    WORD_ECHO,
    WORD_FC_BITS,
    WORD_EMPTY_BIT,
    WORD_STALE,
    WORD_AHEAD,
    WORD_FULL
  } word_kind_e;

  int unsigned card_offset;
  int unsigned card_rtt;
  bit          card_locked;
  bit          echo_pending;
  int unsigned echo_slot;
  int unsigned marker_seq;

  function automatic logic [SEQ_W-1:0] card_seq(input int unsigned at_slot);
    return card_locked ? SEQ_W'(at_slot - card_rtt) : SEQ_W'(at_slot + card_offset);
  endfunction

  function automatic logic [WORD_W-1:0] make_word(input word_kind_e kind,
                                                  input logic [SEQ_W-1:0] seq, input bit echo);
    lps_ingress_word_t word;
    int unsigned       fc_bit;
    int unsigned       crc_bit;

    fc_bit             = 1 + random32() % 7;
    crc_bit            = random32() % CRC_W;
    word               = lps_ingress_word_t'({random32(), random32()});
    word.seq           = seq;
    word.arr_count     = 2'(random32() % 3);
    word.arr0.out_port = PORT_W'(random32() % P);
    word.arr1.out_port = PORT_W'(random32() % P);
    if (word.arr_count < 2) word.arr1 = '0;
    if (word.arr_count < 1) word.arr0 = '0;
    word.egress_fc    = {7'd0, 1'(random32())};
    word.egress_empty = 1'b0;
    word.marker_echo  = echo;

    case (kind)
      WORD_COUNT3:    word.arr_count = 2'd3;
      WORD_UNUSED_RECORD: begin
        word.arr_count = 2'd1;
        word.arr1      = lps_arrival_t'(8'h05);
      end
      WORD_OUTPUT: begin
        word.arr_count     = 2'd1;
        word.arr0.out_port = PORT_W'(P + random32() % (64 - P));
      end
      WORD_ECHO:      word.marker_echo = 1'b1;
      WORD_FC_BITS:   word.egress_fc[fc_bit] = 1'b1;
      WORD_EMPTY_BIT: word.egress_empty = 1'b1;
      WORD_STALE:     word.seq = seq - SEQ_W'(1 + random32() % 3);
      WORD_AHEAD:     word.seq = seq + SEQ_W'(1 + random32() % 3);
      default:        ;
    endcase

    word.crc = lps_crc16(word[WORD_W-1:CRC_W]);
    if (kind == WORD_CRC) word.crc ^= CRC_W'(1) << crc_bit;
    return word;
  endfunction

  // ===========================================================================
  // Slot stepping
  // ===========================================================================

  lps_port_events_t slot_events;
  lps_rx_ops_t      slot_ops;
  lps_link_t        slot_link;
  int unsigned      count_crc;
  int unsigned      count_range;
  int unsigned      count_seq;
  int unsigned      count_down;
  int unsigned      count_forced;
  int unsigned      count_rtt;

  task automatic clear_counts();
    count_crc    = 0;
    count_range  = 0;
    count_seq    = 0;
    count_down   = 0;
    count_forced = 0;
    count_rtt    = 0;
  endtask

  // Drives one slot. Outputs of the word of this slot are read in phase 2.
  task automatic run_slot(input word_kind_e kind);
    logic [WORD_W-1:0] word;
    bit                echo;

    echo = echo_pending && current_slot == echo_slot;
    if (echo) begin
      card_locked  = 1'b1;
      echo_pending = 1'b0;
    end
    word = make_word(kind, echo ? SEQ_W'(marker_seq) : card_seq(current_slot), echo);
    queue_full = (kind == WORD_FULL);

    for (int ph = 0; ph < SLOT_CYCLES; ph++) begin
      @(negedge clk);
      phase    = PHASE_W'(ph);
      slot     = SLOT_W'(current_slot);
      rx_valid = (ph == 0) ? (kind != WORD_NONE) : 1'(random32());
      rx_word  = (ph == 0) ? word : {random32(), random32()};
      if (ph == int'(PH_RX_OPS)) begin
        slot_events = events;
        slot_ops    = ops;
        slot_link   = link;
        count_crc += 32'(events.crc_err);
        count_range += 32'(events.range_err);
        count_seq += 32'(events.seq_err);
        count_down += 32'(events.link_down);
        count_forced += 32'(events.forced_down);
        count_rtt += 32'(events.rtt_err);
        if (link.marker_req) begin
          marker_seq   = (current_slot + 1) % 256;
          echo_slot    = current_slot + 1 + card_rtt;
          echo_pending = 1'b1;
        end
      end
    end
    current_slot++;
  endtask

  // good words until the link is up, returns the slot of the echo
  task automatic bring_up(input int unsigned limit, output int unsigned up_slot);
    up_slot = 0;
    for (int n = 0; n < limit; n++) begin
      run_slot(WORD_GOOD);
      if (slot_link.up) begin
        up_slot = current_slot - 1;
        return;
      end
    end
  endtask

  task automatic start(input int unsigned rtt);
    rst_n        = 1'b0;
    card_locked  = 1'b0;
    echo_pending = 1'b0;
    card_offset  = random32() % 256;
    card_rtt     = rtt;
    current_slot = 0;
    slot_link    = '0;
    slot_ops     = '0;
    slot_events  = '0;
    phase        = '0;
    slot         = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_counts();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int unsigned marker_slot;

  // hold of 64 slots, training, marker and echo
  task automatic test_bring_up();
    int unsigned up_slot;

    start(LINK_RTT);
    marker_slot = 0;
    for (int n = 0; n < 200 && !slot_link.up; n++) begin
      run_slot(WORD_GOOD);
      if (slot_link.marker_req && marker_slot == 0) marker_slot = current_slot - 1;
    end
    up_slot = current_slot - 1;
    check("marker requested by the word of slot", marker_slot,
          HOLD_SLOTS + global_cfg.up_thresh - 1);
    check("echo slot", up_slot, marker_slot + 1 + LINK_RTT);
    check("r", slot_link.rtt, LINK_RTT);
    check("delay", slot_link.delay, ALIGN_R - LINK_RTT);
    check("echo word resolves the marker position", slot_ops.res_first, (marker_slot + 1) % 256);
    check("echo word operations", slot_ops.valid, 1);
    check("no events in bring-up", count_crc + count_range + count_seq + count_rtt, 0);
  endtask

  // one bad word of every kind in LINK_UP, each between good words
  task automatic test_word_checks();
    word_kind_e kinds[$];
    int unsigned expected_crc;
    int unsigned expected_range;
    int unsigned expected_seq;

    kinds = '{
        WORD_CRC,
        WORD_COUNT3,
        WORD_UNUSED_RECORD,
        WORD_OUTPUT,
        WORD_ECHO,
        WORD_FC_BITS,
        WORD_EMPTY_BIT,
        WORD_STALE,
        WORD_AHEAD,
        WORD_NONE,
        WORD_FULL
    };
    global_cfg.down_thresh = 8'd255;
    clear_counts();
    expected_crc   = 0;
    expected_range = 0;
    expected_seq   = 0;
    foreach (kinds[k]) begin
      run_slot(kinds[k]);
      check($sformatf("%s dropped", kinds[k].name()), slot_ops.valid, 0);
      check($sformatf("%s suspect", kinds[k].name()), slot_link.suspect, 1);
      check($sformatf("%s link up", kinds[k].name()), slot_link.up, 1);
      case (kinds[k])
        WORD_CRC: expected_crc++;
        WORD_STALE, WORD_AHEAD, WORD_NONE: expected_seq++;
        default: expected_range++;
      endcase
      check($sformatf("%s CRC events", kinds[k].name()), count_crc, expected_crc);
      check($sformatf("%s RANGE events", kinds[k].name()), count_range, expected_range);
      check($sformatf("%s SEQ events", kinds[k].name()), count_seq, expected_seq);
      run_slot(WORD_GOOD);
      check("good word accepted", slot_ops.valid, 1);
    end
  endtask

  // suspect clears on the 256th consecutive good word
  task automatic test_suspect();
    run_slot(WORD_NONE);
    for (int n = 1; n <= SUSPECT_WORDS; n++) begin
      run_slot(WORD_GOOD);
      if (n == SUSPECT_WORDS - 1) check("suspect after 255 good words", slot_link.suspect, 1);
    end
    check("suspect cleared after 256 good words", slot_link.suspect, 0);
  endtask

  // threshold 3 in a window of 10 slots, then the 64-slot hold
  task automatic test_threshold_and_hold();
    int unsigned down_slot;
    int unsigned first_train;

    global_cfg.down_thresh = 8'd3;
    global_cfg.down_window = 8'd10;
    clear_counts();
    run_slot(WORD_CRC);
    repeat (3) run_slot(WORD_GOOD);
    run_slot(WORD_STALE);
    repeat (5) run_slot(WORD_GOOD);
    run_slot(WORD_NONE);
    check("window cleared before the third bad word", slot_link.up, 1);
    run_slot(WORD_COUNT3);
    check("second bad word of the new window", slot_link.up, 1);
    run_slot(WORD_CRC);
    down_slot = current_slot - 1;
    check("down on the third bad word in the window", slot_link.up, 0);
    check("LINK_DOWN events", count_down, 1);
    check("FORCED_DOWN events", count_forced, 0);
    check("went down", slot_link.state, LINK_DOWN);

    // word of down_slot + 65 is the first counted in LINK_TRAIN
    card_locked = 1'b0;
    marker_slot = 0;
    for (int n = 0; n < 100 && marker_slot == 0; n++) begin
      run_slot(WORD_GOOD);
      if (slot_link.marker_req) marker_slot = current_slot - 1;
    end
    first_train = down_slot + HOLD_SLOTS + 1;
    check("marker after the hold", marker_slot, first_train + global_cfg.up_thresh - 1);
    echo_pending = 1'b0;
    card_locked  = 1'b0;
  endtask

  // silent link with the largest threshold is forced down at age 120
  task automatic test_age();
    int unsigned up_slot;
    int unsigned last_good;
    int unsigned down_slot;

    global_cfg.down_thresh = 8'd255;
    global_cfg.down_window = 8'd255;
    start(LINK_RTT);
    bring_up(300, up_slot);
    check("up before the age test", slot_link.up, 1);
    repeat (10) run_slot(WORD_GOOD);
    last_good = current_slot - 1;
    clear_counts();
    down_slot = 0;
    for (int n = 0; n < 200 && down_slot == 0; n++) begin
      run_slot(WORD_NONE);
      if (!slot_link.up) down_slot = current_slot - 1;
    end
    check("forced down at age 120", down_slot, last_good + 1 - LINK_RTT + AGE_LIMIT);
    check("FORCED_DOWN events", count_forced, 1);
    check("LINK_DOWN events", count_down, 1);
    check("SEQ events of the silent slots", count_seq, down_slot - last_good);
  endtask

  // At r = 0 the position after each word has not departed yet, so its age
  // reads 255 and must never count as stale.
  task automatic test_zero_rtt();
    int unsigned up_slot;
    int unsigned words_dropped;

    rtt_max = RTT_W'(ALIGN_R);
    start(0);
    bring_up(300, up_slot);
    check("up at r 0", slot_link.up, 1);
    check("r 0", slot_link.rtt, 0);
    check("delay at r 0", slot_link.delay, ALIGN_R);

    clear_counts();
    words_dropped = 0;
    for (int n = 0; n < 2 * AGE_LIMIT + 20; n++) begin
      run_slot(WORD_GOOD);
      if (!slot_ops.valid) words_dropped++;
    end
    check("still up at r 0", slot_link.up, 1);
    check("words dropped at r 0", words_dropped, 0);
    check("FORCED_DOWN events at r 0", count_forced, 0);
    check("LINK_DOWN events at r 0", count_down, 0);
  endtask

  // r above R, and r below R - 63
  task automatic test_rtt_error(input int unsigned align, input int unsigned rtt);
    int unsigned up_slot;

    rtt_max = RTT_W'(align);
    start(rtt);
    for (int n = 0; n < 300 && count_rtt == 0; n++) run_slot(WORD_GOOD);
    check($sformatf("RTT_ERR at r %0d, R %0d", rtt, align), count_rtt, 1);
    check("state after RTT error", slot_link.state, LINK_RTT_ERR);
    check("r after RTT error", slot_link.rtt, rtt);
    rtt_max = RTT_W'(ALIGN_R);
    card_rtt = LINK_RTT;
    card_locked = 1'b0;
    echo_pending = 1'b0;
    bring_up(300, up_slot);
    check("up after RTT error", slot_link.up, 1);
  endtask

  task automatic test_force_down();
    int unsigned up_slot;

    start(LINK_RTT);
    bring_up(300, up_slot);
    repeat (5) run_slot(WORD_GOOD);
    clear_counts();
    port_cfg.force_down = 1'b1;
    run_slot(WORD_GOOD);
    check("force down leaves LINK_UP", slot_link.up, 0);
    check("force down FORCED_DOWN", count_forced, 1);
    check("force down LINK_DOWN", count_down, 1);
    repeat (HOLD_SLOTS + 20) run_slot(WORD_GOOD);
    check("held while force down is set", slot_link.state, LINK_DOWN);
    port_cfg.force_down = 1'b0;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    random_state           = 32'h2545_F491;
    passed                 = 0;
    failed                 = 0;
    rst_n                  = 1'b0;
    rx_valid               = 1'b0;
    rx_word                = '0;
    hold                   = 1'b0;
    queue_full             = 1'b0;
    rtt_max                = RTT_W'(ALIGN_R);
    global_cfg             = '0;
    global_cfg.rtt_max     = RTT_W'(ALIGN_R);
    global_cfg.up_thresh   = 8'd8;
    global_cfg.down_thresh = 8'd4;
    global_cfg.down_window = 8'd32;
    global_cfg.credit_cap  = 8'd128;
    port_cfg               = '0;
    port_cfg.enable        = 1'b1;

    test_bring_up();
    test_word_checks();
    test_suspect();
    test_threshold_and_hold();
    test_age();
    test_rtt_error(ALIGN_R, ALIGN_R + 10);
    test_rtt_error(64, 0);
    test_force_down();
    test_zero_rtt();

    $display("link_rx: %0d checks passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $display("FAIL");
      $fatal(1, "link_rx: failures");
    end
    $display("PASS");
    $finish;
  end

endmodule
