// =============================================================================
// voq_image_tb.sv : VOQ image unit testbench and reference model
// =============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module voq_image_tb
  import lps_pkg::*;
#(
    parameter int unsigned ENGINES = 1
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam lps_cfg_t CFG = ENGINES == 1 ? LPS_CFG_IQ8 : LPS_CFG_CIOQ8;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned C = CFG.classes;
  localparam int unsigned E = CFG.engines;

  localparam int unsigned VOQS = 1 << VOQ_W;
  localparam int unsigned SEQS = 1 << SEQ_W;
  localparam int unsigned RING = CFG.ring_depth;
  localparam int unsigned QUEUE_WORDS = CFG.op_queue_words;
  localparam int unsigned WINDOW_OPS = 6;
  localparam int unsigned WINDOW_RES = 4;
  localparam int unsigned FIRST_HALF = E == 1 ? WINDOW_OPS : 3;
  localparam int unsigned COMMIT_OFFSET = SLOT_CYCLES - 1;
  localparam int unsigned STATUS_SPAN = 3;
  localparam int unsigned HOLD_SLOTS = 70;
  localparam int unsigned AGE_LIMIT = 120;
  localparam int unsigned AGE_TOP = 127;
  localparam int unsigned START_SLOT = 80;
  localparam int unsigned DRAIN_SLOTS = 40;
  localparam int unsigned READ_TIMEOUT = 200;
  localparam int unsigned DEEP_IMAGE = 256;
  localparam int unsigned RECENT_DEPTH = 64;
  localparam int unsigned PRINT_LIMIT = 20;
  localparam int unsigned CLK_HALF = 1000;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                                        clk;
  logic                                        rst_n;
  logic            [PHASE_W-1:0]               phase;
  lps_rx_ops_t     [      P-1:0]               rx_ops;
  logic            [      P-1:0]               link_down;
  logic            [      P-1:0]               queue_full;
  lps_ring_wr_t    [      P-1:0]               ring_wr;
  lps_grant_t      [      E-1:0][P-1:0]        accept;
  lps_grant_t      [      E-1:0][P-1:0]        commit;
  logic            [      P-1:0][P-1:0][C-1:0] nonempty;
  lps_res_evt_t    [      P-1:0]               res_evt;
  lps_voq_pkg::lps_sweep_t                     sweep;
  lps_img_rd_req_t                             img_rd_req;
  lps_img_rd_rsp_t                             img_rd_rsp;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  lps_voq_image #(
      .CFG(CFG)
  ) u_voq_image (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .rx_ops    (rx_ops),
      .link_down (link_down),
      .queue_full(queue_full),
      .ring_wr   (ring_wr),
      .accept    (accept),
      .commit    (commit),
      .nonempty  (nonempty),
      .res_evt   (res_evt),
      .sweep     (sweep),
      .img_rd_req(img_rd_req),
      .img_rd_rsp(img_rd_rsp)
  );

  // ===========================================================================
  // Run state
  // ===========================================================================

  int unsigned checks;
  int unsigned failures;
  int unsigned current_slot;
  int unsigned current_phase;

  bit          read_busy;
  bit          read_landed;
  int          read_port;
  int          read_voq;
  int unsigned read_age;
  int unsigned read_slot;
  int unsigned read_phase;
  int          read_values   [$];
  int          read_result;

  int          recent_port   [$];
  int          recent_voq    [$];

  // ===========================================================================
  // Tallies
  // ===========================================================================

  typedef enum int {
    COMMITS,
    COMMIT_DROPPED,
    COMMIT_TOUCHED,
    RES_APPLIED,
    RES_MISSED,
    RES_AMBIGUOUS,
    RES_CAP_HIT,
    SNAP_INFLIGHT,
    SNAP_FULL_DEEP,
    SNAP_LATE,
    IMAGE_SATURATED,
    DOUBLE_ARRIVAL,
    QUEUE_FULL,
    LINK_DOWNS,
    CLEAR_QUEUED,
    CLEAR_INFLIGHT,
    READS,
    GRANT_B_EVENTS,
    SAME_VOQ_ENGINES,
    CURRENT_FIRST,
    PAIR_ECHO,
    PAIR_BACKLOG,
    TALLIES
  } tally_e;

  int unsigned     tally        [TALLIES];
  tally_e          target       [      $];

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  longint unsigned random_state;

  function automatic void seed_from(input string name);
    random_state = 64'hCBF2_9CE4_8422_2325;
    for (int k = 0; k < name.len(); k++) begin
      random_state = (random_state ^ longint'(name[k])) * 64'h0000_0100_0000_01B3;
    end
    if (random_state == 0) random_state = 1;
  endfunction

  function automatic int unsigned rand32();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return 32'((random_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return limit == 0 ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(input real probability);
    return real'(rand32() % 1_000_000) < probability * 1_000_000.0;
  endfunction

  // ===========================================================================
  // Sequence knobs
  // ===========================================================================

  string       sequence_name;
  bit          draining;
  int unsigned run_slots;
  real         arrival_rate;
  real         same_voq_rate;
  real         loss_rate;
  real         missed_rate;
  real         accept_rate;
  real         late_accept_rate;
  real         snap_exact_rate;
  real         snap_full_rate;
  real         snap_zero_rate;
  real         down_rate;
  real         read_rate;
  bit          focus_snapshot;
  bit          focus_window;
  bit          early_reads;
  bit          deep;
  int unsigned fill_slots;
  int          loss_input       [$];
  int          loss_slot        [$];
  int          loss_length      [$];
  int          down_input       [$];
  int          down_slot        [$];
  int          link_input       [$];
  int          link_rtt         [$];
  int          link_up_slot     [$];
  int          aim_input;
  int          aim_first;
  int          aim_last;

  function automatic void add_loss(input int port, input int slot, input int length);
    loss_input.push_back(port);
    loss_slot.push_back(slot);
    loss_length.push_back(length);
  endfunction

  function automatic void add_down(input int port, input int slot);
    down_input.push_back(port);
    down_slot.push_back(slot);
  endfunction

  function automatic void set_link(input int port, input int round_trip, input int slot);
    link_input.push_back(port);
    link_rtt.push_back(round_trip);
    link_up_slot.push_back(slot);
  endfunction

  function automatic bit configure(input string name);
    sequence_name    = name;
    run_slots        = 600;
    arrival_rate     = 0.3;
    same_voq_rate    = 0.1;
    loss_rate        = 0.0;
    missed_rate      = 0.03;
    accept_rate      = 0.8;
    late_accept_rate = 0.2;
    snap_exact_rate  = 0.6;
    snap_full_rate   = 0.02;
    snap_zero_rate   = 0.0;
    down_rate        = 0.0;
    read_rate        = 0.3;
    focus_snapshot   = 1'b0;
    focus_window     = 1'b0;
    early_reads      = 1'b0;
    deep             = 1'b0;
    fill_slots       = 0;
    aim_input        = -1;
    aim_first        = 0;
    aim_last         = 0;
    loss_input.delete();
    loss_slot.delete();
    loss_length.delete();
    down_input.delete();
    down_slot.delete();
    link_input.delete();
    link_rtt.delete();
    link_up_slot.delete();
    target.delete();
    foreach (tally[k]) tally[k] = 0;

    case (name)
      "snapshot-inflight-heron": begin
        target.push_back(SNAP_INFLIGHT);
        focus_snapshot = 1'b1;
        accept_rate    = 0.95;
        run_slots      = 700;
      end
      "saturated-snapshot-walrus": begin
        target.push_back(SNAP_FULL_DEEP);
        target.push_back(IMAGE_SATURATED);
        deep           = 1'b1;
        fill_slots     = 400;
        arrival_rate   = 0.2;
        snap_full_rate = 0.5;
        accept_rate    = 0.3;
        read_rate      = 0.9;
        run_slots      = 1400;
      end
      "snapshot-backlog-otter": begin
        target.push_back(SNAP_LATE);
        // the resuming word of input 2 carries seq 12, a snapshot of VOQ (3, 0)
        add_loss(2, 256 + 12 + 5 - 14, 14);
        aim_input = 2;
        aim_first = 256 + 12 + 5;
        aim_last  = aim_first + 6;
        run_slots = 400;
      end
      "ambiguous-run-lynx": begin
        target.push_back(RES_AMBIGUOUS);
        accept_rate  = 0.95;
        arrival_rate = 0.6;
        add_loss(5, 100, 3);
        add_loss(5, 160, 4);
        add_loss(5, 220, 5);
        add_loss(1, 180, 9);
        run_slots = 400;
      end
      "full-queue-badger": begin
        target.push_back(QUEUE_FULL);
        arrival_rate = 0.9;
        accept_rate  = 0.9;
        add_loss(3, 100, 70);
        add_loss(6, 250, 40);
        run_slots = 500;
      end
      "link-down-busy-falcon": begin
        target.push_back(CLEAR_QUEUED);
        target.push_back(CLEAR_INFLIGHT);
        arrival_rate = 0.7;
        accept_rate  = 0.95;
        add_loss(4, 120, 16);
        add_down(4, 138);
        add_down(0, 170);
        add_down(7, 320);
        run_slots = 500;
      end
      "double-arrival-finch": begin
        target.push_back(DOUBLE_ARRIVAL);
        arrival_rate  = 0.8;
        same_voq_rate = 0.8;
        accept_rate   = 0.5;
        run_slots     = 600;
      end
      "commit-window-marten": begin
        target.push_back(COMMIT_TOUCHED);
        target.push_back(COMMIT_DROPPED);
        focus_window   = 1'b1;
        arrival_rate   = 0.5;
        accept_rate    = 0.95;
        snap_zero_rate = 0.3;
        run_slots      = 800;
      end
      "zero-rtt-echo-wren": begin
        target.push_back(PAIR_ECHO);
        // input 1 at r = 0, its ring partner up in slot 266
        set_link(1, 0, START_SLOT);
        set_link(0, 20, 266);
        run_slots = 400;
      end
      "zero-rtt-backlog-kestrel": begin
        target.push_back(PAIR_BACKLOG);
        // The second backlog falls where input 1 snapshots VOQs of outputs 4 to 7.
        set_link(0, 20, START_SLOT);
        set_link(1, 0, START_SLOT + 20);
        add_loss(0, 150, 6);
        add_loss(0, 260, 13);
        add_loss(0, 350, 25);
        run_slots = 500;
      end
      "reset-read-puffin": begin
        target.push_back(READS);
        early_reads = 1'b1;
        read_rate   = 1.0;
        run_slots   = 200;
      end
      "random-amber": begin
        arrival_rate = 0.6;
        loss_rate    = 0.02;
        down_rate    = 0.0005;
        missed_rate  = 0.1;
        run_slots    = 3000;
      end
      "random-basalt": begin
        arrival_rate   = 0.9;
        same_voq_rate  = 0.3;
        loss_rate      = 0.05;
        down_rate      = 0.001;
        snap_zero_rate = 0.1;
        focus_window   = 1'b1;
        run_slots      = 3000;
      end
      "random-cedar": begin
        arrival_rate   = 0.95;
        loss_rate      = 0.1;
        missed_rate    = 0.2;
        snap_full_rate = 0.1;
        read_rate      = 0.6;
        add_loss(2, 400, 50);
        run_slots = 3000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef enum logic [1:0] {
    OP_RESOLVE,
    OP_SNAPSHOT,
    OP_ARRIVAL
  } op_kind_e;

  typedef enum logic [1:0] {
    KIND_APPLIED,
    KIND_MISSED,
    KIND_AMBIGUOUS
  } res_kind_e;

  typedef struct packed {
    op_kind_e           kind;
    logic [VOQ_W-1:0]   voq;
    logic [COUNT_W-1:0] count;
    logic [POS_W-1:0]   pos;
    res_kind_e          res_kind;
    logic               last;
    logic [SLOT_W-1:0]  born;
    logic               part;
  } model_op_t;

  int           image          [P] [VOQS];
  int           inflight       [P] [VOQS];
  lps_grant_t   ring           [P] [RING] [2];
  int           window_served  [P];
  int           window_resolved[P];
  model_op_t    op_queue       [P] [   $];
  bit           touched        [P] [VOQS];
  bit           clear_pending  [P];
  lps_res_evt_t events_due     [P] [   $];
  lps_res_evt_t events_seen    [P] [   $];

  function automatic int voq_of(input int out_port, input int tclass);
    return out_port * (1 << CLASS_W) + tclass;
  endfunction

  function automatic bit model_nonempty(input int port, input int out_port, input int tclass);
    return image[port][voq_of(out_port, tclass)] >= 1;
  endfunction

  function automatic int queued_words(input int port);
    int words = 0;
    foreach (op_queue[port][k]) words += op_queue[port][k].last;
    return words;
  endfunction

  // entry updates, each followed by a note to the image read check
  function automatic void model_arrival(input int port, input int voq);
    if (image[port][voq] < COUNT_MAX) image[port][voq]++;
    else tally[IMAGE_SATURATED]++;
    note_change(port, voq);
  endfunction

  function automatic void model_commit(input int port, input int voq);
    image[port][voq]--;
    if (inflight[port][voq] < COUNT_MAX) inflight[port][voq]++;
    note_change(port, voq);
  endfunction

  function automatic void model_resolve(input int port, input int voq, input res_kind_e kind);
    if (inflight[port][voq] > 0) inflight[port][voq]--;
    if (kind == KIND_MISSED && image[port][voq] < COUNT_MAX) image[port][voq]++;
    note_change(port, voq);
  endfunction

  function automatic void model_snapshot(input int port, input int voq, input int count);
    if (count < COUNT_MAX) begin
      image[port][voq] = count > inflight[port][voq] ? count - inflight[port][voq] : 0;
    end else if (image[port][voq] < COUNT_MAX - inflight[port][voq]) begin
      image[port][voq] = COUNT_MAX - inflight[port][voq];
    end
    note_change(port, voq);
  endfunction

  function automatic void model_clear(input int port);
    for (int v = 0; v < VOQS; v++) begin
      image[port][v]    = 0;
      inflight[port][v] = 0;
    end
    if (read_busy && port == read_port) read_values.push_back(0);
    op_queue[port].delete();
  endfunction

  // word operations in queue order
  function automatic void model_enqueue(input int port, input lps_rx_ops_t ops);
    model_op_t op;
    int        positions;
    int        back;
    int        first;
    first = op_queue[port].size();
    if (ops.res_valid) begin
      positions = ((ops.seq - ops.res_first) & (SEQS - 1)) + 1;
      for (int k = 0; k < positions; k++) begin
        back = positions - 1 - k;
        op = '0;
        op.kind = OP_RESOLVE;
        op.pos = POS_W'(ops.res_first + k);
        op.res_kind = back >= STATUS_SPAN ? KIND_AMBIGUOUS :
                      ops.status[back] ? KIND_APPLIED : KIND_MISSED;
        for (int part = 0; part < E; part++) begin
          op.part = part;
          op_queue[port].push_back(op);
        end
      end
    end
    op       = '0;
    op.kind  = OP_SNAPSHOT;
    op.voq   = ops.seq;
    op.count = ops.snap_count;
    op_queue[port].push_back(op);
    for (int k = 0; k < ops.arr_count; k++) begin
      op = '0;
      op.kind = OP_ARRIVAL;
      op.voq = k == 0 ? voq_of(ops.arr0.out_port, ops.arr0.tclass) :
          voq_of(ops.arr1.out_port, ops.arr1.tclass);
      op_queue[port].push_back(op);
    end
    for (int k = first; k < op_queue[port].size(); k++)
    op_queue[port][k].born = SLOT_W'(current_slot);
    op_queue[port][$].last = 1'b1;
  endfunction

  // An input at r = 0 whose window opens on the position of the current slot,
  // and what its ring partner does in that window
  function automatic void note_current_first();
    int partner;
    for (int i = 0; i < P; i++) begin
      partner = i ^ 1;
      if (clear_pending[i] || op_queue[i].size() == 0) continue;
      if (op_queue[i][0].kind != OP_RESOLVE || op_queue[i][0].part != 0) continue;
      if (op_queue[i][0].pos != POS_W'(current_slot)) continue;
      tally[CURRENT_FIRST]++;
      if (clear_pending[partner] || !link_up[partner]) continue;
      if (echo_slot[partner] + 1 == current_slot) tally[PAIR_ECHO]++;
      if (op_queue[partner].size() > 0 && op_queue[partner][0].kind == OP_RESOLVE &&
          op_queue[partner][0].born != SLOT_W'(current_slot)) begin
        tally[PAIR_BACKLOG]++;
      end
    end
  endfunction

  // The first part opens the window and serves up to FIRST_HALF operations,
  // the second part serves the rest.
  function automatic void model_window(input int port, input bit second);
    model_op_t    op;
    lps_grant_t   entry;
    lps_res_evt_t event_out;
    int           limit;

    limit = second ? WINDOW_OPS : FIRST_HALF;
    if (!second) begin
      window_served[port]   = 0;
      window_resolved[port] = 0;
      for (int v = 0; v < VOQS; v++) touched[port][v] = 1'b0;
    end
    if (!second && clear_pending[port]) begin
      if (op_queue[port].size() > 0) tally[CLEAR_QUEUED]++;
      for (int v = 0; v < VOQS; v++)
      if (inflight[port][v] > 0) begin
        tally[CLEAR_INFLIGHT]++;
        break;
      end
      model_clear(port);
      clear_pending[port] = 1'b0;
    end

    while (op_queue[port].size() > 0 && window_served[port] < limit) begin
      op = op_queue[port][0];
      // The limit of 4 counts positions. In CIOQ2 a position also takes two of
      // the 6 operations, one per grant.
      if (op.kind == OP_RESOLVE && op.part == 0 && window_resolved[port] == WINDOW_RES) begin
        tally[RES_CAP_HIT]++;
        break;
      end
      if (op.kind != OP_RESOLVE) touched[port][op.voq] = 1'b1;
      void'(op_queue[port].pop_front());
      window_served[port]++;
      case (op.kind)
        OP_RESOLVE: begin
          if (op.part == 0) window_resolved[port]++;
          entry = ring[port][op.pos][op.part];
          if (entry.valid) begin
            model_resolve(port, voq_of(entry.out_port, entry.tclass), op.res_kind);
            event_out           = '0;
            event_out.valid     = 1'b1;
            event_out.out_port  = entry.out_port;
            event_out.tclass    = entry.tclass;
            event_out.missed    = op.res_kind == KIND_MISSED;
            event_out.ambiguous = op.res_kind == KIND_AMBIGUOUS;
            tally[RES_APPLIED+op.res_kind]++;
            events_due[port].push_back(event_out);
            if (op.part) tally[GRANT_B_EVENTS]++;
          end
        end
        OP_SNAPSHOT: begin
          if (op.voq >> CLASS_W < P) begin
            if (inflight[port][op.voq] > 0) tally[SNAP_INFLIGHT]++;
            if (op.count == COUNT_MAX && image[port][op.voq] >= DEEP_IMAGE &&
                image[port][op.voq] + inflight[port][op.voq] > COUNT_MAX) begin
              tally[SNAP_FULL_DEEP]++;
            end
            if (op.born != SLOT_W'(current_slot)) tally[SNAP_LATE]++;
          end
          model_snapshot(port, op.voq, op.count);
        end
        default: model_arrival(port, op.voq);
      endcase
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void mismatch(input string what, input int port, input int voq,
                                   input longint expected, input longint seen);
    failures++;
    if (failures <= PRINT_LIMIT) begin
      $display("MISMATCH %s slot %0d phase %0d input %0d voq %0d.%0d expected %0d seen %0d", what,
               current_slot, current_phase, port, voq >> CLASS_W, voq % (1 << CLASS_W), expected,
               seen);
    end
  endfunction

  function automatic void check_nonempty(input string point);
    for (int i = 0; i < P; i++) begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          checks++;
          if (nonempty[i][o][c] !== model_nonempty(i, o, c)) begin
            mismatch({"nonempty at ", point}, i, voq_of(o, c), model_nonempty(i, o, c),
                     nonempty[i][o][c]);
          end
        end
      end
    end
  endfunction

  // events of the previous window, oldest first
  function automatic void check_events();
    lps_res_evt_t due;
    lps_res_evt_t seen;
    for (int i = 0; i < P; i++) begin
      while (events_due[i].size() > 0) begin
        due = events_due[i].pop_front();
        checks++;
        if (events_seen[i].size() == 0) begin
          mismatch("res_evt missing", i, voq_of(due.out_port, due.tclass), due, 0);
        end else begin
          seen = events_seen[i].pop_front();
          if (seen != due) begin
            mismatch("res_evt {valid,out,class,missed,ambiguous}", i, voq_of(
                     due.out_port, due.tclass), due, seen);
          end
        end
      end
    end
  endfunction

  function automatic void check_drained();
    for (int i = 0; i < P; i++) begin
      checks++;
      if (events_seen[i].size() != 0) begin
        mismatch("res_evt surplus", i, voq_of(events_seen[i][0].out_port, events_seen[i][0].tclass),
                 0, events_seen[i].size());
      end
    end
  endfunction

  // ===========================================================================
  // Image read port
  // ===========================================================================

  function automatic int packed_count(input int port, input int voq);
    return image[port][voq] * 1024 + inflight[port][voq];
  endfunction

  function automatic void note_change(input int port, input int voq);
    recent_port.push_back(port);
    recent_voq.push_back(voq);
    if (recent_voq.size() > RECENT_DEPTH) begin
      void'(recent_port.pop_front());
      void'(recent_voq.pop_front());
    end
    if (read_busy && port == read_port && voq == read_voq) begin
      read_values.push_back(packed_count(port, voq));
    end
  endfunction

  // The port returns the count after some complete operation, so the answer
  // is held until the model has applied the window that may have produced it.
  function automatic void check_read();
    bit found = 1'b0;
    if (!read_landed) return;
    checks++;
    foreach (read_values[k]) found |= read_values[k] == read_result;
    tally[READS]++;
    if (!found) begin
      mismatch($sformatf(
               "image read (I * 1024 + N, requested in slot %0d phase %0d)", read_slot, read_phase),
               read_port, read_voq, read_values[$], read_result);
    end
    read_busy   = 1'b0;
    read_landed = 1'b0;
    read_values.delete();
  endfunction

  // ===========================================================================
  // Line card and link view
  // ===========================================================================

  bit          link_up      [P];
  bit          going_down   [P];
  int unsigned up_slot      [P];
  int unsigned echo_slot    [P];
  int unsigned rtt          [P];
  int unsigned delay        [P];
  int unsigned next_position[P];
  int unsigned loss_left    [P];
  bit          applied_flag [P] [SEQS];
  lps_grant_t  departing    [2] [   P] [SEQS];
  lps_rx_ops_t word_plan    [P];
  lps_grant_t  accept_plan  [2] [   P];
  int unsigned accept_start [2] [   P];
  lps_grant_t  commit_plan  [2] [   P];
  bit          prefer       [P] [VOQS];

  // one deep VOQ per input, class 1 towards the output of the same number
  function automatic int deep_voq(input int port);
    return voq_of(port, 1);
  endfunction

  function automatic lps_arrival_t random_arrival(input int port);
    lps_arrival_t arrival;
    if (deep) begin
      arrival.out_port = deep_voq(port) >> CLASS_W;
      arrival.tclass   = deep_voq(port) % (1 << CLASS_W);
    end else begin
      arrival.out_port = below(P);
      arrival.tclass   = below(C);
    end
    return arrival;
  endfunction

  function automatic int snapshot_value(input int port, input int voq);
    int held;
    // the line card has no VOQ towards an output at or above P
    if (voq >> CLASS_W >= P) return 0;
    held = image[port][voq] + inflight[port][voq];
    if (held > COUNT_MAX) held = COUNT_MAX;
    if (deep && voq == deep_voq(port)) return COUNT_MAX;
    if (chance(snap_full_rate)) return COUNT_MAX;
    if (chance(snap_zero_rate)) return inflight[port][voq];
    if (chance(snap_exact_rate)) return held;
    if (chance(0.1)) return below(COUNT_MAX + 1);
    return below(held + 4);
  endfunction

  function automatic bit lost_now(input int port);
    foreach (loss_input[k]) begin
      if (loss_input[k] == port && loss_slot[k] == current_slot) loss_left[port] = loss_length[k];
    end
    if (loss_left[port] > 0) begin
      loss_left[port]--;
      return 1'b1;
    end
    return chance(loss_rate);
  endfunction

  function automatic bit down_now(input int port);
    foreach (down_input[k]) begin
      if (down_input[k] == port && down_slot[k] == current_slot) return 1'b1;
    end
    return chance(down_rate);
  endfunction

  // words and link events of one slot, decided in phase 0
  function automatic void plan_slot();
    lps_rx_ops_t word;
    int          seq;
    int          age;
    bit          echo;
    for (int i = 0; i < P; i++) begin
      word_plan[i]  = '0;
      going_down[i] = 1'b0;

      // At r = 0 the word reports the grant word that departs in its own slot,
      // so the applied flag of that position is drawn first.
      if (rtt[i] == 0) applied_flag[i][current_slot%SEQS] = !chance(missed_rate);

      // The link comes up on the echo word, which is never lost.
      echo = 1'b0;
      if (!link_up[i]) begin
        if (current_slot >= up_slot[i]) begin
          link_up[i]       = 1'b1;
          echo_slot[i]     = current_slot;
          next_position[i] = (current_slot - rtt[i]) % SEQS;
          echo             = 1'b1;
        end else begin
          continue;
        end
      end

      if (down_now(i)) begin
        going_down[i] = 1'b1;
        continue;
      end

      seq = (current_slot - rtt[i]) % SEQS;
      if (echo || (!draining && !lost_now(i) && queued_words(i) < QUEUE_WORDS)) begin
        word.valid = 1'b1;
        word.seq = seq;
        word.res_valid = 1'b1;
        word.res_first = next_position[i];
        word.status = {
          applied_flag[i][(seq+SEQS-2)%SEQS],
          applied_flag[i][(seq+SEQS-1)%SEQS],
          applied_flag[i][seq]
        };
        word.snap_count = snapshot_value(i, seq);
        word.arr_count = current_slot < fill_slots ? 2 :
            chance(arrival_rate) + chance(arrival_rate);
        word.arr0 = '0;
        word.arr1 = '0;
        if (word.arr_count > 0) word.arr0 = random_arrival(i);
        if (word.arr_count > 1) word.arr1 = chance(same_voq_rate) ? word.arr0 : random_arrival(i);
        if (focus_snapshot && ((seq + 3) % SEQS) >> CLASS_W < P) begin
          word.arr0.out_port = ((seq + 3) % SEQS) >> CLASS_W;
          word.arr0.tclass   = (seq + 3) % (1 << CLASS_W);
          if (word.arr_count == 0) word.arr_count = 1;
        end
        if (aim_input == i && current_slot >= aim_first && current_slot <= aim_last) begin
          word.arr0.out_port = 3;
          word.arr0.tclass   = 0;
          if (word.arr_count == 0) word.arr_count = 1;
        end
        word_plan[i] = word;
        if (word.arr_count == 2 && word.arr0 == word.arr1) tally[DOUBLE_ARRIVAL]++;
        next_position[i] = (seq + 1) % SEQS;
      end

      // ring age after the word, forced down from 120 on
      age = (current_slot - next_position[i]) % SEQS;
      if (age >= AGE_LIMIT && age <= AGE_TOP) going_down[i] = 1'b1;
    end
  endfunction

  function automatic int unsigned sample_phase(input int engine);
    return engine == 0 ? PH_SAMPLE_A : PH_SAMPLE_B;
  endfunction

  // matching sampled from the nonempty bits just checked
  function automatic void plan_matching(input int engine);
    bit [P-1:0] taken;
    int         order     [P];
    int         candidates[$];
    int         preferred [$];
    int         pick;
    int         swap;
    int         k;
    taken = '0;
    for (int i = 0; i < P; i++) order[i] = i;
    for (int i = P - 1; i > 0; i--) begin
      k        = below(i + 1);
      swap     = order[i];
      order[i] = order[k];
      order[k] = swap;
    end
    foreach (order[n]) begin
      automatic int i = order[n];
      accept_plan[engine][i] = '0;
      if (!link_up[i] || !chance(accept_rate)) continue;
      candidates.delete();
      preferred.delete();
      for (int v = 0; v < P * C; v++) begin
        if (image[i][v] >= 1 && link_up[v>>CLASS_W] && !taken[v>>CLASS_W]) begin
          candidates.push_back(v);
          if (prefer[i][v]) preferred.push_back(v);
        end
      end
      if (candidates.size() == 0) continue;
      pick = preferred.size() > 0 && chance(0.8) ? preferred[below(preferred.size())] :
          candidates[below(candidates.size())];
      taken[pick>>CLASS_W] = 1'b1;
      accept_plan[engine][i].valid = 1'b1;
      accept_plan[engine][i].out_port = pick >> CLASS_W;
      accept_plan[engine][i].tclass = pick % (1 << CLASS_W);
      accept_start[engine][i] = !chance(late_accept_rate) ? 3 : chance(0.5) ? 5 : 7;
    end
  endfunction

  // VOQs touched by the queued operations, or that the line card snapshots soon
  function automatic void mark_preferred();
    for (int i = 0; i < P; i++) begin
      for (int v = 0; v < VOQS; v++) prefer[i][v] = 1'b0;
      if (deep) prefer[i][deep_voq(i)] = 1'b1;
      if (focus_window) begin
        foreach (op_queue[i][k])
        if (op_queue[i][k].kind != OP_RESOLVE) prefer[i][op_queue[i][k].voq] = 1'b1;
      end
      if (focus_snapshot) begin
        for (int ahead = 0; ahead < 4; ahead++) begin
          prefer[i][(current_slot+ahead-rtt[i])%SEQS] = 1'b1;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Slot driver
  // ===========================================================================

  function automatic void drive_cycle(input int unsigned ph);
    int pick;
    phase      = PHASE_W'(ph);
    rx_ops     = '0;
    link_down  = '0;
    ring_wr    = '0;
    commit     = '0;
    img_rd_req = '0;

    for (int i = 0; i < P; i++) begin
      // departing grant words in phase 0
      if (ph == 0) begin
        ring_wr[i].valid                   = 1'b1;
        ring_wr[i].pos                     = POS_W'(current_slot);
        ring_wr[i].grant_a                 = departing[0][i][current_slot%SEQS];
        ring_wr[i].grant_b                 = departing[1][i][current_slot%SEQS];
        ring[i][current_slot%RING][0]      = departing[0][i][current_slot%SEQS];
        ring[i][current_slot%RING][1]      = departing[1][i][current_slot%SEQS];
        departing[0][i][current_slot%SEQS] = '0;
        departing[1][i][current_slot%SEQS] = '0;

        if (rtt[i] != 0) applied_flag[i][current_slot%SEQS] = !chance(missed_rate);
      end

      // word operations and link down in phase 2
      if (ph == PH_RX_OPS) begin
        rx_ops[i] = word_plan[i];
        if (word_plan[i].valid) model_enqueue(i, word_plan[i]);
        if (going_down[i]) begin
          link_down[i] = 1'b1;
          tally[LINK_DOWNS]++;
          link_up[i]       = 1'b0;
          up_slot[i]       = current_slot + HOLD_SLOTS;
          clear_pending[i] = 1'b1;
          for (int q = 0; q < SEQS; q++) begin
            departing[0][i][q] = '0;
            departing[1][i][q] = '0;
          end
        end
      end

      // Accepts are held from their iteration to the next request sampling, and
      // the commit falls seven cycles after the sampling.
      for (int engine = 0; engine < E; engine++) begin
        automatic int unsigned offset = (ph + SLOT_CYCLES - sample_phase(engine)) % SLOT_CYCLES;
        automatic lps_grant_t  plan = accept_plan[engine][i];
        if (offset == 1) accept[engine][i] = '0;
        if (plan.valid && (offset == 0 || offset >= accept_start[engine][i])) begin
          accept[engine][i] = plan;
        end
        if (offset == COMMIT_OFFSET) begin
          commit_plan[engine][i] = '0;
          // The engine validates against the unit's own bit. Requiring the model
          // bit as well keeps the model sane after a reported mismatch.
          if (plan.valid && model_nonempty(
                  i, plan.out_port, plan.tclass
              ) && nonempty[i][plan.out_port][plan.tclass]) begin
            commit_plan[engine][i] = plan;
            tally[COMMITS]++;
            if (engine == 1 && commit_plan[0][i] == plan) tally[SAME_VOQ_ENGINES]++;
            if (touched[i][voq_of(plan.out_port, plan.tclass)]) tally[COMMIT_TOUCHED]++;
          end else if (plan.valid) begin
            tally[COMMIT_DROPPED]++;
          end
          commit[engine][i] = commit_plan[engine][i];
        end
      end
    end

    // one image read at a time
    // Reads start in phase 3, when the previous window is complete in both the
    // unit and the model, so that a stale count cannot pass as an old value.
    // Reads right after reset start in any phase.
    if (!read_busy && (ph == PH_COMMIT_A || early_reads) &&
        (current_slot >= START_SLOT || early_reads) && chance(
            read_rate
        )) begin
      read_busy  = 1'b1;
      read_age   = 0;
      read_slot  = current_slot;
      read_phase = ph;
      if (deep && chance(0.7)) begin
        read_port = below(P);
        read_voq  = deep_voq(read_port);
      end else if (recent_voq.size() > 0 && chance(0.5)) begin
        pick      = below(recent_voq.size());
        read_port = recent_port[pick];
        read_voq  = recent_voq[pick];
      end else begin
        read_port = below(P);
        read_voq  = chance(0.8) ? below(P * C) : below(VOQS);
      end
      read_values.delete();
      read_values.push_back(packed_count(read_port, read_voq));
      img_rd_req.valid   = 1'b1;
      img_rd_req.in_port = read_port;
      img_rd_req.voq     = read_voq;
    end
  endfunction

  function automatic void observe_cycle(input int unsigned ph);
    // image read answers, exactly one per request
    if (read_busy && !read_landed) begin
      read_age++;
      if (img_rd_rsp.valid) begin
        read_landed = 1'b1;
        read_result = img_rd_rsp.image * 1024 + img_rd_rsp.inflight;
      end else if (read_age > READ_TIMEOUT) begin
        mismatch("image read timeout", read_port, read_voq, 1, 0);
        read_busy = 1'b0;
      end
    end else begin
      checks++;
      if (img_rd_rsp.valid) mismatch("image read answer without a request", read_port, read_voq, 0, 1);
    end

    // queue full seen by the next word
    if (ph == 1) begin
      for (int i = 0; i < P; i++) begin
        checks++;
        if (queued_words(i) >= QUEUE_WORDS) tally[QUEUE_FULL]++;
        if (queue_full[i] !== (queued_words(i) >= QUEUE_WORDS)) begin
          mismatch("queue_full", i, 0, queued_words(i) >= QUEUE_WORDS, queue_full[i]);
        end
      end
    end

    for (int engine = 0; engine < E; engine++) begin
      automatic int unsigned offset = (ph + SLOT_CYCLES - sample_phase(engine)) % SLOT_CYCLES;

      // validation of the previous matching, then its commits
      if (offset == COMMIT_OFFSET) begin
        check_nonempty(engine == 0 ? "validation A" : "validation B");
        for (int i = 0; i < P; i++) begin
          if (commit_plan[engine][i].valid) begin
            model_commit(i, voq_of(commit_plan[engine][i].out_port, commit_plan[engine][i].tclass));
            if (link_up[i]) begin
              departing[engine][i][(current_slot+1+delay[i])%SEQS] = commit_plan[engine][i];
            end
          end
        end
      end

      // request sampling, then a part of the window
      if (offset == 0) begin
        check_nonempty(engine == 0 ? "request sampling A" : "request sampling B");
        if (engine == 0) check_events();
        mark_preferred();
        plan_matching(engine);
        if (engine == 0) begin
          note_current_first();
          for (int i = 0; i < P; i++) model_window(i, 1'b0);
          check_read();
        end else if (current_slot > 0) begin
          for (int i = 0; i < P; i++) model_window(i, 1'b1);
        end
      end
    end

    for (int i = 0; i < P; i++) begin
      if (res_evt[i].valid) events_seen[i].push_back(res_evt[i]);
    end
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  task automatic reset_all();
    rst_n       = 1'b0;
    phase       = '0;
    rx_ops      = '0;
    link_down   = '0;
    ring_wr     = '0;
    accept      = '0;
    commit      = '0;
    img_rd_req  = '0;
    read_busy   = 1'b0;
    read_landed = 1'b0;
    for (int i = 0; i < P; i++) begin
      for (int v = 0; v < VOQS; v++) begin
        image[i][v]    = 0;
        inflight[i][v] = 0;
      end
      for (int q = 0; q < RING; q++) begin
        ring[i][q][0] = '0;
        ring[i][q][1] = '0;
      end
      for (int q = 0; q < SEQS; q++) begin
        departing[0][i][q] = '0;
        departing[1][i][q] = '0;
        applied_flag[i][q] = 1'b1;
      end
      op_queue[i].delete();
      events_due[i].delete();
      events_seen[i].delete();
      clear_pending[i] = 1'b0;
      link_up[i]       = 1'b0;
      up_slot[i]       = START_SLOT;
      echo_slot[i]     = 0;
      rtt[i]           = 3 + i % 5;
      delay[i]         = i % 4;
      loss_left[i]     = 0;
      for (int engine = 0; engine < 2; engine++) begin
        accept_plan[engine][i] = '0;
        commit_plan[engine][i] = '0;
      end
    end
    foreach (link_input[k]) begin
      rtt[link_input[k]]     = link_rtt[k];
      up_slot[link_input[k]] = link_up_slot[k];
    end
    repeat (4) @(posedge clk);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("sequence=%s", name)) name = "random-amber";
    if (!configure(name)) begin
      $display("FAIL voq_image: unknown sequence %s", name);
      $fatal(1);
    end
    seed_from(name);
    draining = 1'b0;
    checks   = 0;
    failures = 0;
    reset_all();

    for (int unsigned s = 0; s < run_slots + DRAIN_SLOTS; s++) begin
      current_slot = s;
      if (s == run_slots) begin
        draining    = 1'b1;
        down_rate   = 0.0;
        accept_rate = 0.0;
        read_rate   = 0.0;
      end
      for (int unsigned ph = 0; ph < SLOT_CYCLES; ph++) begin
        current_phase = ph;
        @(posedge clk);
        #1;
        if (s == 0 && ph == 0) rst_n = 1'b1;
        if (ph == 0) plan_slot();
        drive_cycle(ph);
        @(negedge clk);
        observe_cycle(ph);
      end
    end
    check_events();
    check_drained();
    checks++;
    if (read_busy) mismatch("image read unanswered", read_port, read_voq, 1, 0);

    // a directed sequence that never reached its situation proves nothing
    foreach (target[k]) begin
      checks++;
      if (tally[target[k]] == 0) begin
        failures++;
        $display("MISSED TARGET %s: the sequence never produced it", target[k].name());
      end
    end
    for (tally_e k = tally_e'(0); k < TALLIES; k = tally_e'(k + 1)) begin
      $display("  %-16s %0d", k.name(), tally[k]);
    end

    if (failures != 0) begin
      $display("FAIL voq_image %s: %0d mismatches in %0d checks", sequence_name, failures, checks);
      $fatal(1, "voq_image: mismatches");
    end
    $display("PASS voq_image %s: %0d slots, %0d checks", sequence_name, run_slots, checks);
    $finish;
  end

endmodule
