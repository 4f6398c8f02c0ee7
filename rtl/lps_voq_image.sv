// =============================================================================
// lps_voq_image.sv : VOQ image banks, bitmaps and history ring
// =============================================================================

module lps_voq_image
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    parameter  lps_cfg_t    CFG          = LPS_CFG_IQ64,
    parameter  type         rx_ops_t     = lps_rx_ops_t,
    parameter  type         grant_t      = lps_grant_t,
    parameter  type         img_rd_req_t = lps_img_rd_req_t,
    parameter  type         img_rd_rsp_t = lps_img_rd_rsp_t,
    localparam int unsigned P            = CFG.ports,
    localparam int unsigned C            = CFG.classes,
    localparam int unsigned E            = CFG.engines
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic         [PHASE_W-1:0]               phase,
    input  rx_ops_t      [      P-1:0]               rx_ops,
    input  logic         [      P-1:0]               link_down,
    output logic         [      P-1:0]               queue_full,
    input  lps_ring_wr_t [      P-1:0]               ring_wr,
    input  grant_t       [      E-1:0][P-1:0]        accept,
    input  grant_t       [      E-1:0][P-1:0]        commit,
    output logic         [      P-1:0][P-1:0][C-1:0] nonempty,
    output lps_res_evt_t [      P-1:0]               res_evt,
    output lps_sweep_t                               sweep,
    input  img_rd_req_t                              img_rd_req,
    output img_rd_rsp_t                              img_rd_rsp
);

  typedef grant_t [E-1:0] record_t;
  typedef record_t [1:0] ring_row_t;

  if (P % 2 != 0) begin : g_odd_ports
    $error("lps_voq_image: the history ring pairs inputs, so the port count must be even");
  end

  if (CFG.ring_depth != 1 << POS_W) begin : g_ring_depth
    $error("lps_voq_image: ring positions are addressed by POS_W bits");
  end

  // ===========================================================================
  // Departure slot
  // ===========================================================================

  logic [SEQ_W-1:0] slot_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_seq <= '0;
    else if (phase == PHASE_W'(SLOT_CYCLES - 1)) slot_seq <= slot_seq + 1'b1;
  end

  // ===========================================================================
  // Bank sweep
  // ===========================================================================

  logic [ROW_W-1:0]      sweep_row;
  logic [ROW_W-1:0]      sweep_row_read;
  logic [ROW_W-1:0]      sweep_row_found;
  logic [    P-1:0][1:0] bank_found;
  logic [      1:0]      found_any;

  assign sweep_row = {slot_seq[SWEEP_GROUP_W-1:0], phase};

  always_comb begin
    found_any = '0;
    for (int i = 0; i < P; i++) found_any |= bank_found[i];
  end

  // The banks register their found bits one cycle after the RAM read, and the
  // OR over the banks takes one more. The row delay resets to the rows before
  // row 0, so that it is in step from the first cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row_read  <= ROW_W'(BANK_ROWS - 1);
      sweep_row_found <= ROW_W'(BANK_ROWS - 2);
      sweep.found     <= '0;
      sweep.row       <= ROW_W'(BANK_ROWS - 3);
    end else begin
      sweep_row_read  <= sweep_row;
      sweep_row_found <= sweep_row_read;
      sweep.found     <= found_any;
      sweep.row       <= sweep_row_found;
    end
  end

  // ===========================================================================
  // Image read port
  // ===========================================================================

  localparam int unsigned INDEX_W = $clog2(P);

  img_rd_req_t                 image_request;
  logic           [     P-1:0] image_taken;
  logic                        image_outside;
  logic                        image_issue;
  logic                        image_landing;
  logic           [PORT_W-1:0] image_port;
  lps_voq_entry_t [     P-1:0] image_entries;
  lps_voq_entry_t              image_selected;

  // The read waits for a spare cycle of its bank. An input number at or
  // above P has no bank and reads as zero at once.
  assign image_outside = {1'b0, image_request.in_port} >= (PORT_W + 1)'(P);
  assign image_issue   = image_request.valid && (image_outside || image_taken != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_request <= '0;
      image_landing <= 1'b0;
      image_port    <= '0;
      img_rd_rsp    <= '0;
    end else begin
      if (img_rd_req.valid) image_request <= img_rd_req;
      else if (image_issue) image_request.valid <= 1'b0;

      image_landing <= image_issue;
      if (image_issue) image_port <= image_request.in_port;

      img_rd_rsp.valid <= image_landing;
      if (image_landing) begin
        img_rd_rsp.image    <= image_selected.image;
        img_rd_rsp.inflight <= image_selected.inflight;
      end
    end
  end

  assign image_selected = {1'b0, image_port} < (PORT_W + 1)'(P) ?
                          image_entries[image_port[INDEX_W-1:0]] : '0;

  // ===========================================================================
  // Inputs
  // ===========================================================================

  // Each input runs its own copy of the slot timer for its queue, prefetch
  // and bank, so that no phase register drives all 64 inputs.
  logic [P-1:0][PHASE_W-1:0] input_phase;
  logic [P-1:0][  SEQ_W-1:0] input_seq;

  for (genvar i = 0; i < P; i++) begin : g_timer
    lps_slot_timer #(
        .SLOT_BITS(SEQ_W)
    ) u_timer (
        .clk  (clk),
        .rst_n(rst_n),
        .phase(input_phase[i]),
        .slot (input_seq[i])
    );
  end

  logic    [P-1:0]            res_ready;
  logic    [P-1:0]            res_take;
  logic    [P-1:0]            res_done;
  logic    [P-1:0]            ring_re;
  logic    [P-1:0]            ring_now;
  logic    [P-1:0]            ring_grant;
  logic    [P-1:0][POS_W-1:0] ring_raddr;
  record_t [P-1:0]            ring_record;

  for (genvar i = 0; i < P; i++) begin : g_input
    lps_word_op_t word_op;
    record_t      res_grants;
    record_t      input_accept;
    record_t      input_commit;

    for (genvar e = 0; e < E; e++) begin : g_engine
      assign input_accept[e] = accept[e][i];
      assign input_commit[e] = commit[e][i];
    end

    lps_voq_queue #(
        .CFG     (CFG),
        .rx_ops_t(rx_ops_t)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .phase     (input_phase[i]),
        .rx_ops    (rx_ops[i]),
        .link_down (link_down[i]),
        .res_ready (res_ready[i]),
        .queue_full(queue_full[i]),
        .res_take  (res_take[i]),
        .res_done  (res_done[i]),
        .word_op   (word_op)
    );

    lps_voq_prefetch #(
        .CFG    (CFG),
        .grant_t(grant_t)
    ) u_prefetch (
        .clk       (clk),
        .rst_n     (rst_n),
        .phase     (input_phase[i]),
        .slot_seq  (input_seq[i]),
        .word_valid(rx_ops[i].valid && rx_ops[i].res_valid),
        .word_first(rx_ops[i].res_first),
        .word_seq  (rx_ops[i].seq),
        .link_down (link_down[i]),
        .res_take  (res_take[i]),
        .res_done  (res_done[i]),
        .res_ready (res_ready[i]),
        .res_grants(res_grants),
        .ring_re   (ring_re[i]),
        .ring_now  (ring_now[i]),
        .ring_raddr(ring_raddr[i]),
        .ring_grant(ring_grant[i]),
        .ring_rdata(ring_record[i])
    );

    lps_voq_bank #(
        .CFG    (CFG),
        .grant_t(grant_t)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .phase      (input_phase[i]),
        .word_op    (word_op),
        .res_grants (res_grants),
        .accept     (input_accept),
        .commit     (input_commit),
        .link_down  (link_down[i]),
        .sweep_row  ({input_seq[i][SWEEP_GROUP_W-1:0], input_phase[i]}),
        .sweep_found(bank_found[i]),
        .image_read (image_request.valid && image_request.in_port == PORT_W'(i)),
        .image_voq  (image_request.voq),
        .image_taken(image_taken[i]),
        .nonempty   (nonempty[i]),
        .res_evt    (res_evt[i]),
        .image_entry(image_entries[i])
    );
  end

  // ===========================================================================
  // History ring
  // ===========================================================================

  for (genvar k = 0; k < P / 2; k++) begin : g_ring
    ring_row_t             write_row;
    ring_row_t             read_row;
    logic                  read_en;
    logic      [POS_W-1:0] read_pos;
    logic                  owner_even;
    logic                  same_pos;

    always_comb begin
      for (int side = 0; side < 2; side++) begin
        write_row[side][0] = ring_wr[2*k+side].grant_a;
        if (E > 1) write_row[side][E-1] = ring_wr[2*k+side].grant_b;
      end
    end

    // The two inputs take turns, the even one in odd phases. A turn left
    // unused goes to the other input, and a read of the position the other
    // input wants serves both, because a row holds both records.
    //
    // A read of the position of the current slot goes ahead of the turn. At
    // r = 0 the first pick of the window resolves that position, and phase 1
    // is the only cycle that reads it in time. Two such reads name one row.
    assign owner_even = ring_now[2*k] || (input_phase[2*k][0] && !ring_now[2*k+1]);
    assign same_pos = ring_raddr[2*k] == ring_raddr[2*k+1];

    assign ring_grant[2*k] = ring_re[2*k] && (owner_even || !ring_re[2*k+1] || same_pos);
    assign ring_grant[2*k+1] = ring_re[2*k+1] && (!owner_even || !ring_re[2*k] || same_pos);

    assign read_en = ring_re[2*k] || ring_re[2*k+1];
    assign read_pos = ring_grant[2*k] ? ring_raddr[2*k] : ring_raddr[2*k+1];

    lps_ram_1r1w #(
        .DEPTH (CFG.ring_depth),
        .data_t(ring_row_t)
    ) u_ring_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (read_en),
        .raddr(read_pos),
        .rdata(read_row),
        .we   (ring_wr[2*k].valid),
        .waddr(ring_wr[2*k].pos),
        .wdata(write_row)
    );

    assign ring_record[2*k]   = read_row[0];
    assign ring_record[2*k+1] = read_row[1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_image_taken :
  assert property ($onehot0(image_taken) && (image_taken == '0 || image_request.valid));

  a_sweep_row_delay :
  assert property (sweep.row + ROW_W'(3) == sweep_row);

  if (E == 1) begin : g_no_sweep_audit
    a_sweep_silent :
    assert property (sweep.found == '0);
  end

  for (genvar p = 0; p < P; p++) begin : g_port_checks
    a_timer_copy :
    assert property (input_phase[p] == phase && input_seq[p] == slot_seq);

    a_ring_write :
    assert property (ring_wr[p].valid |->
                     phase == PH_TX_DRIVE && ring_wr[p].pos == slot_seq[POS_W-1:0] &&
                     ring_wr[p].valid == ring_wr[p^1].valid);

    a_ring_grant :
    assert property (ring_grant[p] |-> ring_re[p]);

    a_ring_now_granted :
    assert property (ring_re[p] && ring_now[p] |-> ring_grant[p]);

    if (E == 1) begin : g_single_grant
      a_ring_no_grant_b :
      assert property (ring_wr[p].valid |-> !ring_wr[p].grant_b.valid);
    end
  end
`endif

endmodule
