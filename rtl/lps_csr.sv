// =============================================================================
// lps_csr.sv : APB4 register file and core crossing
// =============================================================================

module lps_csr
  import lps_pkg::*;
#(
    parameter  lps_cfg_t    CFG          = LPS_CFG_IQ64,
    parameter  type         img_rd_req_t = lps_img_rd_req_t,
    parameter  type         img_rd_rsp_t = lps_img_rd_rsp_t,
    parameter  type         csr_req_t    = lps_csr_req_t,
    parameter  type         csr_rsp_t    = lps_csr_rsp_t,
    localparam int unsigned P            = CFG.ports,
    localparam int unsigned C            = CFG.classes
) (
    input  logic                                                pclk,
    input  logic                                                presetn,
    input  logic                                                psel,
    input  logic                                                penable,
    input  logic                                                pwrite,
    input  logic             [       13:0]                      paddr,
    input  logic             [       31:0]                      pwdata,
    input  logic             [        3:0]                      pstrb,
    input  logic             [        2:0]                      pprot,
    output logic             [       31:0]                      prdata,
    output logic                                                pready,
    output logic                                                pslverr,
    output logic                                                irq,
    input  logic                                                clk,
    input  logic                                                rst_n,
    output lps_global_cfg_t                                     global_cfg,
    output lps_port_cfg_t    [      P-1:0]                      port_cfg,
    input  lps_port_status_t [      P-1:0]                      port_status,
    input  lps_port_events_t [      P-1:0]                      port_events,
    input  logic                                                rtt_pending,
    input  logic             [ SLOT_W-1:0]                      slot,
    input  logic             [PHASE_W-1:0]                      phase,
    input  logic             [      P-1:0][C-1:0][CREDIT_W-1:0] credit,
    output img_rd_req_t                                         img_rd_req,
    input  img_rd_rsp_t                                         img_rd_rsp
);

  localparam int unsigned LANES = CSR_LANES;

  // ===========================================================================
  // Reset-domain crossings
  // ===========================================================================

  // Each reset reaches the flops of the other reset domain only through
  // lps_sync. The request to the core is clocked by pclk and reset by rst_n,
  // so that an APB reset cannot disturb a handshake in flight.

  logic core_live;
  logic core_up;
  logic ack;
  logic ack_seen;
  logic ack_quiet;
  logic armed;
  logic handoff_free;
  logic request_quiet;
  logic apb_core_down;
  logic apb_request;
  logic irq_level;

  // core reset, asserted at once on the request side
  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_core_live_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (1'b1),
      .q    (core_live)
  );

  // core reset as the access state machine sees it
  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_core_up_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (core_live),
      .q    (core_up)
  );

  // APB request to the request side, reset to not quiet
  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_request_quiet_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (!apb_request),
      .q    (request_quiet)
  );

  // request side ready for a new access
  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_handoff_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (armed),
      .q    (handoff_free)
  );

  // core reset as the APB side has seen it, reset to not seen
  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_apb_core_down_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (!core_up),
      .q    (apb_core_down)
  );

  // acknowledge to the request side
  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (ack),
      .q    (ack_seen)
  );

  // acknowledge to the APB side, reset to not quiet
  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_ack_quiet_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (!ack),
      .q    (ack_quiet)
  );

  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_irq_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (irq_level),
      .q    (irq)
  );

  // ===========================================================================
  // Request side
  // ===========================================================================

  logic request;
  logic launch;
  logic low_seen;
  logic reset_known;

  // A request is launched only after the APB request has been sampled low
  // since the previous launch. After a core reset the APB side can still take
  // an access on its stale view of the core, and will answer it with pslverr,
  // so only a low sampled once the APB side has shown the reset and then the
  // core up again counts.
  assign launch = low_seen && !request_quiet && !request && !ack_seen;

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      reset_known <= 1'b0;
      low_seen    <= 1'b0;
      armed       <= 1'b0;
      request     <= 1'b0;
    end else begin
      if (apb_core_down) reset_known <= 1'b1;
      if (launch) begin
        low_seen <= 1'b0;
        armed    <= 1'b0;
        request  <= 1'b1;
      end else begin
        if (ack_seen) request <= 1'b0;
        if (reset_known && !apb_core_down && request_quiet) low_seen <= 1'b1;
        if (low_seen && !request && !ack_seen) armed <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Held access
  // ===========================================================================

  // One-hot states beside the all-zero reset, so that idle and wait are single
  // flops. Both reach other domains, and a reset can only lower them.
  typedef enum logic [2:0] {
    APB_RESET = 3'b000,
    APB_IDLE  = 3'b001,
    APB_WAIT  = 3'b010,
    APB_DONE  = 3'b100
  } apb_state_e;

  localparam int unsigned IDLE_BIT = 0;
  localparam int unsigned WAIT_BIT = 1;

  // The request side can still launch a request sampled before presetn fell
  // two edges after the fall. The APB side stays in reset for five edges
  // after the release, so that its first look at handoff_free is taken after
  // that. Later starts follow the acknowledge alone.
  localparam int unsigned SETTLE_CYCLES = 5;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES);

  apb_state_e                apb_state;
  logic       [SETTLE_W-1:0] apb_settle;
  logic                      handoff_known;
  logic                      start;
  csr_req_t                  access;
  csr_rsp_t                  response;
  logic                      unused_lane;

  assign apb_request = apb_state[WAIT_BIT];

  // Every term of start is lowered by presetn and none is raised, so an APB
  // reset can load the held access only at the edge of a start it cuts short.
  // The request of that start is never sampled high by the request side.
  assign start = apb_state[IDLE_BIT] && psel && core_up && ack_quiet &&
      (handoff_free || handoff_known);

  // Held operands carry no reset. They change only at a start, and a start
  // waits until the core has let go of the previous access.
  always_ff @(posedge pclk) begin
    if (start) begin
      access.addr  <= paddr;
      access.write <= pwrite;
      access.wdata <= pwdata[LANES*8-1:0];
      access.strb  <= pstrb[LANES-1:0];
    end
  end

  // byte lane 3 holds no writable field, and pprot is ignored
  assign unused_lane = ^{pwdata[31:LANES*8], pstrb[3:LANES], pprot};

  // ===========================================================================
  // Access state machine
  // ===========================================================================

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state     <= APB_RESET;
      apb_settle    <= '0;
      handoff_known <= 1'b0;
      pready        <= 1'b0;
      pslverr       <= 1'b0;
      prdata        <= '0;
    end else begin
      if (start) handoff_known <= 1'b1;
      case (apb_state)
        APB_RESET: begin
          if (apb_settle == SETTLE_W'(SETTLE_CYCLES - 1)) begin
            apb_state <= APB_IDLE;
          end else begin
            apb_settle <= apb_settle + 1'b1;
          end
        end
        APB_IDLE: begin
          if (psel && !core_up) begin
            apb_state <= APB_DONE;
            pready    <= 1'b1;
            pslverr   <= 1'b1;
            prdata    <= '0;
          end else if (start) begin
            apb_state <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (!core_up) begin
            apb_state <= APB_DONE;
            pready    <= 1'b1;
            pslverr   <= 1'b1;
            prdata    <= '0;
          end else if (!ack_quiet) begin
            apb_state <= APB_DONE;
            pready    <= 1'b1;
            pslverr   <= response.err;
            prdata    <= response.rdata;
          end
        end
        default: begin
          apb_state <= APB_IDLE;
          pready    <= 1'b0;
          pslverr   <= 1'b0;
        end
      endcase
    end
  end

  // ===========================================================================
  // Core-domain registers
  // ===========================================================================

  lps_csr_core #(
      .CFG         (CFG),
      .img_rd_req_t(img_rd_req_t),
      .img_rd_rsp_t(img_rd_rsp_t),
      .csr_req_t   (csr_req_t),
      .csr_rsp_t   (csr_rsp_t)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .access     (access),
      .ack        (ack),
      .response   (response),
      .irq_level  (irq_level),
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
  logic [50:0] apb_operands;
  logic        apb_setup;
  logic        apb_access;
  logic        apb_pending;
  logic        apb_waiting;

  assign apb_operands = {paddr, pwrite, pwrite ? {pwdata, pstrb} : 36'd0};
  assign apb_setup    = psel && !penable;
  assign apb_access   = psel && penable;
  assign apb_pending  = psel && !(penable && pready);
  assign apb_waiting  = apb_access && !pready;

  // The simulator tests disable iff at the clock only, so a reset pulse
  // between two pclk edges would not end the attempts that span it. Each
  // flop below holds the pulse until the next pclk edge has sampled it.
  logic core_reset_seen;
  logic apb_reset_seen;
  logic core_off;
  logic apb_off;

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) core_reset_seen <= 1'b1;
    else core_reset_seen <= 1'b0;
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) apb_reset_seen <= 1'b1;
    else apb_reset_seen <= 1'b0;
  end

  assign core_off = !rst_n || core_reset_seen;
  assign apb_off  = !presetn || apb_reset_seen;

  default clocking @(posedge pclk);
  endclocking

  // APB4 master
  a_apb_setup_one_cycle :
  assert property (disable iff (apb_off) apb_setup |=> apb_access);

  a_apb_access_after_setup :
  assert property (disable iff (apb_off) apb_access |-> $past(apb_setup || apb_waiting));

  a_apb_stable :
  assert property (disable iff (apb_off) apb_pending |=> $stable(apb_operands));

  // APB4 slave
  a_apb_ready_in_access :
  assert property (disable iff (apb_off) pready |-> apb_access);

  a_apb_ready_single :
  assert property (disable iff (apb_off) pready |=> !pready);

  a_apb_error_with_ready :
  assert property (disable iff (apb_off) pslverr |-> pready);

  a_apb_no_ready_in_reset :
  assert property (!presetn |-> !pready && !pslverr);

  a_apb_error_in_core_reset :
  assert property (disable iff (apb_off) (pready && !$past(core_up)) |-> pslverr);

  // APB side of the crossing
  a_waiting_error_in_core_reset :
  assert property (disable iff (apb_off) (apb_state == APB_WAIT && !core_up) |=> pready && pslverr);

  a_start_after_settle :
  assert property (disable iff (apb_off) start |-> apb_settle == SETTLE_W'(SETTLE_CYCLES - 1));

  a_access_held_in_wait :
  assert property (disable iff (apb_off) apb_request |=> $stable(access));

  a_apb_state_one_hot :
  assert property (disable iff (apb_off) $onehot0(apb_state));

  // request side of the core handshake
  a_request_until_ack :
  assert property (disable iff (core_off) (request && !ack_seen) |=> request);

  a_request_after_release :
  assert property (disable iff (core_off) $rose(request) |-> !$past(ack_seen));

  a_request_released_on_ack :
  assert property (disable iff (core_off) $fell(request) |-> $past(ack_seen));

  a_request_after_low :
  assert property (disable iff (core_off) $rose(request) |-> $past(low_seen && !request_quiet));

  a_armed_at_rest :
  assert property (disable iff (core_off) armed |-> !request && !ack_seen && reset_known);

  a_operands_stable :
  assert property (disable iff (core_off) request |=> $stable(access));
`endif

endmodule
