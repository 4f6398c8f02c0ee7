// =============================================================================
// lps_voq_bank.sv : image bank pipeline and bitmaps of one input
// =============================================================================

module lps_voq_bank
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ64,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned E = CFG.engines
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [PHASE_W-1:0]        phase,
    input  lps_word_op_t                        word_op,
    input  lps_grant_t     [      E-1:0]        res_grants,
    input  lps_grant_t     [      E-1:0]        accept,
    input  lps_grant_t     [      E-1:0]        commit,
    input  logic                                link_down,
    input  logic                                image_read,
    input  logic           [  VOQ_W-1:0]        image_voq,
    output logic           [      P-1:0][C-1:0] nonempty,
    output lps_res_evt_t                        res_evt,
    output lps_voq_entry_t                      image_entry
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [SLOT_CYCLES-1:0] WINDOW_READS = window_read_phases(E);

  function automatic logic [VOQ_W-1:0] voq_of(input logic [PORT_W-1:0] out_port,
                                              input logic [CLASS_W-1:0] tclass);
    return {out_port, tclass};
  endfunction

  function automatic logic voq_exists(input logic [VOQ_W-1:0] voq);
    return {1'b0, voq[VOQ_W-1:CLASS_W]} < (PORT_W + 1)'(P) &&
           {1'b0, voq[CLASS_W-1:0]} < (CLASS_W + 1)'(C);
  endfunction

  // ===========================================================================
  // Operation from the queue (A stage)
  // ===========================================================================

  lps_grant_t                 res_grant;
  logic                       op_valid;
  lps_bank_op_e               op_kind;
  logic         [  VOQ_W-1:0] op_voq;

  logic                       window_valid;
  lps_bank_op_e               window_op;
  logic         [  VOQ_W-1:0] window_voq;
  logic         [COUNT_W-1:0] window_snap;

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
      window_valid <= 1'b0;
      window_op    <= BANK_APPLIED;
      window_voq   <= '0;
      window_snap  <= '0;
      res_evt      <= '0;
    end else begin
      window_valid      <= op_valid;
      window_op         <= op_kind;
      window_voq        <= op_voq;
      window_snap       <= word_op.snap_count;

      res_evt.valid     <= word_op.valid && word_op.kind == WORD_RESOLVE && res_grant.valid;
      res_evt.out_port  <= res_grant.out_port;
      res_evt.tclass    <= res_grant.tclass;
      res_evt.missed    <= word_op.res_kind == RES_MISSED;
      res_evt.ambiguous <= word_op.res_kind == RES_AMBIGUOUS;
    end
  end

  // ===========================================================================
  // Bank read (R stage)
  // ===========================================================================

  logic         [    E-1:0] commit_read;
  logic                     read_valid;
  logic                     read_writes;
  lps_bank_op_e             read_op;
  logic         [VOQ_W-1:0] read_voq;
  logic         [ROW_W-1:0] read_row;

  logic                     write_en;
  logic         [ROW_W-1:0] write_row;
  lps_voq_row_t             write_data;

  // The commit reads the accepted VOQ in its commit phase before validation
  // is known, so that its update follows in the next cycle.
  always_comb begin
    read_valid  = 1'b0;
    read_writes = 1'b0;
    read_op     = BANK_READ;
    read_voq    = image_voq;
    for (int e = 0; e < E; e++) begin
      commit_read[e] = phase == commit_phase(e) && accept[e].valid;
    end

    if (commit_read != '0) begin
      read_valid = 1'b1;
      read_op    = BANK_COMMIT;
      for (int e = 0; e < E; e++) begin
        if (commit_read[e]) begin
          read_writes = commit[e].valid;
          read_voq    = voq_of(accept[e].out_port, accept[e].tclass);
        end
      end
    end else if (window_valid) begin
      read_valid  = 1'b1;
      read_writes = 1'b1;
      read_op     = window_op;
      read_voq    = window_voq;
    end else if (image_read) begin
      read_valid = 1'b1;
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
      .re   (read_valid),
      .raddr(read_row),
      .rdata(read_data),
      .we   (write_en),
      .waddr(write_row),
      .wdata(write_data)
  );

  // ===========================================================================
  // Update (M stage)
  // ===========================================================================

  logic                         modify_writes;
  lps_bank_op_e                 modify_op;
  logic           [  VOQ_W-1:0] modify_voq;
  logic           [COUNT_W-1:0] modify_snap;
  logic                         modify_forward;
  lps_voq_row_t                 last_row;

  lps_voq_row_t                 base_row;
  lps_voq_entry_t               entry;
  lps_voq_entry_t               entry_next;
  lps_voq_row_t                 row_next;

  logic                         sweeping;
  logic           [  ROW_W-1:0] sweep_row;

  // A read of the row written in the same cycle returns the old data, so the
  // written row is kept and used instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modify_writes  <= 1'b0;
      modify_op      <= BANK_READ;
      modify_voq     <= '0;
      modify_snap    <= '0;
      modify_forward <= 1'b0;
    end else begin
      modify_writes  <= read_valid && read_writes;
      modify_op      <= read_op;
      modify_voq     <= read_voq;
      modify_snap    <= window_snap;
      modify_forward <= read_valid && write_en && write_row == read_row;
    end
  end

  always_ff @(posedge clk) begin
    if (write_en) last_row <= write_data;
  end

  assign base_row   = modify_forward ? last_row : read_data;
  assign entry      = base_row[modify_voq[0]];
  assign entry_next = apply_op(modify_op, entry, modify_snap);

  always_comb begin
    row_next                = base_row;
    row_next[modify_voq[0]] = entry_next;
  end

  assign write_en = modify_writes || sweeping;
  assign write_row = modify_writes ? modify_voq[VOQ_W-1:1] : sweep_row;
  assign write_data = modify_writes ? row_next : '0;

  // a bank being cleared reads as zero
  assign image_entry = sweeping ? '0 : entry;

  // ===========================================================================
  // Bank clear
  // ===========================================================================

  logic clear_pending;
  logic clear_now;

  // The bitmaps are cleared at the start of the window of the slot of the link
  // down, after the update of the engine A commit in that slot and before any
  // later validation. The rows follow at one per cycle, which takes 16 slots.
  assign clear_now = clear_pending && phase == PH_BANK_CLEAR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending <= 1'b1;
      sweeping      <= 1'b0;
      sweep_row     <= '0;
    end else begin
      if (link_down) clear_pending <= 1'b1;
      else if (clear_now) clear_pending <= 1'b0;

      if (clear_now) begin
        sweeping  <= 1'b1;
        sweep_row <= '0;
      end else if (sweeping) begin
        sweep_row <= sweep_row + 1'b1;
        if (sweep_row == ROW_W'(BANK_ROWS - 1)) sweeping <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Bitmaps
  // ===========================================================================

  logic                refresh;
  logic                refresh_nonempty;
  logic                refresh_two;
  logic [P-1:0][C-1:0] at_least_two;
  logic [P-1:0][C-1:0] refresh_hit;
  logic [P-1:0][C-1:0] commit_hit;

  // only operations that change I touch the bits
  assign refresh          = modify_writes && modify_op != BANK_APPLIED;
  assign refresh_nonempty = entry_next.image != '0;
  assign refresh_two      = entry_next.image > COUNT_W'(1);

  always_comb begin
    for (int o = 0; o < P; o++) begin
      for (int c = 0; c < C; c++) begin
        refresh_hit[o][c] = refresh && modify_voq == {PORT_W'(o), CLASS_W'(c)};
        commit_hit[o][c]  = 1'b0;
        for (int e = 0; e < E; e++) begin
          commit_hit[o][c] |= commit[e].valid &&
              voq_of(commit[e].out_port, commit[e].tclass) == {PORT_W'(o), CLASS_W'(c)};
        end
      end
    end
  end

  // A commit takes the at-least-two bit as it stands after every older
  // operation, the one completing in this cycle included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty     <= '0;
      at_least_two <= '0;
    end else if (clear_now) begin
      nonempty     <= '0;
      at_least_two <= '0;
    end else begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          if (commit_hit[o][c]) begin
            nonempty[o][c] <= refresh_hit[o][c] ? refresh_two : at_least_two[o][c];
          end else if (refresh_hit[o][c]) begin
            nonempty[o][c] <= refresh_nonempty;
          end
          if (refresh_hit[o][c]) at_least_two[o][c] <= refresh_two;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_one_bank_read :
  assert property ($onehot0({commit_read != '0, window_valid, image_read}));

  a_window_phase :
  assert property (window_valid |-> WINDOW_READS[phase]);

  a_sweep_idle :
  assert property (sweeping |-> !modify_writes && !window_valid);

  a_image_no_wrap :
  assert property (modify_writes && modify_op == BANK_COMMIT |-> entry.image != '0);

  a_arrival_exists :
  assert property (word_op.valid && word_op.kind == WORD_ARRIVAL |-> voq_exists(word_op.voq));

  for (genvar e = 0; e < E; e++) begin : g_commit_checks
    localparam logic [PHASE_W-1:0] COMMIT_PHASE = commit_phase(e);

    logic [VOQ_W-1:0] commit_voq;
    logic [VOQ_W-1:0] accept_voq;
    logic             commit_nonempty;

    assign commit_voq = voq_of(commit[e].out_port, commit[e].tclass);
    assign accept_voq = voq_of(accept[e].out_port, accept[e].tclass);

    always_comb begin
      commit_nonempty = 1'b0;
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          if (commit_voq == {PORT_W'(o), CLASS_W'(c)}) commit_nonempty = nonempty[o][c];
        end
      end
    end

    a_commit_accepted :
    assert property (commit[e].valid |->
                     phase == COMMIT_PHASE && accept[e].valid && commit_voq == accept_voq);

    a_commit_nonempty :
    assert property (commit[e].valid |-> commit_nonempty);
  end
`endif

endmodule
