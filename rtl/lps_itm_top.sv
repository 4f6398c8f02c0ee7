// =============================================================================
// lps_itm_top.sv : Lipsia-ITM ingress traffic manager top level
// =============================================================================

module lps_itm_top
  import lps_pkg::PORT_W;
  import lps_pkg::WORD_W;
  import lps_pkg::SLOT_W;
  import lps_pkg::PHASE_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG        = LPS_ITM_CFG_IQ,
    parameter  type          axi_w_t    = lps_itm_axi_w512_t,
    parameter  type          axi_r_t    = lps_itm_axi_r512_t,
    parameter  type          pkt_beat_t = lps_itm_pkt_beat_t,
    localparam int unsigned  G          = CFG.grants
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic [PORT_W-1:0] card_port,
    output logic              slot_start,

    input  logic      pkt_valid,
    output logic      pkt_ready,
    input  pkt_beat_t pkt_beat,

    input  logic              grant_valid,
    input  logic [WORD_W-1:0] grant_word,
    output logic              ing_valid,
    output logic [WORD_W-1:0] ing_word,

    output logic              cell_valid,
    output logic              cell_first,
    output logic [BEAT_W-1:0] cell_data,

    input logic [3:0][7:0] eg_freed,
    input logic [3:0]      eg_empty,
    input logic            eg_xoff,

    output lps_itm_axi_a_t m_axi_aw,
    output logic           m_axi_awvalid,
    input  logic           m_axi_awready,
    output axi_w_t         m_axi_w,
    output logic           m_axi_wvalid,
    input  logic           m_axi_wready,
    input  lps_itm_axi_b_t m_axi_b,
    input  logic           m_axi_bvalid,
    output logic           m_axi_bready,
    output lps_itm_axi_a_t m_axi_ar,
    output logic           m_axi_arvalid,
    input  logic           m_axi_arready,
    input  axi_r_t         m_axi_r,
    input  logic           m_axi_rvalid,
    output logic           m_axi_rready,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  localparam int unsigned V = CFG.outputs * CFG.classes;

  // ===========================================================================
  // Slot timer
  // ===========================================================================

  logic [PHASE_W-1:0] phase;
  logic [ SLOT_W-1:0] slot;

  lps_slot_timer u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .slot (slot)
  );

  assign slot_start = phase == '0;

  // ===========================================================================
  // Unit connections
  // ===========================================================================

  lps_itm_settings_t                          settings;
  lps_itm_status_t                            status;
  lps_itm_events_t                            events;

  // packet path
  logic                                       pack_valid;
  logic                                       pack_ready;
  lps_itm_pack_beat_t                         pack_beat;
  lps_itm_adm_req_t                           adm_req;
  lps_itm_adm_rsp_t                           adm_rsp;
  lps_itm_pack_evt_t                          pack_evt;
  logic                [               V-1:0] voq_held;
  logic                                       close_valid;
  logic                                       close_ready;
  logic                [          CELL_W-1:0] close_cell;

  // queues and DRAM
  logic                                       wdesc_valid;
  logic                                       wdesc_ready;
  lps_itm_wdesc_t                             wdesc;
  lps_itm_wdone_t                             wdone;
  logic                                       record_room;
  lps_itm_record_t     [                 1:0] record_head;
  logic                [                 1:0] record_pop;
  lps_itm_voq_req_t                           floc_req;
  logic                                       floc_ready;
  lps_itm_floc_t                              floc_rsp;
  lps_itm_release_t    [               G-1:0] release_cell;
  logic                                       rd_valid;
  logic                                       rd_ready;
  lps_itm_rd_req_t                            rd_req;
  lps_itm_rd_cell_t                           rd_cell;

  // grant path
  lps_itm_grant_t      [               G-1:0] recv_grant;
  lps_itm_grant_t      [               G-1:0] proc_grant;
  lps_itm_grant_t      [                 1:0] announce;
  lps_itm_voq_req_t                           snap_req;
  logic                [lps_pkg::COUNT_W-1:0] snap_count;
  lps_itm_depart_t     [               G-1:0] depart;
  logic                                       hc_rd_valid;
  logic                [           TAG_W-1:0] hc_rd_tag;
  logic                [          CELL_W-1:0] hc_rd_data;
  logic                                       hc_free_valid;
  logic                [           TAG_W-1:0] hc_free_tag;

  // register window
  lps_itm_voq_rd_req_t                        voq_rd_req;
  lps_itm_voq_rd_rsp_t                        voq_rd_rsp;
  logic                [         CELLS_W-1:0] voq_occupancy;

  // ===========================================================================
  // Packet input and packing
  // ===========================================================================

  lps_itm_rx #(
      .CFG        (CFG),
      .pkt_beat_t (pkt_beat_t),
      .pack_beat_t(lps_itm_pack_beat_t),
      .adm_req_t  (lps_itm_adm_req_t),
      .adm_rsp_t  (lps_itm_adm_rsp_t)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (settings.enable),
      .ready         (status.ready),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt_beat      (pkt_beat),
      .adm_req       (adm_req),
      .adm_rsp       (adm_rsp),
      .pack_valid    (pack_valid),
      .pack_ready    (pack_ready),
      .pack_beat     (pack_beat),
      .pkt_accepted  (events.pkt_accepted),
      .drop_meta     (events.drop_meta),
      .drop_not_ready(events.drop_not_ready),
      .drop_admission(events.drop_admission),
      .aborted       (events.aborted),
      .event_class   (events.pkt_class),
      .event_length  (events.pkt_length)
  );

  lps_itm_pack #(
      .CFG        (CFG),
      .pack_beat_t(lps_itm_pack_beat_t),
      .pack_evt_t (lps_itm_pack_evt_t)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .slot         (slot),
      .card_port    (card_port),
      .flush_timeout(settings.flush_timeout),
      .bucket_rate  (settings.bucket_rate),
      .bucket_depth (settings.bucket_depth),
      .pack_valid   (pack_valid),
      .pack_ready   (pack_ready),
      .pack_beat    (pack_beat),
      .voq_held     (voq_held),
      .pack_evt     (pack_evt),
      .close_valid  (close_valid),
      .close_ready  (close_ready),
      .close_cell   (close_cell),
      .cell_closed  (events.cell_closed),
      .early_close  (events.early_close)
  );

  // ===========================================================================
  // Queues, pages and DRAM
  // ===========================================================================

  lps_itm_qm #(
      .CFG       (CFG),
      .adm_req_t (lps_itm_adm_req_t),
      .adm_rsp_t (lps_itm_adm_rsp_t),
      .pack_evt_t(lps_itm_pack_evt_t)
  ) u_qm (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (settings.enable),
      .dram_pages  (settings.dram_pages),
      .adm_reserve (settings.adm_reserve),
      .adm_cap     (settings.adm_cap),
      .adm_alpha   (settings.adm_alpha),
      .adm_req     (adm_req),
      .adm_rsp     (adm_rsp),
      .pack_evt    (pack_evt),
      .voq_held    (voq_held),
      .wdesc_valid (wdesc_valid),
      .wdesc_ready (wdesc_ready),
      .wdesc       (wdesc),
      .wdone       (wdone),
      .record_room (record_room),
      .record_head (record_head),
      .record_pop  (record_pop),
      .floc_req    (floc_req),
      .floc_ready  (floc_ready),
      .floc_rsp    (floc_rsp),
      .release_cell(release_cell),
      .voq_rd_req  (voq_rd_req),
      .voq_rd_rsp  (voq_rd_rsp),
      .ready       (status.ready),
      .building    (status.building),
      .free_pages  (status.free_pages)
  );

  lps_itm_dram #(
      .CFG    (CFG),
      .axi_w_t(axi_w_t),
      .axi_r_t(axi_r_t)
  ) u_dram (
      .clk          (clk),
      .rst_n        (rst_n),
      .dram_base    (settings.dram_base),
      .close_valid  (close_valid),
      .close_ready  (close_ready),
      .close_cell   (close_cell),
      .wdesc_valid  (wdesc_valid),
      .wdesc_ready  (wdesc_ready),
      .wdesc        (wdesc),
      .wdone        (wdone),
      .record_room  (record_room),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_req       (rd_req),
      .rd_cell      (rd_cell),
      .m_axi_aw     (m_axi_aw),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_w      (m_axi_w),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_b      (m_axi_b),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_ar     (m_axi_ar),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_r      (m_axi_r),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .write_err    (events.dram_write_err),
      .read_err     (events.dram_read_err)
  );

  assign events.cell_written = m_axi_bvalid && m_axi_bready && m_axi_b.resp == AXI_RESP_OKAY;

  // ===========================================================================
  // Control link, fetch and departure
  // ===========================================================================

  lps_itm_link #(
      .CFG(CFG)
  ) u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .enable        (settings.enable),
      .grant_delay   (settings.grant_delay),
      .lock_loss     (settings.lock_loss),
      .grant_valid   (grant_valid),
      .grant_word    (grant_word),
      .ing_valid     (ing_valid),
      .ing_word      (ing_word),
      .eg_freed      (eg_freed),
      .eg_empty      (eg_empty),
      .eg_xoff       (eg_xoff),
      .recv_grant    (recv_grant),
      .proc_grant    (proc_grant),
      .snap_req      (snap_req),
      .snap_count    (snap_count),
      .record_head   (record_head),
      .record_pop    (record_pop),
      .announce      (announce),
      .locked        (status.locked),
      .withholding   (status.withholding),
      .grant_crc     (events.grant_crc),
      .grant_seq     (events.grant_seq),
      .grant_missing (events.grant_missing),
      .lock_lost     (events.lock_lost),
      .cell_announced(events.cell_announced)
  );

  lps_itm_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .recv_grant   (recv_grant),
      .proc_grant   (proc_grant),
      .announce     (announce),
      .snap_req     (snap_req),
      .snap_count   (snap_count),
      .floc_req     (floc_req),
      .floc_ready   (floc_ready),
      .floc_rsp     (floc_rsp),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_req       (rd_req),
      .rd_cell      (rd_cell),
      .depart       (depart),
      .hc_rd_valid  (hc_rd_valid),
      .hc_rd_tag    (hc_rd_tag),
      .hc_rd_data   (hc_rd_data),
      .hc_free_valid(hc_free_valid),
      .hc_free_tag  (hc_free_tag),
      .occ_voq      (voq_rd_req.voq),
      .occupancy    (voq_occupancy)
  );

  lps_itm_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .card_port    (card_port),
      .depart       (depart),
      .hc_rd_valid  (hc_rd_valid),
      .hc_rd_tag    (hc_rd_tag),
      .hc_rd_data   (hc_rd_data),
      .hc_free_valid(hc_free_valid),
      .hc_free_tag  (hc_free_tag),
      .release_cell (release_cell),
      .cell_valid   (cell_valid),
      .cell_first   (cell_first),
      .cell_data    (cell_data),
      .cell_departed(events.cell_departed),
      .null_late    (events.null_late),
      .null_phantom (events.null_phantom),
      .null_read_err(events.null_read_err)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  lps_itm_csr #(
      .CFG  (CFG),
      .req_t(lps_itm_csr_req_t),
      .rsp_t(lps_itm_csr_rsp_t)
  ) u_csr (
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .clk          (clk),
      .rst_n        (rst_n),
      .settings     (settings),
      .status       (status),
      .events       (events),
      .voq_rd_req   (voq_rd_req),
      .voq_rd_rsp   (voq_rd_rsp),
      .voq_occupancy(voq_occupancy)
  );

endmodule
