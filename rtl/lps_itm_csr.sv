// =============================================================================
// lps_itm_csr.sv : APB4 registers, counters and interrupt
// =============================================================================

module lps_itm_csr
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG   = LPS_ITM_CFG_IQ,
    parameter type          req_t = lps_itm_csr_req_t,
    parameter type          rsp_t = lps_itm_csr_rsp_t
) (
    input  logic        pclk,
    input  logic        presetn,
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
    output logic        irq,

    input logic clk,
    input logic rst_n,

    output lps_itm_settings_t settings,
    input  lps_itm_status_t   status,
    input  lps_itm_events_t   events,

    output lps_itm_voq_rd_req_t               voq_rd_req,
    input  lps_itm_voq_rd_rsp_t               voq_rd_rsp,
    input  logic                [CELLS_W-1:0] voq_occupancy
);

  // ===========================================================================
  // Core reset and handshake synchronizers
  // ===========================================================================

  // The request flop and the pclk copies of the core state are reset by rst_n,
  // not presetn, so a request outstanding at an APB reset is completed by the
  // core and released before the next access starts. core_up holds them at
  // their reset value for two more edges after the asynchronous release.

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
  req_t       access;
  rsp_t       response;
  logic       unused_prot;

  // A select seen while presetn is low must not raise the request, which
  // lives in the core reset domain. apb_live delays the first start after an
  // APB reset by one cycle.
  assign start = apb_live && (apb_state == APB_IDLE) && psel && core_up && !request && !ack_seen;

  assign unused_prot = ^pprot;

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
      access.wdata <= pwdata;
      access.strb  <= pstrb;
    end
  end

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

  lps_itm_csr_core #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (request),
      .access       (access),
      .ack          (ack),
      .response     (response),
      .irq_level    (irq_level),
      .settings     (settings),
      .status       (status),
      .events       (events),
      .voq_rd_req   (voq_rd_req),
      .voq_rd_rsp   (voq_rd_rsp),
      .voq_occupancy(voq_occupancy)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [48:0] apb_operands;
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

  default disable iff (!presetn);

  // APB4 master
  a_apb_setup_one_cycle :
  assert property (apb_setup |=> apb_access);

  a_apb_access_after_setup :
  assert property (apb_access |-> $past(apb_setup || apb_waiting));

  a_apb_stable :
  assert property (apb_pending |=> $stable(apb_operands));

  // APB4 slave
  a_apb_ready_in_access :
  assert property (pready |-> apb_access);

  a_apb_ready_single :
  assert property (pready |=> !pready);

  a_apb_error_with_ready :
  assert property (pslverr |-> pready);

  a_apb_no_ready_in_reset :
  assert property (disable iff (1'b0) !presetn |-> !pready && !pslverr);

  a_apb_error_in_core_reset :
  assert property ((pready && !$past(core_up)) |-> pslverr);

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
