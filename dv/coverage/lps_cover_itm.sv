// =============================================================================
// lps_cover_itm.sv : cover points of the ITM test plan
// =============================================================================

module lps_cover_itm
  import lps_pkg::WORD_W;
  import lps_pkg::PHASE_W;
  import lps_pkg::lps_ingress_word_t;
  import lps_pkg::lps_grant_word_t;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              presetn,
    input logic              [  PHASE_W-1:0] phase,
    input logic                              pkt_start,
    input logic              [PKT_LEN_W-1:0] pkt_length,
    input logic                              grant_valid,
    input logic              [   WORD_W-1:0] grant_word,
    input logic                              ing_valid,
    input logic              [   WORD_W-1:0] ing_word,
    input logic                              cell_valid,
    input logic                              cell_first,
    input lps_itm_cell_hdr_t                 cell_header,
    input logic                              close_valid,
    input logic                              close_ready,
    input logic                              aw_taken,
    input logic                              b_taken,
    input logic                              b_waiting,
    input logic                              ar_taken,
    input logic                              r_last_taken,
    input lps_itm_settings_t                 settings,
    input lps_itm_status_t                   status,
    input lps_itm_events_t                   events,
    input lps_itm_depart_t   [        G-1:0] depart,
    input logic                              irq
);

  import "DPI-C" context function void lps_cover_mark();
  import "DPI-C" context function void lps_cover_write();

  // first clock edge in reset, once per run
  bit marked = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && !marked) begin
      lps_cover_mark();
      marked <= 1'b1;
    end
  end

  final lps_cover_write();

  // ===========================================================================
  // History
  // ===========================================================================

  lps_ingress_word_t       ingress;
  lps_grant_word_t         grant;
  logic              [7:0] writes_open;
  logic              [7:0] reads_open;
  logic                    locked_before;
  logic                    withholding_before;
  logic                    lock_lost_seen;
  logic                    cell_a_sent;

  assign ingress = ing_word;
  assign grant   = grant_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open        <= '0;
      reads_open         <= '0;
      locked_before      <= 1'b0;
      withholding_before <= 1'b0;
      lock_lost_seen     <= 1'b0;
      cell_a_sent        <= 1'b0;
    end else begin
      writes_open        <= writes_open + 8'(aw_taken) - 8'(b_taken);
      reads_open         <= reads_open + 8'(ar_taken) - 8'(r_last_taken);
      locked_before      <= status.locked;
      withholding_before <= status.withholding;
      if (events.lock_lost) lock_lost_seen <= 1'b1;
      if (phase == PH_GRANT_SAMPLE)
        cell_a_sent <= cell_valid && cell_first && !cell_header.null_cell;
    end
  end

  // ===========================================================================
  // Departures of the processed word, stable in phase 5
  // ===========================================================================

  logic two_grants_one_voq;
  logic two_cells_one_voq;

  always_comb begin
    two_grants_one_voq = 1'b0;
    two_cells_one_voq  = 1'b0;
    if (G > 1 && phase == PH_ANNOUNCE && depart[0].voq == depart[G-1].voq) begin
      two_grants_one_voq = depart[0].outcome != DEPART_NONE && depart[G-1].outcome != DEPART_NONE;
      two_cells_one_voq  = depart[0].outcome == DEPART_LANDED && depart[G-1].outcome == DEPART_LANDED;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  // packet input and admission
  c_drop_meta :
  cover property (events.drop_meta);
  c_drop_not_ready :
  cover property (events.drop_not_ready);
  c_drop_admission :
  cover property (events.drop_admission);
  c_abort :
  cover property (events.aborted);
  c_max_length_start :
  cover property (pkt_start && pkt_length == PKT_LEN_W'(PKT_LEN_MAX));
  c_early_close :
  cover property (events.early_close);
  c_write_buffer_full :
  cover property (close_valid && !close_ready);

  // DRAM port
  c_write_error :
  cover property (events.dram_write_err);
  c_read_error_response :
  cover property (events.dram_read_err);
  c_writes_at_limit :
  cover property (32'(writes_open) == CFG.wbuf_cells);
  c_reads_at_limit :
  cover property (32'(reads_open) == CFG.head_cells);
  c_record_queue_full :
  cover property (b_waiting);

  // departures
  c_null_late :
  cover property (events.null_late != '0);
  c_null_phantom :
  cover property (events.null_phantom != '0);
  c_null_read_error :
  cover property (events.null_read_err != '0);

  if (G > 1) begin : g_two_grants
    c_two_grants_one_voq :
    cover property (two_grants_one_voq);
    c_two_cells_one_voq :
    cover property (two_cells_one_voq);
    c_two_cells_one_slot :
    cover property (phase == PH_CELL_B && cell_valid && cell_first && !cell_header.null_cell &&
                    cell_a_sent);
  end

  // control link
  c_grant_crc :
  cover property (events.grant_crc);
  c_grant_seq :
  cover property (events.grant_seq);
  c_grant_missing :
  cover property (events.grant_missing);
  c_lock_lost :
  cover property (events.lock_lost);
  c_withhold_end :
  cover property (withholding_before && !status.withholding);
  c_lock_after_loss :
  cover property (status.locked && !locked_before && lock_lost_seen);
  c_marker_while_locked :
  cover property (phase == PH_GRANT_SAMPLE && grant_valid && grant.marker && status.locked);
  c_marker_echo :
  cover property (ing_valid && ingress.marker_echo);
  c_two_records :
  cover property (ing_valid && ingress.arr_count == 2'd2);
  c_snapshot_saturated :
  cover property (ing_valid && 32'(ingress.snap_count) == SNAP_MAX);

  // settings and registers
  c_grant_delay_min :
  cover property (settings.enable && 32'(settings.grant_delay) == DELAY_MIN);
  c_grant_delay_max :
  cover property (settings.enable && 32'(settings.grant_delay) == DELAY_MAX);
  c_irq :
  cover property (irq);
  c_apb_reset_in_traffic :
  cover property (!presetn && status.locked);

endmodule

// =============================================================================
// Packer points
// =============================================================================

module lps_cover_itm_pack (
    input logic clk,
    input logic rst_n,
    input logic sweep_close,
    input logic sweep_waits_for_token,
    input logic sweep_found_closed,
    input logic sweep_waits_for_packet,
    input logic sweep_beside_end,
    input logic end_without_token,
    input logic end_behind_pending,
    input logic full_close,
    input logic tight_close
);

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  c_sweep_close :
  cover property (sweep_close);
  c_bucket_empty_sweep :
  cover property (sweep_waits_for_token);
  c_bucket_empty_end :
  cover property (end_without_token);
  c_sweep_entry_closed :
  cover property (sweep_found_closed);
  c_sweep_waits_for_packet :
  cover property (sweep_waits_for_packet);
  c_sweep_beside_end_beat :
  cover property (sweep_beside_end);
  c_end_behind_pending_close :
  cover property (end_behind_pending);
  c_full_close :
  cover property (full_close);
  c_tight_close :
  cover property (tight_close);

endmodule

// =============================================================================
// Fetch points
// =============================================================================

module lps_cover_itm_fetch (
    input logic clk,
    input logic rst_n,
    input logic pick_waits_for_entry
);

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  c_head_cache_full :
  cover property (pick_waits_for_entry);

endmodule

// =============================================================================
// APB points of the ITM register block
// =============================================================================

module lps_cover_itm_apb (
    input logic pclk,
    input logic presetn,
    input logic rst_n,
    input logic psel,
    input logic pready,
    input logic pslverr
);

  // Counted apart from the synchronizer of the block, so that a point does
  // not depend on the logic it covers.
  logic [1:0] core_reset_seen;
  logic       presetn_before;

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) core_reset_seen <= '0;
    else core_reset_seen <= {core_reset_seen[0], 1'b1};
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) presetn_before <= 1'b0;
    else presetn_before <= 1'b1;
  end

  default clocking cb @(posedge pclk);
  endclocking

  c_apb_error_in_core_reset :
  cover property (disable iff (!presetn) pready && pslverr && core_reset_seen != 2'b11);
  c_apb_error_core_up :
  cover property (disable iff (!presetn) pready && pslverr && core_reset_seen == 2'b11);
  c_apb_first_cycle_after_reset :
  cover property (psel && presetn && !presetn_before);

endmodule

// =============================================================================
// Bindings
// =============================================================================

bind lps_itm_top lps_cover_itm #(
    .CFG(CFG)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .presetn     (presetn),
    .phase       (phase),
    .pkt_start   (pkt_valid && pkt_ready && pkt_beat.sop),
    .pkt_length  (pkt_beat.meta.length),
    .grant_valid (grant_valid),
    .grant_word  (grant_word),
    .ing_valid   (ing_valid),
    .ing_word    (ing_word),
    .cell_valid  (cell_valid),
    .cell_first  (cell_first),
    .cell_header (cell_data[HDR_W-1:0]),
    .close_valid (close_valid),
    .close_ready (close_ready),
    .aw_taken    (m_axi_awvalid && m_axi_awready),
    .b_taken     (m_axi_bvalid && m_axi_bready),
    .b_waiting   (m_axi_bvalid && !m_axi_bready),
    .ar_taken    (m_axi_arvalid && m_axi_arready),
    .r_last_taken(m_axi_rvalid && m_axi_rready && m_axi_r.last),
    .settings    (settings),
    .status      (status),
    .events      (events),
    .depart      (depart),
    .irq         (irq)
);

bind lps_itm_pack lps_cover_itm_pack u_cover_pack (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_close(sweep_close),
    .sweep_waits_for_token(cand_valid && cand_live && !token_ready),
    .sweep_found_closed(cand_valid && !cand_live),
    .sweep_waits_for_packet(cand_valid && cand_live && pkt_active && cur_voq == cand_voq),
    .sweep_beside_end(take && pack_beat.eop && cand_valid && cand_live && cand_voq == voq),
    .end_without_token     (take && pack_beat.eop && !spill && !tight && !voq_held[voq] &&
                            !close_pending && !token_ready),
    .end_behind_pending    (take && pack_beat.eop && !spill && !tight && !voq_held[voq] &&
                            close_pending),
    .full_close(take && spill),
    .tight_close(take && end_close && tight)
);

bind lps_itm_fetch lps_cover_itm_fetch u_cover_fetch (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pick_waits_for_entry(pick_q.valid && !free_any)
);

bind lps_itm_csr lps_cover_itm_apb u_cover_apb (
    .pclk   (pclk),
    .presetn(presetn),
    .rst_n  (rst_n),
    .psel   (psel),
    .pready (pready),
    .pslverr(pslverr)
);
