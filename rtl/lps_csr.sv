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
  // Core reset and handshake synchronizers
  // ===========================================================================

  // The request flop and the pclk copies of the core state are reset by rst_n,
  // not presetn. A request outstanding at an APB reset is then completed by
  // the core and released before the next access starts. Their release is
  // asynchronous to pclk but safe, because core_up holds them at their reset
  // value for two more edges.

  logic core_up;
  logic ack;
  logic ack_seen;
  logic irq_level;

  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_core_up_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (1'b1),
      .q    (core_up)
  );

  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (ack),
      .q    (ack_seen)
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
  // Request and held access
  // ===========================================================================

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_DONE = 2'd2
  } apb_state_e;

  apb_state_e apb_state;
  logic       apb_live;
  logic       request;
  logic       start;
  csr_req_t   access;
  csr_rsp_t   response;
  logic       unused_lane;

  // A select seen while presetn is low must not raise the request, which
  // lives in the core reset domain. apb_live delays the first start after an
  // APB reset by one cycle.
  assign start = apb_live && (apb_state == APB_IDLE) && psel && core_up && !request && !ack_seen;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_live <= 1'b0;
    end else begin
      apb_live <= 1'b1;
    end
  end

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      request <= 1'b0;
    end else if (!core_up || ack_seen) begin
      request <= 1'b0;
    end else if (start) begin
      request <= 1'b1;
    end
  end

  // Held operands carry no reset because the core reads them only while the
  // request is up, and they must survive an APB reset for the same reason.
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
      apb_state <= APB_IDLE;
      pready    <= 1'b0;
      pslverr   <= 1'b0;
      prdata    <= '0;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          if (apb_live && psel && !core_up) begin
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
          end else if (ack_seen) begin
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

  default clocking @(posedge pclk);
  endclocking

  // APB4 master
  a_apb_setup_one_cycle :
  assert property (disable iff (!presetn) apb_setup |=> apb_access);

  a_apb_access_after_setup :
  assert property (disable iff (!presetn) apb_access |-> $past(apb_setup || apb_waiting));

  a_apb_stable :
  assert property (disable iff (!presetn) apb_pending |=> $stable(apb_operands));

  // APB4 slave
  a_apb_ready_in_access :
  assert property (disable iff (!presetn) pready |-> apb_access);

  a_apb_ready_single :
  assert property (disable iff (!presetn) pready |=> !pready);

  a_apb_error_with_ready :
  assert property (disable iff (!presetn) pslverr |-> pready);

  a_apb_no_ready_in_reset :
  assert property (!presetn |-> !pready && !pslverr);

  a_apb_error_in_core_reset :
  assert property (disable iff (!presetn) (pready && !$past(core_up)) |-> pslverr);

  // request side of the core handshake
  a_request_until_ack :
  assert property (disable iff (!rst_n) (request && !ack_seen && core_up) |=> request);

  a_request_after_release :
  assert property (disable iff (!rst_n) $rose(request) |-> !$past(ack_seen));

  a_request_released_on_ack :
  assert property (disable iff (!rst_n) $fell(request) |-> $past(ack_seen) || !$past(core_up));

  a_request_not_in_apb_reset :
  assert property (disable iff (!rst_n) $rose(request) |-> $past(apb_live));

  a_operands_stable :
  assert property (disable iff (!rst_n) request ##1 request |-> $stable(access));
`endif

endmodule
