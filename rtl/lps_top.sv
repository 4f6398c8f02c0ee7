// =============================================================================
// lps_top.sv : Lipsia-SCH scheduler top level
// =============================================================================

module lps_top
  import lps_pkg::*;
  import lps_voq_pkg::lps_sweep_t;
#(
    parameter lps_cfg_t CFG = LPS_CFG_IQ64,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned E = CFG.engines
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic      [P-1:0]             rx_valid,
    input  logic      [P-1:0][WORD_W-1:0] rx_word,
    output logic      [P-1:0]             tx_valid,
    output logic      [P-1:0][WORD_W-1:0] tx_word,
    output logic                          slot_start,
    output lps_xbar_t [E-1:0][     P-1:0] xbar_cfg,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [13:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  // ===========================================================================
  // Core reset and slot timers
  // ===========================================================================

  // Every unit instance has its own copy of the core reset and of the slot
  // timer. The reset copies leave reset at the same edge, so the timer copies
  // stay equal, and each copy reaches one unit only, so that neither the
  // reset nor a phase register fans out across the whole block. The last copy
  // serves the register block and the timer of slot_start.
  localparam int unsigned UNIT_LINK = 0;
  localparam int unsigned UNIT_IMAGE = P;
  localparam int unsigned UNIT_CREDIT = P + 1;
  localparam int unsigned UNIT_REQ = P + 2;
  localparam int unsigned UNIT_ALIGN = P + 3;
  localparam int unsigned UNIT_GRANT_TX = P + 4;
  localparam int unsigned UNIT_MATCH = P + 5;
  localparam int unsigned UNITS = P + 5 + E;
  localparam int unsigned UNIT_CSR = UNITS;

  logic [    UNITS:0]              unit_rst_n;
  logic                            core_rst_n;
  logic [PHASE_W-1:0]              phase;
  logic [ SLOT_W-1:0]              slot;
  logic [  UNITS-1:0][PHASE_W-1:0] unit_phase;
  logic [  UNITS-1:0][ SLOT_W-1:0] unit_slot;

  lps_reset #(
      .COPIES(UNITS + 1)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .copy_rst_n(unit_rst_n)
  );

  assign core_rst_n = unit_rst_n[UNIT_CSR];

  lps_slot_timer u_timer (
      .clk  (clk),
      .rst_n(core_rst_n),
      .phase(phase),
      .slot (slot)
  );

  for (genvar u = 0; u < UNITS; u++) begin : g_timer
    lps_slot_timer u_timer (
        .clk  (clk),
        .rst_n(unit_rst_n[u]),
        .phase(unit_phase[u]),
        .slot (unit_slot[u])
    );
  end

  // The phase is 0 throughout the core reset, so the reset itself holds
  // slot_start low until phase 0 of slot 0.
  assign slot_start = core_rst_n && phase == PH_RX_SAMPLE;

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================

  lps_global_cfg_t                                   global_cfg;
  lps_port_cfg_t    [    P-1:0]                      port_cfg;
  lps_port_status_t [    P-1:0]                      port_status;
  lps_port_events_t [    P-1:0]                      port_events;
  lps_port_events_t [    P-1:0]                      rx_events;

  lps_rx_ops_t      [    P-1:0]                      rx_ops;
  lps_link_t        [    P-1:0]                      link;
  logic             [    P-1:0]                      link_down;
  logic             [    P-1:0]                      queue_full;

  logic             [RTT_W-1:0]                      rtt_max;
  logic                                              rtt_pending;

  logic             [    P-1:0][P-1:0][       C-1:0] nonempty;
  lps_res_evt_t     [    P-1:0]                      res_evt;
  lps_sweep_t                                        sweep;
  lps_ring_wr_t     [    P-1:0]                      ring_wr;
  lps_img_rd_req_t                                   img_rd_req;
  lps_img_rd_rsp_t                                   img_rd_rsp;

  logic             [    P-1:0][C-1:0]               class_ok;
  logic             [    E-1:0][P-1:0][       C-1:0] credit_ok;
  logic             [    P-1:0][C-1:0][CREDIT_W-1:0] credit;
  logic             [    P-1:0][  3:0]               audit;
  logic             [    P-1:0]                      credit_err;

  lps_grant_t       [    E-1:0][P-1:0]               accept;
  lps_grant_t       [    E-1:0][P-1:0]               commit;
  lps_xbar_t        [    E-1:0][P-1:0]               commit_xbar;
  logic             [    E-1:0][P-1:0][ CLASS_W-1:0] commit_class;
  logic             [    E-1:0]                      commit_strobe;

  lps_grant_t       [    E-1:0][P-1:0]               tx_rec;
  lps_grant_t       [    E-1:0][P-1:0]               cancelled;

  // ===========================================================================
  // Ingress links
  // ===========================================================================

  for (genvar p = 0; p < P; p++) begin : g_link
    lps_link_rx #(
        .CFG     (CFG),
        .rx_ops_t(lps_rx_ops_t)
    ) u_link_rx (
        .clk       (clk),
        .rst_n     (unit_rst_n[UNIT_LINK+p]),
        .phase     (unit_phase[UNIT_LINK+p]),
        .slot      (unit_slot[UNIT_LINK+p]),
        .rx_valid  (rx_valid[p]),
        .rx_word   (rx_word[p]),
        .global_cfg(global_cfg),
        .port_cfg  (port_cfg[p]),
        .rtt_max   (rtt_max),
        .hold      (rtt_pending),
        .queue_full(queue_full[p]),
        .ops       (rx_ops[p]),
        .link      (link[p]),
        .events    (rx_events[p])
    );

    assign link_down[p] = link[p].went_down;

    always_comb begin
      port_events[p]            = rx_events[p];
      port_events[p].missed     = res_evt[p].valid && res_evt[p].missed;
      port_events[p].ambiguous  = res_evt[p].valid && res_evt[p].ambiguous;
      port_events[p].credit_err = credit_err[p];
    end

    assign port_status[p] = '{
            state: link[p].state,
            suspect: link[p].suspect,
            rtt: link[p].rtt,
            delay: link[p].delay,
            xoff: link[p].xoff,
            audit: audit[p]
        };
  end

  // ===========================================================================
  // VOQ image
  // ===========================================================================

  lps_voq_image #(
      .CFG         (CFG),
      .rx_ops_t    (lps_rx_ops_t),
      .grant_t     (lps_grant_t),
      .img_rd_req_t(lps_img_rd_req_t),
      .img_rd_rsp_t(lps_img_rd_rsp_t)
  ) u_voq_image (
      .clk       (clk),
      .rst_n     (unit_rst_n[UNIT_IMAGE]),
      .phase     (unit_phase[UNIT_IMAGE]),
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
  // Egress flow control
  // ===========================================================================

  lps_credit #(
      .CFG    (CFG),
      .grant_t(lps_grant_t)
  ) u_credit (
      .clk        (clk),
      .rst_n      (unit_rst_n[UNIT_CREDIT]),
      .phase      (unit_phase[UNIT_CREDIT]),
      .link       (link),
      .global_cfg (global_cfg),
      .commit     (commit),
      .commit_xbar(commit_xbar),
      .res_evt    (res_evt),
      .cancelled  (cancelled),
      .sweep      (sweep),
      .class_ok   (class_ok),
      .credit_ok  (credit_ok),
      .credit     (credit),
      .audit      (audit),
      .credit_err (credit_err)
  );

  // ===========================================================================
  // Requests and matching engines
  // ===========================================================================

  logic [      P-1:0][P-1:0]        req_full;
  logic [      P-1:0][P-1:0]        req_first;
  logic [CLASS_W-1:0][P-1:0][P-1:0] req_class;

  lps_req #(
      .CFG(CFG)
  ) u_req (
      .clk         (clk),
      .rst_n       (unit_rst_n[UNIT_REQ]),
      .phase       (unit_phase[UNIT_REQ]),
      .global_cfg  (global_cfg),
      .port_cfg    (port_cfg),
      .link        (link),
      .nonempty    (nonempty),
      .class_ok    (class_ok),
      .commit_xbar (commit_xbar),
      .commit_class(commit_class),
      .req_full    (req_full),
      .req_first   (req_first),
      .req_class   (req_class)
  );

  for (genvar e = 0; e < E; e++) begin : g_engine
    lps_match #(
        .CFG    (CFG),
        .ENGINE (e),
        .grant_t(lps_grant_t)
    ) u_match (
        .clk          (clk),
        .rst_n        (unit_rst_n[UNIT_MATCH+e]),
        .phase        (unit_phase[UNIT_MATCH+e]),
        .slot         (unit_slot[UNIT_MATCH+e]),
        .req_full     (req_full),
        .req_first    (req_first),
        .req_class    (req_class),
        .nonempty     (nonempty),
        .credit_ok    (credit_ok[e]),
        .accept       (accept[e]),
        .commit       (commit[e]),
        .commit_xbar  (commit_xbar[e]),
        .commit_class (commit_class[e]),
        .commit_strobe(commit_strobe[e])
    );
  end

  // ===========================================================================
  // Alignment and grant transmission
  // ===========================================================================

  lps_align #(
      .CFG    (CFG),
      .grant_t(lps_grant_t)
  ) u_align (
      .clk          (clk),
      .rst_n        (unit_rst_n[UNIT_ALIGN]),
      .phase        (unit_phase[UNIT_ALIGN]),
      .slot         (unit_slot[UNIT_ALIGN]),
      .commit       (commit),
      .commit_xbar  (commit_xbar),
      .commit_strobe(commit_strobe),
      .link         (link),
      .rtt_cfg      (global_cfg.rtt_max),
      .rtt_max      (rtt_max),
      .rtt_pending  (rtt_pending),
      .tx_rec       (tx_rec),
      .cancelled    (cancelled),
      .xbar_cfg     (xbar_cfg)
  );

  lps_grant_tx #(
      .CFG    (CFG),
      .grant_t(lps_grant_t)
  ) u_grant_tx (
      .clk     (clk),
      .rst_n   (unit_rst_n[UNIT_GRANT_TX]),
      .phase   (unit_phase[UNIT_GRANT_TX]),
      .slot    (unit_slot[UNIT_GRANT_TX]),
      .tx_rec  (tx_rec),
      .link    (link),
      .tx_valid(tx_valid),
      .tx_word (tx_word),
      .ring_wr (ring_wr)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  lps_csr #(
      .CFG         (CFG),
      .img_rd_req_t(lps_img_rd_req_t),
      .img_rd_rsp_t(lps_img_rd_rsp_t),
      .csr_req_t   (lps_csr_req_t),
      .csr_rsp_t   (lps_csr_rsp_t)
  ) u_csr (
      .pclk       (pclk),
      .presetn    (presetn),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .clk        (clk),
      .rst_n      (core_rst_n),
      .global_cfg (global_cfg),
      .port_cfg   (port_cfg),
      .port_status(port_status),
      .port_events(port_events),
      .rtt_pending(rtt_pending),
      .slot       (slot),
      .phase      (phase),
      .credit     (credit),
      .img_rd_req (img_rd_req),
      .img_rd_rsp (img_rd_rsp)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar u = 0; u < UNITS; u++) begin : g_assert_timer
    a_timer_copy :
    assert property (@(posedge clk) disable iff (!core_rst_n)
      unit_phase[u] == phase && unit_slot[u] == slot);
  end

  a_slot_start_once :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    slot_start |=> !slot_start [* (SLOT_CYCLES - 1)]);
`endif

endmodule
