// =============================================================================
// lps_itm_pack.sv : open cells, byte packing and cell closes
// =============================================================================

module lps_itm_pack
  import lps_pkg::PORT_W;
  import lps_pkg::SLOT_W;
  import lps_pkg::PHASE_W;
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG         = LPS_ITM_CFG_IQ,
    parameter  type          pack_beat_t = lps_itm_pack_beat_t,
    parameter  type          pack_evt_t  = lps_itm_pack_evt_t,
    localparam int unsigned  V           = CFG.outputs * CFG.classes
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  PHASE_W-1:0] phase,
    input logic [   SLOT_W-1:0] slot,
    input logic [   PORT_W-1:0] card_port,
    input logic [TIMEOUT_W-1:0] flush_timeout,
    input logic [          7:0] bucket_rate,
    input logic [          7:0] bucket_depth,

    input  logic       pack_valid,
    output logic       pack_ready,
    input  pack_beat_t pack_beat,

    input  logic      [V-1:0] voq_held,
    output pack_evt_t         pack_evt,

    output logic              close_valid,
    input  logic              close_ready,
    output logic [CELL_W-1:0] close_cell,

    output logic cell_closed,
    output logic early_close
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned ADDR_W = $clog2(V);
  localparam int unsigned POS_W = 9;
  localparam int unsigned STAMP_W = SLOT_W + 1;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [FILL_W-1:0] PAYLOAD_END = FILL_W'(PAYLOAD_BYTES);
  localparam logic [FILL_W-1:0] SEG_HDR = FILL_W'(SEG_HDR_BYTES);
  localparam logic [FILL_W-1:0] TIGHT_FILL = FILL_W'(PAYLOAD_BYTES - MIN_FREE);
  localparam logic [POS_W-1:0] PAYLOAD_POS = POS_W'(HDR_BYTES);
  localparam logic [FILL_W-1:0] BEAT_FILL = FILL_W'(BEAT_BYTES);

  if (V != 1 << ADDR_W) begin : g_bad_voq_count
    $error("lps_itm_pack: the VOQ count must be a power of two");
  end

  // ===========================================================================
  // Open stamps
  // ===========================================================================

  // A stamp carries one bit above the slot number, so that the age of a cell
  // kept open for the longest timeout and then for its wait for tokens does
  // not wrap. The bit turns in the first cycle of slot 0.
  logic               slot_high;
  logic               slot_top_q;
  logic               slot_wrapped;
  logic [STAMP_W-1:0] stamp;

  assign slot_wrapped = slot_top_q && !slot[SLOT_W-1];
  assign stamp        = {slot_high ^ slot_wrapped, slot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_high  <= 1'b0;
      slot_top_q <= 1'b0;
    end else begin
      slot_high  <= slot_high ^ slot_wrapped;
      slot_top_q <= slot[SLOT_W-1];
    end
  end

  // ===========================================================================
  // Per-VOQ state
  // ===========================================================================

  // The state written by a beat or a sweep close is stored a cycle later, to
  // keep the late take off the per-VOQ registers. Readers see the stored
  // state with those writes laid over it, which is the state as written.
  logic [         V-1:0]                 voq_open;
  logic [         V-1:0][    FILL_W-1:0] voq_fill;
  logic [         V-1:0][   STAMP_W-1:0] voq_opened;
  logic [         V-1:0][CELL_SEQ_W-1:0] voq_seq;

  logic [         V-1:0]                 stored_open;
  logic [         V-1:0][    FILL_W-1:0] stored_fill;
  logic [         V-1:0][   STAMP_W-1:0] stored_opened;
  logic [         V-1:0][CELL_SEQ_W-1:0] stored_seq;

  logic                                  write_q;
  logic [    ADDR_W-1:0]                 write_voq;
  logic                                  write_open;
  logic [    FILL_W-1:0]                 write_fill;
  logic [   STAMP_W-1:0]                 write_opened;
  logic [CELL_SEQ_W-1:0]                 write_seq;
  logic                                  sweep_q;
  logic [    ADDR_W-1:0]                 sweep_voq;
  logic [CELL_SEQ_W-1:0]                 sweep_seq;

  logic                                  sweep_close;
  logic [    ADDR_W-1:0]                 cand_voq;
  logic                                  state_write;
  logic [    ADDR_W-1:0]                 state_voq;
  logic                                  state_open;
  logic [    FILL_W-1:0]                 state_fill;
  logic [   STAMP_W-1:0]                 state_opened;
  logic [CELL_SEQ_W-1:0]                 state_seq;

  // A beat and a sweep close of one cycle never name the same VOQ.
  always_comb begin
    voq_open   = stored_open;
    voq_fill   = stored_fill;
    voq_opened = stored_opened;
    voq_seq    = stored_seq;
    if (write_q) begin
      voq_open[write_voq]   = write_open;
      voq_fill[write_voq]   = write_fill;
      voq_opened[write_voq] = write_opened;
      voq_seq[write_voq]    = write_seq;
    end
    if (sweep_q) begin
      voq_open[sweep_voq] = 1'b0;
      voq_seq[sweep_voq]  = sweep_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_open   <= '0;
      stored_fill   <= '0;
      stored_opened <= '0;
      stored_seq    <= '0;
      write_q       <= 1'b0;
      write_voq     <= '0;
      write_open    <= 1'b0;
      write_fill    <= '0;
      write_opened  <= '0;
      write_seq     <= '0;
      sweep_q       <= 1'b0;
      sweep_voq     <= '0;
      sweep_seq     <= '0;
    end else begin
      stored_open   <= voq_open;
      stored_fill   <= voq_fill;
      stored_opened <= voq_opened;
      stored_seq    <= voq_seq;
      write_q       <= state_write;
      write_voq     <= state_voq;
      write_open    <= state_open;
      write_fill    <= state_fill;
      write_opened  <= state_opened;
      write_seq     <= state_seq;
      sweep_q       <= sweep_close;
      sweep_voq     <= cand_voq;
      sweep_seq     <= voq_seq[cand_voq] + 1'b1;
    end
  end

  // ===========================================================================
  // Packet and register state
  // ===========================================================================

  logic                               running;
  logic                               pkt_active;
  logic [     ADDR_W-1:0]             cur_voq;
  logic                               cur_reg;
  logic [  PKT_LEN_W-1:0]             cur_length;
  logic [PKT_CELLS_W-1:0]             cur_cells;
  logic [PKT_PAGES_W-1:0]             cur_pages;
  logic [PKT_CELLS_W-1:0]             cur_opens;
  logic [     FILL_W-1:0]             cur_fill;
  logic [     FILL_W-1:0]             cur_seg_off;
  logic [     FILL_W-1:0]             cur_seg_len;
  logic                               cur_seg_first;
  logic [ CELL_SEQ_W-1:0]             cur_seq;
  logic [    STAMP_W-1:0]             cur_opened;

  // register k holds the open cell of reg_voq[k] while reg_valid[k]
  logic [            1:0]             reg_valid;
  logic [            1:0][ADDR_W-1:0] reg_voq;

  logic                               closed_last;
  logic [     ADDR_W-1:0]             closed_last_voq;
  logic                               wb_valid;
  logic                               wb_reg;
  logic [     ADDR_W-1:0]             wb_voq;

  // ===========================================================================
  // Close queue room
  // ===========================================================================

  logic                               push_valid;
  logic [ CELL_W-1:HDR_W]             push_payload;
  logic [     ADDR_W-1:0]             push_voq;
  logic [ CELL_SEQ_W-1:0]             push_seq;
  logic [     FILL_W-1:0]             push_used;
  logic [    QUEUE_W-1:0]             queue_count;
  logic [QUEUE_DEPTH-1:0]             queue_busy;
  logic [QUEUE_DEPTH-1:0][ADDR_W-1:0] queue_voq;
  logic                               queue_pop;
  logic [    QUEUE_W-1:0]             queue_next;
  logic                               queue_room;
  logic                               pop_room;
  logic [      QUEUE_W:0]             queue_after;
  logic                               op_next;

  logic                               cand_valid;
  logic                               cand_live;
  logic                               cand_pop;
  logic                               token_take;
  logic                               side_free;
  logic                               may_close;
  logic [            1:0]             cand_held;

  // A close decided in one cycle is pushed in the next. The room for it is
  // registered a cycle ahead from the closes really taken, once without and
  // once with a pop, and close_ready picks between the two. pack_ready then
  // falls only while the queue is full and its head waits for the write
  // buffer. The sweep uses the room without a pop, which keeps close_ready
  // off the RAM address.
  assign queue_pop   = close_valid && close_ready;
  assign queue_next  = queue_count + QUEUE_W'(push_valid) - QUEUE_W'(queue_pop);
  assign queue_after = {1'b0, queue_next} + (QUEUE_W + 1)'(op_next);

  assign pack_ready  = queue_room || (pop_room && close_ready);

  // ===========================================================================
  // Beat plan
  // ===========================================================================

  logic                               token_ready;
  logic                               take;
  logic                               sop;
  logic             [     ADDR_W-1:0] start_voq;
  logic                               start_open;
  logic                               hit_cur;
  logic                               hit_other;
  logic             [     ADDR_W-1:0] voq;
  logic                               target;
  logic                               new_cell;
  logic             [     FILL_W-1:0] seg_off;
  logic             [     FILL_W-1:0] data_at;
  logic                               seg_first;
  logic             [  PKT_LEN_W-1:0] length;
  logic             [PKT_CELLS_W-1:0] cells;
  logic             [PKT_PAGES_W-1:0] pages;
  logic             [ CELL_SEQ_W-1:0] seq_in;
  logic             [    STAMP_W-1:0] opened_in;
  logic             [PKT_CELLS_W-1:0] opens_in;
  logic             [     FILL_W-1:0] bytes;
  logic             [     FILL_W-1:0] fill_base;
  logic             [     FILL_W-1:0] lead;
  logic             [     FILL_W-1:0] lead_full;
  logic             [     FILL_W-1:0] lead_over;
  logic             [     FILL_W-1:0] seg_room;
  logic             [     FILL_W-1:0] seg_grow;
  logic             [     FILL_W-1:0] reach;
  logic             [     FILL_W-1:0] spill_limit;
  logic             [     FILL_W-1:0] tight_limit;
  logic             [      POS_W-1:0] reach_pos;
  logic                               spill;
  logic             [     FILL_W-1:0] next_bytes;
  logic             [     FILL_W-1:0] first_fill;
  logic             [     FILL_W-1:0] fill_after;
  logic             [     FILL_W-1:0] first_seg_len;
  logic             [PKT_CELLS_W-1:0] opens_after;
  logic                               tight;
  logic                               close_pending;
  logic                               early;
  logic                               end_close;
  logic                               open_after;
  logic             [ CELL_SEQ_W-1:0] seq_after;
  logic             [ CELL_SEQ_W-1:0] seq_step;
  logic             [PKT_CELLS_W-1:0] unopened;
  logic             [PKT_CELLS_W-1:0] unopened_spill;
  logic             [    STAMP_W-1:0] opened_after;
  lps_itm_seg_hdr_t                   first_seg;
  lps_itm_seg_hdr_t                   next_seg;

  assign take       = pack_valid && pack_ready;
  assign sop        = pack_beat.sop;
  assign start_voq  = ADDR_W'(pack_beat.voq);
  assign start_open = voq_open[start_voq];
  assign hit_cur    = reg_valid[cur_reg] && reg_voq[cur_reg] == start_voq;
  assign hit_other  = reg_valid[!cur_reg] && reg_voq[!cur_reg] == start_voq;

  // where the beat goes
  always_comb begin
    if (sop) begin
      voq       = start_voq;
      target    = hit_cur ? cur_reg : !cur_reg;
      new_cell  = !start_open;
      seg_off   = start_open ? voq_fill[start_voq] : '0;
      data_at   = seg_off + SEG_HDR;
      fill_base = seg_off;
      lead      = bytes + SEG_HDR;
      seg_room  = PAYLOAD_END - SEG_HDR - seg_off;
      seg_grow  = bytes;
      seg_first = 1'b1;
      length    = pack_beat.length;
      cells     = pack_beat.cells;
      pages     = pack_beat.pages;
      seq_in    = voq_seq[start_voq];
      opened_in = start_open ? voq_opened[start_voq] : stamp;
      opens_in  = '0;
    end else begin
      voq       = cur_voq;
      target    = cur_reg;
      new_cell  = 1'b0;
      seg_off   = cur_seg_off;
      data_at   = cur_fill;
      fill_base = cur_fill;
      lead      = bytes;
      seg_room  = cur_seg_len + (PAYLOAD_END - cur_fill);
      seg_grow  = cur_seg_len + bytes;
      seg_first = cur_seg_first;
      length    = cur_length;
      cells     = cur_cells;
      pages     = cur_pages;
      seq_in    = cur_seq;
      opened_in = cur_opened;
      opens_in  = cur_opens;
    end
  end

  // A segment that fills the cell stays open until the next byte arrives, so
  // that a packet trimmed at the cell end still gets last and abort there.
  // The fill read is added once. The constants are taken off the beat's own
  // bytes beside it, so every result after a spill is a parallel sum.
  assign bytes = FILL_W'(pack_beat.bytes);
  assign lead_full = lead - (PAYLOAD_END - SEG_HDR);
  assign lead_over = lead - PAYLOAD_END;
  assign reach = fill_base + lead;
  assign reach_pos = PAYLOAD_POS + POS_W'(lead) + POS_W'(fill_base);

  // The spill and tight tests compare the fill read with limits taken off
  // the beat's bytes, so that neither waits for the sum.
  assign spill_limit = PAYLOAD_END - lead;
  assign tight_limit = TIGHT_FILL - lead;
  assign spill = fill_base > spill_limit;

  assign next_bytes = spill ? fill_base + lead_over : '0;
  assign first_fill = spill ? PAYLOAD_END : reach;
  assign fill_after = spill ? fill_base + lead_full : reach;
  assign first_seg_len = spill ? seg_room : seg_grow;
  assign opens_after = opens_in + PKT_CELLS_W'(new_cell) + PKT_CELLS_W'(spill);

  // Sums that do not depend on the fill are formed beside the plan, and the
  // spill and close only select among them, to keep the plan shallow.
  assign seq_step = seq_in + 1'b1;
  assign may_close = pack_beat.eop ||
                     (sop ? seg_off > PAYLOAD_END - SEG_HDR - BEAT_FILL : cur_fill > PAYLOAD_END - BEAT_FILL);
  assign unopened = cells - opens_in - PKT_CELLS_W'(new_cell);
  assign unopened_spill = unopened - 1'b1;

  // End of packet close. A cell of the VOQ that is being queued, waits in the
  // close queue or was handed over in the last cycle is not yet counted in
  // voq_held, so it is checked here.
  always_comb begin
    close_pending = (push_valid && push_voq == voq) || (closed_last && closed_last_voq == voq);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_busy[i] && queue_voq[i] == voq) close_pending = 1'b1;
    end
  end
  assign tight = !spill && fill_base > tight_limit;
  assign early         = pack_beat.eop && !spill && !tight && !voq_held[voq] && !close_pending &&
                         token_ready;
  assign end_close = pack_beat.eop && (tight || early);
  assign open_after = spill || !end_close;
  assign seq_after = spill || end_close ? seq_step : seq_in;
  assign opened_after = new_cell || spill ? stamp : opened_in;

  // segment headers
  always_comb begin
    first_seg         = '0;
    first_seg.pkt_len = seg_first ? length : '0;
    first_seg.aborted = pack_beat.eop && !spill && pack_beat.aborted;
    first_seg.last    = pack_beat.eop && !spill;
    first_seg.first   = seg_first;
    first_seg.length  = first_seg_len;

    next_seg          = '0;
    next_seg.aborted  = pack_beat.aborted;
    next_seg.last     = 1'b1;
    next_seg.length   = next_bytes;
  end

  // ===========================================================================
  // Sweep and bucket
  // ===========================================================================

  lps_itm_pack_sweep #(
      .V(V)
  ) u_sweep (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .slot         (slot),
      .stamp        (stamp),
      .flush_timeout(flush_timeout),
      .bucket_rate  (bucket_rate),
      .bucket_depth (bucket_depth),
      .voq_open     (voq_open),
      .voq_opened   (voq_opened),
      .state_write  (state_write),
      .state_voq    (state_voq),
      .cand_valid   (cand_valid),
      .cand_voq     (cand_voq),
      .cand_live    (cand_live),
      .cand_pop     (cand_pop),
      .token_ready  (token_ready),
      .token_take   (token_take)
  );

  assign cand_held[0] = reg_valid[0] && reg_voq[0] == cand_voq;
  assign cand_held[1] = reg_valid[1] && reg_voq[1] == cand_voq;

  // A sweep close runs beside a body beat that can neither close nor spill,
  // so that it is not starved at full beat rate. A cell not held in a
  // register is read from the RAM, which the write-back cycle keeps busy.
  assign side_free = !take || (!sop && !may_close);
  assign sweep_close = cand_valid && cand_live && side_free && queue_room &&
                       token_ready && !(pkt_active && cur_voq == cand_voq) &&
                       (cand_held != '0 || !wb_valid);
  assign op_next = (take && (spill || end_close)) || sweep_close;

  assign cand_pop = cand_valid && (!cand_live || sweep_close);
  assign token_take = (take && early) || sweep_close;
  assign early_close = token_take;

  // ===========================================================================
  // Operation
  // ===========================================================================

  logic                  op_valid;
  logic                  op_write;
  logic                  op_reg;
  logic                  op_load_ram;
  logic                  op_load_zero;
  logic [     POS_W-1:0] op_first_lo;
  logic [     POS_W-1:0] op_first_hi;
  logic [           5:0] op_next_rotate;
  logic                  op_seg_valid;
  logic                  op_next_seg_valid;
  logic                  op_close;
  logic [    ADDR_W-1:0] op_close_voq;
  logic [CELL_SEQ_W-1:0] op_close_seq;
  logic [    FILL_W-1:0] op_close_used;
  logic                  ram_read;
  logic [    ADDR_W-1:0] ram_read_voq;

  always_comb begin
    op_valid          = 1'b0;
    op_write          = 1'b0;
    op_reg            = target;
    op_load_ram       = 1'b0;
    op_load_zero      = 1'b0;
    op_first_lo       = PAYLOAD_POS + POS_W'(data_at);
    op_first_hi       = spill ? PAYLOAD_POS + POS_W'(PAYLOAD_END) : reach_pos;
    op_next_rotate    = 6'(data_at) - 6'(PAYLOAD_BYTES - HDR_BYTES - SEG_HDR_BYTES);
    op_seg_valid      = spill || pack_beat.eop;
    op_next_seg_valid = spill && pack_beat.eop;
    op_close          = spill || end_close;
    op_close_voq      = voq;
    op_close_seq      = seq_in;
    op_close_used     = first_fill;
    ram_read          = 1'b0;
    ram_read_voq      = start_voq;

    state_write       = 1'b0;
    state_voq         = voq;
    state_open        = open_after;
    state_fill        = fill_after;
    state_opened      = opened_after;
    state_seq         = seq_after;

    if (take) begin
      op_valid     = 1'b1;
      op_write     = 1'b1;
      op_load_ram  = sop && start_open && !hit_cur && !hit_other;
      op_load_zero = new_cell;
      ram_read     = op_load_ram;
      state_write  = 1'b1;
    end

    if (sweep_close) begin
      ram_read     = cand_held == '0;
      ram_read_voq = cand_voq;
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running         <= 1'b0;
      queue_room      <= 1'b0;
      pop_room        <= 1'b0;
      pkt_active      <= 1'b0;
      cur_voq         <= '0;
      cur_reg         <= 1'b0;
      cur_length      <= '0;
      cur_cells       <= '0;
      cur_pages       <= '0;
      cur_opens       <= '0;
      cur_fill        <= '0;
      cur_seg_off     <= '0;
      cur_seg_len     <= '0;
      cur_seg_first   <= 1'b0;
      cur_seq         <= '0;
      cur_opened      <= '0;
      reg_valid       <= '0;
      reg_voq         <= '0;
      closed_last     <= 1'b0;
      closed_last_voq <= '0;
      wb_valid        <= 1'b0;
      wb_reg          <= 1'b0;
      wb_voq          <= '0;
    end else begin
      running         <= 1'b1;
      queue_room      <= running && 32'(queue_after) < QUEUE_DEPTH;
      pop_room        <= running && 32'(queue_after) <= QUEUE_DEPTH;
      closed_last     <= cell_closed;
      closed_last_voq <= ADDR_W'(pack_evt.close_voq);
      wb_valid        <= take && sop && !hit_cur && reg_valid[cur_reg];
      wb_reg          <= cur_reg;
      wb_voq          <= reg_voq[cur_reg];

      if (take) begin
        pkt_active        <= !pack_beat.eop;
        cur_voq           <= voq;
        cur_reg           <= target;
        cur_length        <= length;
        cur_cells         <= cells;
        cur_pages         <= pages;
        cur_opens         <= opens_after;
        cur_fill          <= fill_after;
        cur_seg_off       <= spill ? '0 : seg_off;
        cur_seg_len       <= spill ? next_bytes : first_seg_len;
        cur_seg_first     <= seg_first && !spill;
        cur_seq           <= seq_after;
        cur_opened        <= opened_after;
        reg_valid[target] <= open_after;
        reg_voq[target]   <= voq;
      end
      if (sweep_close) begin
        if (cand_held[0]) reg_valid[0] <= 1'b0;
        if (cand_held[1]) reg_valid[1] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Cell datapath
  // ===========================================================================

  lps_itm_pack_merge #(
      .V(V)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (op_valid),
      .op_write         (op_write),
      .op_reg           (op_reg),
      .op_load_ram      (op_load_ram),
      .op_load_zero     (op_load_zero),
      .op_data          (pack_beat.data),
      .op_first_lo      (op_first_lo),
      .op_first_hi      (op_first_hi),
      .op_spill         (spill),
      .op_next_bytes    (BYTES_W'(next_bytes)),
      .op_next_rotate   (op_next_rotate),
      .op_seg_valid     (op_seg_valid),
      .op_seg_pos       (PAYLOAD_POS + POS_W'(seg_off)),
      .op_seg_hdr       (first_seg),
      .op_next_seg_valid(op_next_seg_valid),
      .op_next_seg_hdr  (next_seg),
      .op_close         (op_close),
      .op_close_voq     (op_close_voq),
      .op_close_seq     (op_close_seq),
      .op_close_used    (op_close_used),
      .side_valid       (sweep_close),
      .side_reg         (cand_held[1]),
      .side_load_ram    (cand_held == '0),
      .side_voq         (cand_voq),
      .side_seq         (voq_seq[cand_voq]),
      .side_used        (voq_fill[cand_voq]),
      .ram_read         (ram_read),
      .ram_read_voq     (ram_read_voq),
      .wb_valid         (wb_valid),
      .wb_reg           (wb_reg),
      .wb_voq           (wb_voq),
      .push_valid       (push_valid),
      .push_payload     (push_payload),
      .push_voq         (push_voq),
      .push_seq         (push_seq),
      .push_used        (push_used)
  );

  lps_itm_pack_close #(
      .V    (V),
      .DEPTH(QUEUE_DEPTH)
  ) u_close (
      .clk         (clk),
      .rst_n       (rst_n),
      .card_port   (card_port),
      .push_valid  (push_valid),
      .push_payload(push_payload),
      .push_voq    (push_voq),
      .push_seq    (push_seq),
      .push_used   (push_used),
      .close_valid (close_valid),
      .close_ready (close_ready),
      .close_cell  (close_cell),
      .closed      (cell_closed),
      .closed_voq  (pack_evt.close_voq),
      .count       (queue_count),
      .busy        (queue_busy),
      .busy_voq    (queue_voq)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  // The end of a packet is reported in the cycle its end beat is taken, and
  // lps_itm_rx times its next admission request from that cycle.
  assign pack_evt.open_valid  = take && (new_cell || spill);
  assign pack_evt.open_voq    = VOQ_W'(voq);
  assign pack_evt.end_valid   = take && pack_beat.eop;
  assign pack_evt.end_voq     = VOQ_W'(voq);
  assign pack_evt.end_cells   = spill ? unopened_spill : unopened;
  assign pack_evt.end_pages   = pages;
  assign pack_evt.close_valid = cell_closed;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_start_outside_packet :
  assert property (take |-> sop == !pkt_active);

  a_start_not_open_twice :
  assert property (take && sop && new_cell |-> !hit_cur && !hit_other);

  a_open_only_closed :
  assert property (pack_evt.open_valid |-> spill || !voq_open[voq]);

  a_held_is_open :
  assert property ((reg_valid[0] |-> voq_open[reg_voq[0]]) and (reg_valid[1] |-> voq_open[reg_voq[1]]));

  a_registers_differ :
  assert property (reg_valid == 2'b11 |-> reg_voq[0] != reg_voq[1]);

  a_lead_in_beat :
  assert property (take |-> lead <= SEG_HDR + BEAT_FILL);

  a_fill_in_payload :
  assert property (take |-> data_at <= PAYLOAD_END && fill_after <= PAYLOAD_END);

  a_segment_fits :
  assert property (take && sop |-> seg_off <= TIGHT_FILL);

  a_segment_length :
  assert property (take && op_seg_valid |->
                   first_seg_len != '0 && 32'(first_seg_len) <= SEG_DATA_MAX);

  a_cells_within_claim :
  assert property (pack_evt.end_valid |-> opens_after <= cells);

  a_close_has_fill :
  assert property (op_valid && op_close |-> op_close_used != '0);

  a_close_foreseen :
  assert property (take && op_close |-> may_close);

  a_sweep_has_fill :
  assert property (sweep_close |-> voq_fill[cand_voq] != '0);

  a_sweep_beside_beat :
  assert property (sweep_close && take |-> !sop && !op_close && cand_held[target] == 1'b0);

  a_writes_apart :
  assert property (write_q && sweep_q |-> write_voq != sweep_voq);

  a_sweep_not_in_packet :
  assert property (sweep_close |-> !(pkt_active && cur_voq == cand_voq));

  a_ram_free_for_read :
  assert property (ram_read |-> !wb_valid);

  a_starts_apart :
  assert property (take && sop |=> !(pack_valid && pack_beat.sop));

  a_pack_ready_low_in_reset :
  assert property (!running |-> !pack_ready);

  a_ready_unless_full :
  assert property ($past(running) && !pack_ready |-> queue_next == QUEUE_W'(QUEUE_DEPTH));
`endif

endmodule
