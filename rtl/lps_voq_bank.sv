// =============================================================================
// lps_voq_bank.sv : image bank pipeline and bitmaps of one input
// =============================================================================

module lps_voq_bank
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    parameter  lps_cfg_t    CFG     = LPS_CFG_IQ64,
    parameter  type         grant_t = lps_grant_t,
    localparam int unsigned P       = CFG.ports,
    localparam int unsigned C       = CFG.classes,
    localparam int unsigned E       = CFG.engines
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [PHASE_W-1:0]        phase,
    input  lps_word_op_t                        word_op,
    input  grant_t         [      E-1:0]        res_grants,
    input  grant_t         [      E-1:0]        accept,
    input  grant_t         [      E-1:0]        commit,
    input  logic                                link_down,
    input  logic           [  ROW_W-1:0]        sweep_row,
    output logic           [        1:0]        sweep_found,
    input  logic                                image_read,
    input  logic           [  VOQ_W-1:0]        image_voq,
    output logic                                image_taken,
    output logic           [      P-1:0][C-1:0] nonempty,
    output lps_res_evt_t                        res_evt,
    output lps_voq_entry_t                      image_entry
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [SLOT_CYCLES-1:0] WINDOW_READS = window_read_phases(E);
  localparam logic [SLOT_CYCLES-1:0] COMMIT_READS = commit_read_phases(E);
  localparam int unsigned MAP_W = P * C;
  localparam logic SWEEP_READS = E > 1;
  localparam logic [PHASE_W-1:0] PH_SWEEP_LAST = PH_BANK_CLEAR - 1'b1;

  typedef logic [P-1:0][C-1:0] voq_map_t;

  function automatic logic [VOQ_W-1:0] voq_of(input logic [PORT_W-1:0] out_port,
                                              input logic [CLASS_W-1:0] tclass);
    return {out_port, tclass};
  endfunction

  function automatic logic voq_exists(input logic [VOQ_W-1:0] voq);
    return {1'b0, voq[VOQ_W-1:CLASS_W]} < (PORT_W + 1)'(P) &&
           {1'b0, voq[CLASS_W-1:0]} < (CLASS_W + 1)'(C);
  endfunction

  // one-hot bitmap of a VOQ, empty for a VOQ outside the build
  function automatic voq_map_t voq_mask(input logic valid, input logic [VOQ_W-1:0] voq);
    logic [MAP_W-1:0] mask;
    mask = '0;
    if (valid && voq_exists(voq)) begin
      mask = MAP_W'(1) << (int'(voq[VOQ_W-1:CLASS_W]) * C + int'(voq[CLASS_W-1:0]));
    end
    return voq_map_t'(mask);
  endfunction

  // ===========================================================================
  // Window operation
  // ===========================================================================

  grant_t                   res_grant;
  logic                     op_valid;
  lps_bank_op_e             op_kind;
  logic         [VOQ_W-1:0] op_voq;

  always_comb begin
    res_grant = res_grants[0];
    if (E > 1 && word_op.res_part) res_grant = res_grants[E-1];
  end

  // A position without a valid grant still used its pick but leaves the bank
  // alone.
  always_comb begin
    op_valid = 1'b0;
    op_kind  = BANK_APPLIED;
    op_voq   = word_op.voq;
    unique case (word_op.kind)
      WORD_RESOLVE: begin
        op_valid = word_op.valid && res_grant.valid;
        op_kind  = word_op.res_kind == RES_MISSED ? BANK_MISSED : BANK_APPLIED;
        op_voq   = voq_of(res_grant.out_port, res_grant.tclass);
      end
      WORD_SNAPSHOT: begin
        op_valid = word_op.valid && voq_exists(word_op.voq);
        op_kind  = BANK_SNAPSHOT;
      end
      default: begin
        op_valid = word_op.valid;
        op_kind  = BANK_ARRIVAL;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_evt <= '0;
    end else begin
      res_evt.valid     <= word_op.valid && word_op.kind == WORD_RESOLVE && res_grant.valid;
      res_evt.out_port  <= res_grant.out_port;
      res_evt.tclass    <= res_grant.tclass;
      res_evt.missed    <= word_op.res_kind == RES_MISSED;
      res_evt.ambiguous <= word_op.res_kind == RES_AMBIGUOUS;
    end
  end

  // ===========================================================================
  // Pending commit
  // ===========================================================================

  logic             commit_any;
  logic [VOQ_W-1:0] commit_voq;
  logic             pending;
  logic [VOQ_W-1:0] pending_voq;
  logic             pending_done;
  logic             clear_now;

  always_comb begin
    commit_any = 1'b0;
    commit_voq = '0;
    for (int e = 0; e < E; e++) begin
      if (commit[e].valid) begin
        commit_any = 1'b1;
        commit_voq = voq_of(commit[e].out_port, commit[e].tclass);
      end
    end
  end

  // The bank update of a commit waits in a register for its own bank cycle.
  // Any earlier read of the same VOQ applies it first and retires it, so the
  // bank always sees the commit ahead of later window operations.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      pending_voq <= '0;
    end else if (commit_any) begin
      pending     <= 1'b1;
      pending_voq <= commit_voq;
    end else if (pending_done || clear_now) begin
      pending <= 1'b0;
    end
  end

  // ===========================================================================
  // Bank read (R stage)
  // ===========================================================================

  logic                     commit_read;
  logic                     window_read;
  logic                     sweep_read;
  logic                     read_valid;
  logic                     read_writes;
  lps_bank_op_e             read_op;
  logic         [VOQ_W-1:0] read_voq;
  logic         [ROW_W-1:0] read_row;

  logic                     write_en;
  logic         [ROW_W-1:0] write_row;
  lps_voq_row_t             write_data;

  assign commit_read = pending && COMMIT_READS[phase];
  assign window_read = op_valid;
  assign image_taken = image_read && !commit_read && !window_read;

  // A sweep owns the read port. An image read taken meanwhile is answered with
  // zero and never reaches the RAM.
  always_comb begin
    read_valid  = !sweep_read;
    read_writes = 1'b0;
    read_op     = BANK_READ;
    read_voq    = image_voq;
    if (sweep_read) begin
      read_voq = {sweep_row, 1'b0};
    end else if (commit_read) begin
      read_voq = pending_voq;
    end else if (window_read) begin
      read_writes = 1'b1;
      read_op     = op_kind;
      read_voq    = op_voq;
    end else if (!image_read) begin
      read_valid = 1'b0;
    end
  end

  assign read_row = read_voq[VOQ_W-1:1];

  // ===========================================================================
  // Bank RAM
  // ===========================================================================

  lps_voq_row_t read_data;

  lps_ram_1r1w #(
      .DEPTH (BANK_ROWS),
      .data_t(lps_voq_row_t)
  ) u_bank_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read_valid || (sweep_read && SWEEP_READS)),
      .raddr(read_row),
      .rdata(read_data),
      .we   (write_en),
      .waddr(write_row),
      .wdata(write_data)
  );

  // ===========================================================================
  // Update (M stage)
  // ===========================================================================

  logic                         modify_valid;
  logic                         modify_writes;
  lps_bank_op_e                 modify_op;
  logic           [  VOQ_W-1:0] modify_voq;
  logic           [COUNT_W-1:0] modify_snap;
  logic                         modify_forward;
  lps_voq_row_t                 last_row;

  lps_voq_row_t                 base_row;
  logic                         merge;
  lps_voq_entry_t               entry;
  lps_voq_entry_t               entry_committed;
  lps_voq_entry_t               entry_next;
  lps_voq_row_t                 row_next;

  logic                         modify_sweep;
  logic                         modify_random;
  logic                         rows_random;

  // A read of the row written in the same cycle returns the old data, so the
  // written row is kept and used instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modify_valid   <= 1'b0;
      modify_writes  <= 1'b0;
      modify_op      <= BANK_READ;
      modify_voq     <= '0;
      modify_snap    <= '0;
      modify_forward <= 1'b0;
      modify_sweep   <= 1'b0;
      modify_random  <= 1'b0;
    end else begin
      modify_valid   <= read_valid;
      modify_writes  <= read_valid && read_writes;
      modify_op      <= read_op;
      modify_voq     <= read_voq;
      modify_snap    <= word_op.snap_count;
      modify_forward <= read_valid && write_en && write_row == read_row;
      modify_sweep   <= sweep_read;
      modify_random  <= rows_random;
    end
  end

  always_ff @(posedge clk) begin
    if (write_en) last_row <= write_data;
  end

  assign base_row        = modify_forward ? last_row : read_data;
  assign entry           = base_row[modify_voq[0]];
  assign merge           = modify_valid && pending && pending_voq == modify_voq;
  assign pending_done    = merge;
  assign entry_committed = merge ? apply_op(BANK_COMMIT, entry, '0) : entry;
  assign entry_next      = apply_op(modify_op, entry_committed, modify_snap);

  always_comb begin
    row_next                = base_row;
    row_next[modify_voq[0]] = entry_next;
  end

  // The clear drops the commit of the link down slot. Only an image read can
  // have merged it by the first sweep cycle, and its write is suppressed there.
  assign write_en = (modify_valid && (modify_writes || merge) && !clear_now) || modify_sweep;
  assign write_row = modify_voq[VOQ_W-1:1];
  assign write_data = modify_sweep ? '0 : row_next;

  // Until the sweep after core reset is over the RAM holds random rows, and a
  // bank being cleared reads as zero.
  assign image_entry = modify_sweep || modify_random ? '0 : entry_next;

  // ===========================================================================
  // Bank sweep
  // ===========================================================================

  logic                     clear_pending;
  logic                     sweeping;
  logic                     sweep_last;
  logic [SWEEP_GROUP_W-1:0] sweep_start;
  logic [              1:0] found;

  // The bitmaps are cleared at the start of the window of the slot of the link
  // down, after the engine A commit of that slot, whose bank update is dropped.
  // From that cycle on every row is read and cleared, one per cycle in the
  // shared row order, until the row before the first one comes round again.
  assign clear_now  = clear_pending && phase == PH_BANK_CLEAR;
  assign sweep_read = clear_now || sweeping;
  assign sweep_last = sweep_row == {sweep_start, PH_SWEEP_LAST};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending <= 1'b1;
      sweeping      <= 1'b0;
      sweep_start   <= '0;
      rows_random   <= 1'b1;
    end else begin
      if (link_down) clear_pending <= 1'b1;
      else if (clear_now) clear_pending <= 1'b0;

      if (clear_now) begin
        sweeping    <= 1'b1;
        sweep_start <= sweep_row[ROW_W-1:PHASE_W];
      end else if (sweeping && sweep_last) begin
        sweeping    <= 1'b0;
        rows_random <= 1'b0;
      end
    end
  end

  // entries still in flight, none from the random rows after core reset
  always_comb begin
    for (int k = 0; k < 2; k++) found[k] = base_row[k].inflight != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_found <= '0;
    else sweep_found <= SWEEP_READS && modify_sweep && !modify_random ? found : '0;
  end

  // ===========================================================================
  // Bitmaps
  // ===========================================================================

  logic     refresh;
  logic     refresh_nonempty;
  logic     refresh_two;
  voq_map_t refresh_map;
  voq_map_t commit_map;
  voq_map_t at_least_two;
  voq_map_t two_next;

  // only a change of I touches the bits
  assign refresh = merge || (modify_valid && modify_writes && modify_op != BANK_APPLIED);
  assign refresh_nonempty = entry_next.image != '0;
  assign refresh_two = entry_next.image > COUNT_W'(1);

  assign refresh_map = voq_mask(refresh, modify_voq);

  // The decode runs from the accepted fields, parallel to validation, and only
  // the valid bits gate it.
  always_comb begin
    commit_map = '0;
    for (int e = 0; e < E; e++) begin
      commit_map |= voq_mask(commit[e].valid, voq_of(commit[e].out_port, commit[e].tclass));
    end
  end

  // A commit takes the at-least-two bit as it stands after every older
  // operation, the one completing in this cycle included. Its own at-least-two
  // bit is corrected when its bank update is done.
  assign two_next = (at_least_two & ~refresh_map) | (refresh_map & {MAP_W{refresh_two}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty     <= '0;
      at_least_two <= '0;
    end else if (clear_now) begin
      nonempty     <= '0;
      at_least_two <= '0;
    end else begin
      nonempty     <= (nonempty & ~(refresh_map | commit_map)) |
                      (refresh_map & ~commit_map & {MAP_W{refresh_nonempty}}) |
                      (commit_map & two_next);
      at_least_two <= two_next;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic           commit_nonempty;
  lps_voq_entry_t entry_before;

  assign commit_nonempty = (commit_map & nonempty) != '0;
  assign entry_before    = entry;

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_one_commit :
  assert property ($onehot0(commit_map));

  a_commit_retired :
  assert property (commit_any |-> !pending || pending_done);

  a_commit_nonempty :
  assert property (commit_any |-> commit_nonempty);

  a_window_phase :
  assert property (window_read |-> WINDOW_READS[phase] && !commit_read);

  a_sweep_idle :
  assert property (sweeping |-> !(modify_valid && (modify_writes || merge)) && !pending);

  a_sweep_alone :
  assert property (sweep_read |-> !commit_read && !window_read && read_row == sweep_row);

  a_sweep_no_wrap :
  assert property (sweeping |-> sweep_row != {sweep_start, PH_BANK_CLEAR});

  a_sweep_clears :
  assert property (modify_sweep |-> write_en && write_row == $past(sweep_row) && write_data == '0);

  a_down_not_sweeping :
  assert property (link_down |-> !clear_pending && !sweeping);

  if (SWEEP_READS) begin : g_sweep_found
    a_found_from_sweep :
    assert property (sweep_found != '0 |-> $past(modify_sweep && !modify_random));
  end else begin : g_sweep_silent
    a_no_found :
    assert property (sweep_found == '0);
  end

  a_random_rows_hidden :
  assert property (modify_random |-> image_entry == '0 && !(modify_valid && modify_writes));

  a_image_no_wrap :
  assert property (merge |-> entry_before.image != '0);

  a_inflight_no_wrap :
  assert property (modify_valid && (modify_writes || merge) |->
                   (merge ? entry_committed.inflight >= entry_before.inflight : 1'b1) &&
                   (modify_op inside {BANK_APPLIED, BANK_MISSED} ?
                        entry_next.inflight <= entry_committed.inflight : 1'b1));

  a_arrival_exists :
  assert property (word_op.valid && word_op.kind == WORD_ARRIVAL |-> voq_exists(word_op.voq));

  for (genvar e = 0; e < E; e++) begin : g_commit_checks
    localparam logic [PHASE_W-1:0] COMMIT_PHASE = commit_phase(e);

    a_commit_accepted :
    assert property (commit[e].valid |-> phase == COMMIT_PHASE && accept[e].valid && voq_of(
        commit[e].out_port, commit[e].tclass
    ) == voq_of(
        accept[e].out_port, accept[e].tclass
    ));
  end
`endif

endmodule
