// =============================================================================
// lps_csr_core.sv : core-domain registers, counters and access sequencer
// =============================================================================

module lps_csr_core
  import lps_pkg::*;
#(
    parameter  lps_cfg_t    CFG          = LPS_CFG_IQ64,
    parameter  type         img_rd_req_t = lps_img_rd_req_t,
    parameter  type         img_rd_rsp_t = lps_img_rd_rsp_t,
    parameter  type         csr_req_t    = lps_csr_req_t,
    parameter  type         csr_rsp_t    = lps_csr_rsp_t,
    localparam int unsigned P            = CFG.ports,
    localparam int unsigned C            = CFG.classes,
    localparam int unsigned LANES        = CSR_LANES
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                request,
    input  csr_req_t                                            access,
    output logic                                                ack,
    output csr_rsp_t                                            response,
    output logic                                                irq_level,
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

  // ===========================================================================
  // Held access and response
  // ===========================================================================

  logic [       13:0] access_addr;
  logic               access_write;
  logic [LANES*8-1:0] access_wdata;
  logic [  LANES-1:0] access_strb;
  logic [       31:0] response_rdata;
  logic               response_err;

  assign access_addr  = access.addr;
  assign access_write = access.write;
  assign access_wdata = access.wdata;
  assign access_strb  = access.strb;
  assign response     = '{rdata: response_rdata, err: response_err};

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] WORD_BUILD_ID = 12'h000;
  localparam logic [11:0] WORD_CTRL = 12'h001;
  localparam logic [11:0] WORD_LINK_CFG = 12'h002;
  localparam logic [11:0] WORD_CREDIT_CFG = 12'h003;
  localparam logic [11:0] WORD_IRQ_STATUS = 12'h004;
  localparam logic [11:0] WORD_IRQ_ENABLE = 12'h005;
  localparam logic [11:0] WORD_IMG_SEL = 12'h006;
  localparam logic [11:0] WORD_IMG_DATA = 12'h007;
  localparam logic [11:0] WORD_SLOT = 12'h008;

  localparam logic [3:0] WORD_PORT_CTRL = 4'h0;
  localparam logic [3:0] WORD_PORT_STATUS = 4'h1;
  localparam logic [3:0] WORD_QUANTUM = 4'h2;
  localparam logic [3:0] WORD_CREDIT = 4'h3;
  localparam logic [3:0] WORD_COUNT_FIRST = 4'h4;
  localparam logic [3:0] WORD_COUNT_LAST = 4'hC;

  localparam logic [1:0] REGION_GLOBAL = 2'b00;
  localparam logic [1:0] REGION_PORT = 2'b01;

  localparam int unsigned EVENTS = $bits(lps_port_events_t);
  localparam int unsigned COUNT_SEL_W = $clog2(EVENTS);
  localparam int unsigned EVENT_COUNT_W = 16;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned PORT_SEL_W = (P > 1) ? $clog2(P) : 1;

  localparam lps_global_cfg_t GLOBAL_RESET = '{
      enable: 1'b0,
      rtt_max: RTT_W'(64),
      up_thresh: 8'd8,
      down_thresh: 8'd4,
      down_window: 8'd32,
      credit_cap: CREDIT_W'(128)
  };

  localparam lps_port_cfg_t PORT_RESET = '{
      enable: 1'b1,
      force_down: 1'b0,
      quantum: {3{QUANTUM_W'(1)}}
  };

  // ===========================================================================
  // Access sequencer
  // ===========================================================================

  // One-hot states, so that the execute bit is a single flop that a core
  // reset can only lower. It is the load enable of the response registers,
  // which carry no reset.
  typedef enum logic [2:0] {
    ACCESS_IDLE    = 3'b000,
    ACCESS_SELECT  = 3'b001,
    ACCESS_EXECUTE = 3'b010,
    ACCESS_DONE    = 3'b100
  } access_state_e;

  localparam int unsigned EXECUTE_BIT = 1;

  access_state_e access_state;
  logic          request_seen;
  logic          execute;
  logic          port_read;
  logic          sample_cycle;
  logic          select_done;

  lps_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_request_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (request),
      .q    (request_seen)
  );

  // ack rises one cycle after the response is loaded. A core reset can cut
  // ack to a pulse that the APB side samples, and the response it then takes
  // has settled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state <= ACCESS_IDLE;
      ack          <= 1'b0;
    end else begin
      case (access_state)
        ACCESS_IDLE:    if (request_seen) access_state <= ACCESS_SELECT;
        ACCESS_SELECT:  if (select_done) access_state <= ACCESS_EXECUTE;
        ACCESS_EXECUTE: access_state <= ACCESS_DONE;
        ACCESS_DONE: begin
          if (!request_seen) begin
            access_state <= ACCESS_IDLE;
            ack          <= 1'b0;
          end else begin
            ack <= 1'b1;
          end
        end
        default:        access_state <= ACCESS_IDLE;
      endcase
    end
  end

  assign execute = access_state[EXECUTE_BIT];

  // Port registers are read in the phase in which engine A samples its
  // requests, so that CREDIT and the audit bits match what that sampling saw.
  assign select_done = !port_read || sample_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_cycle <= (PHASE_W'(0) == PH_SAMPLE_A);
    end else begin
      sample_cycle <= (phase + PHASE_W'(1) == PH_SAMPLE_A);
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [            1:0] region;
  logic [           11:0] global_word;
  logic [     PORT_W-1:0] port_field;
  logic [ PORT_SEL_W-1:0] port_index;
  logic [            3:0] port_word;
  logic [COUNT_SEL_W-1:0] count_index;
  logic                   aligned;
  logic                   global_hit;
  logic                   port_hit;

  assign region = access_addr[13:12];
  assign global_word = {2'b00, access_addr[11:2]};
  assign port_field = access_addr[11:6];
  assign port_index = PORT_SEL_W'(port_field);
  assign port_word = access_addr[5:2];
  assign count_index = COUNT_SEL_W'(port_word - WORD_COUNT_FIRST);
  assign aligned = (access_addr[1:0] == 2'b00);

  assign global_hit = aligned && (region == REGION_GLOBAL) && (global_word <= WORD_SLOT);
  assign port_hit    = aligned && (region == REGION_PORT) && (32'(port_field) < P)
                       && (port_word <= WORD_COUNT_LAST);
  assign port_read = port_hit && !access_write;

  // CTRL.R range
  logic [RTT_W-1:0] ctrl_rtt;
  logic             ctrl_range_err;

  assign ctrl_rtt = access_wdata[8+:RTT_W];
  assign ctrl_range_err = access_write && global_hit && (global_word == WORD_CTRL) &&
                          access_strb[1] && (ctrl_rtt == '0 || 32'(ctrl_rtt) > CFG.max_rtt);

  // per-register write strobes, valid in the execute cycle only
  logic write_global;
  logic write_port;
  logic write_ctrl;
  logic write_link_cfg;
  logic write_credit_cfg;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_img_sel;
  logic write_low_lanes;

  assign write_global     = execute && access_write && global_hit;
  assign write_port       = execute && access_write && port_hit;
  assign write_ctrl       = write_global && (global_word == WORD_CTRL) && !ctrl_range_err;
  assign write_link_cfg   = write_global && (global_word == WORD_LINK_CFG);
  assign write_credit_cfg = write_global && (global_word == WORD_CREDIT_CFG);
  assign write_irq_status = write_global && (global_word == WORD_IRQ_STATUS);
  assign write_irq_enable = write_global && (global_word == WORD_IRQ_ENABLE);
  assign write_img_sel    = write_global && (global_word == WORD_IMG_SEL);
  assign write_low_lanes  = access_strb[0] || access_strb[1];

  // ===========================================================================
  // Global controls
  // ===========================================================================

  logic [31:0] ctrl_word;
  logic [31:0] link_cfg_word;
  logic [31:0] credit_cfg_word;

  assign ctrl_word = {15'd0, rtt_pending, 1'b0, global_cfg.rtt_max, 7'd0, global_cfg.enable};
  assign link_cfg_word = {
    8'd0, global_cfg.down_window, global_cfg.down_thresh, global_cfg.up_thresh
  };
  assign credit_cfg_word = {24'd0, global_cfg.credit_cap};

  // every field sits inside one byte lane, so pstrb gates whole fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_cfg <= GLOBAL_RESET;
    end else begin
      if (write_ctrl && access_strb[0]) global_cfg.enable <= access_wdata[0];
      if (write_ctrl && access_strb[1]) global_cfg.rtt_max <= access_wdata[14:8];
      if (write_link_cfg && access_strb[0]) global_cfg.up_thresh <= access_wdata[7:0];
      if (write_link_cfg && access_strb[1]) global_cfg.down_thresh <= access_wdata[15:8];
      if (write_link_cfg && access_strb[2]) global_cfg.down_window <= access_wdata[23:16];
      if (write_credit_cfg && access_strb[0]) global_cfg.credit_cap <= access_wdata[7:0];
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_clear = (write_irq_status && access_strb[0]) ? access_wdata[IRQ_W-1:0] : '0;

  always_comb begin
    irq_event = '0;
    for (int p = 0; p < P; p++) begin
      irq_event[0] |= port_events[p].link_down;
      irq_event[1] |= port_events[p].forced_down;
      irq_event[2] |= port_events[p].rtt_err;
    end
  end

  // a new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_level  <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
      if (write_irq_enable && access_strb[0]) irq_enable <= access_wdata[IRQ_W-1:0];
      irq_level <= |(irq_status & irq_enable);
    end
  end

  // ===========================================================================
  // Image read port
  // ===========================================================================

  logic [ PORT_W-1:0] img_sel_port;
  logic [  VOQ_W-1:0] img_sel_voq;
  logic               img_start;
  logic               img_busy;
  logic               img_valid;
  logic [COUNT_W-1:0] img_image;
  logic [COUNT_W-1:0] img_inflight;
  logic               img_issue;
  logic               img_sel_inside;
  logic               img_outside;
  logic [       31:0] img_sel_word;

  assign img_sel_word = {16'd0, img_sel_voq, 2'd0, img_sel_port};

  // A selection outside the build still goes to the image, which answers it
  // in order, and its counts are replaced by zero here.
  assign img_sel_inside = (32'(img_sel_port) < P) && (32'(img_sel_voq[CLASS_W+:PORT_W]) < P)
                          && (32'(img_sel_voq[CLASS_W-1:0]) < C);

  // Only one read is outstanding at the image. A selection written while a
  // read is in flight waits for that read to return and discards its data.
  assign img_issue = img_start && !img_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      img_sel_port <= '0;
      img_sel_voq  <= '0;
      img_start    <= 1'b0;
      img_busy     <= 1'b0;
      img_valid    <= 1'b0;
      img_outside  <= 1'b0;
      img_image    <= '0;
      img_inflight <= '0;
      img_rd_req   <= '0;
    end else begin
      if (write_img_sel && access_strb[0]) img_sel_port <= access_wdata[PORT_W-1:0];
      if (write_img_sel && access_strb[1]) img_sel_voq <= access_wdata[8+:VOQ_W];

      if (write_img_sel && write_low_lanes) begin
        img_start <= 1'b1;
      end else if (img_issue) begin
        img_start <= 1'b0;
      end

      if (img_issue) begin
        img_busy <= 1'b1;
      end else if (img_rd_rsp.valid) begin
        img_busy <= 1'b0;
      end

      if (img_issue) img_outside <= !img_sel_inside;

      if (write_img_sel && write_low_lanes) begin
        img_valid <= 1'b0;
      end else if (img_rd_rsp.valid && !img_start) begin
        img_valid    <= 1'b1;
        img_image    <= img_outside ? '0 : img_rd_rsp.image;
        img_inflight <= img_outside ? '0 : img_rd_rsp.inflight;
      end

      img_rd_req.valid   <= img_issue;
      img_rd_req.in_port <= img_sel_port;
      img_rd_req.voq     <= img_sel_voq;
    end
  end

  // ===========================================================================
  // Port controls
  // ===========================================================================

  for (genvar p = 0; p < P; p++) begin : g_port_cfg
    logic selected;
    logic write_ctrl_port;
    logic write_quantum;

    assign selected        = (32'(port_field) == p);
    assign write_ctrl_port = write_port && selected && (port_word == WORD_PORT_CTRL);
    assign write_quantum   = write_port && selected && (port_word == WORD_QUANTUM);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_cfg[p] <= PORT_RESET;
      end else begin
        if (write_ctrl_port && access_strb[0]) begin
          port_cfg[p].enable     <= access_wdata[0];
          port_cfg[p].force_down <= access_wdata[1];
        end
        if (write_quantum && access_strb[0]) begin
          port_cfg[p].quantum[1] <= access_wdata[3:0];
          port_cfg[p].quantum[2] <= access_wdata[7:4];
        end
        if (write_quantum && access_strb[1]) port_cfg[p].quantum[3] <= access_wdata[11:8];
      end
    end
  end

  // ===========================================================================
  // Event counters
  // ===========================================================================

  logic [P-1:0][EVENTS-1:0][EVENT_COUNT_W-1:0] count;
  logic [P-1:0][EVENTS-1:0]                    count_clear;

  // counter k sits at port word 4 + k, in the order of the register map
  function automatic logic [EVENTS-1:0] event_bits(input lps_port_events_t events);
    return {
      events.credit_err,
      events.rtt_err,
      events.forced_down,
      events.ambiguous,
      events.missed,
      events.link_down,
      events.seq_err,
      events.range_err,
      events.crc_err
    };
  endfunction

  // CNT_CREDIT has no source without credits and must read zero
  localparam logic [EVENTS-1:0] EVENT_MASK = CFG.engines > 1 ? '1 : {1'b0, {(EVENTS - 1) {1'b1}}};

  for (genvar p = 0; p < P; p++) begin : g_port_count
    logic [EVENTS-1:0] event_hit;

    assign event_hit = event_bits(port_events[p]) & EVENT_MASK;

    for (genvar k = 0; k < EVENTS; k++) begin : g_count
      assign count_clear[p][k] = write_port && write_low_lanes && (32'(port_field) == p)
                        && (port_word == WORD_COUNT_FIRST + 4'(k));

      // a clear and an event in the same cycle leave a count of one
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count[p][k] <= '0;
        end else if (count_clear[p][k]) begin
          count[p][k] <= EVENT_COUNT_W'(event_hit[k]);
        end else if (event_hit[k] && (count[p][k] != '1)) begin
          count[p][k] <= count[p][k] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [31:0] port_rdata;
  logic [31:0] port_rdata_q;
  logic [31:0] global_rdata;

  // select stage: one word of the addressed port
  always_comb begin
    lps_port_status_t status;
    lps_port_cfg_t    control;
    status     = port_status[port_index];
    control    = port_cfg[port_index];
    port_rdata = '0;
    case (port_word)
      WORD_PORT_CTRL: port_rdata = {30'd0, control.force_down, control.enable};
      WORD_PORT_STATUS: begin
        port_rdata[2:0]   = status.state;
        port_rdata[3]     = status.suspect;
        port_rdata[4]     = status.xoff;
        port_rdata[11:8]  = status.audit;
        port_rdata[22:16] = status.rtt;
        port_rdata[29:24] = status.delay;
      end
      WORD_QUANTUM:   port_rdata = {20'd0, control.quantum};
      WORD_CREDIT: begin
        for (int c = 0; c < C; c++) port_rdata[8*c+:CREDIT_W] = credit[port_index][c];
      end
      default: begin
        if (port_word >= WORD_COUNT_FIRST && port_word <= WORD_COUNT_LAST) begin
          port_rdata = 32'(count[port_index][count_index]);
        end
      end
    endcase
  end

  always_comb begin
    global_rdata = '0;
    case (global_word)
      WORD_BUILD_ID:   global_rdata = CFG.build_id;
      WORD_CTRL:       global_rdata = ctrl_word;
      WORD_LINK_CFG:   global_rdata = link_cfg_word;
      WORD_CREDIT_CFG: global_rdata = credit_cfg_word;
      WORD_IRQ_STATUS: global_rdata = 32'(irq_status);
      WORD_IRQ_ENABLE: global_rdata = 32'(irq_enable);
      WORD_IMG_SEL:    global_rdata = img_sel_word;
      WORD_IMG_DATA:   global_rdata = {img_valid, 6'd0, img_inflight, 7'd0, img_image};
      WORD_SLOT:       global_rdata = 32'(slot);
      default:         global_rdata = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rdata_q <= '0;
    end else begin
      if (access_state == ACCESS_SELECT) port_rdata_q <= port_rdata;
    end
  end

  // The response is read by the APB side, so a core reset must not clear it
  // while that side takes it.
  always_ff @(posedge clk) begin
    if (execute) begin
      response_err <= !(global_hit || port_hit) || ctrl_range_err;
      if (access_write || !(global_hit || port_hit)) begin
        response_rdata <= '0;
      end else begin
        response_rdata <= global_hit ? global_rdata : port_rdata_q;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  // acknowledge side of the four-phase handshake
  a_ack_follows_request :
  assert property (disable iff (!rst_n) $rose(ack) |-> request_seen);

  a_ack_falls_after_release :
  assert property (disable iff (!rst_n) $fell(ack) |-> !$past(request_seen));

  a_request_after_ack_low :
  assert property (disable iff (!rst_n) $rose(request_seen) |-> !ack);

  a_ack_until_release :
  assert property (disable iff (!rst_n) (ack && request_seen) |=> ack);

  a_request_until_ack :
  assert property (disable iff (!rst_n) (request_seen && !ack) |=> request_seen);

  a_response_stable :
  assert property (disable iff (!rst_n) ack ##1 ack |-> $stable(response));

  a_response_only_on_execute :
  assert property (disable iff (!rst_n) !$past(execute) |-> $stable(response));

  a_ack_after_response :
  assert property (disable iff (!rst_n) $rose(ack) |-> $past(access_state == ACCESS_DONE));

  a_access_state_one_hot :
  assert property (disable iff (!rst_n) $onehot0(access_state));

  a_ctrl_rtt_range :
  assert property (disable iff (!rst_n)
    global_cfg.rtt_max != '0 && 32'(global_cfg.rtt_max) <= CFG.max_rtt);

  a_sample_cycle :
  assert property (disable iff (!rst_n) sample_cycle == (phase == PH_SAMPLE_A));

  a_port_read_in_sample_phase :
  assert property (disable iff (!rst_n) (execute && port_read) |-> $past(phase == PH_SAMPLE_A));

  a_img_request_single :
  assert property (disable iff (!rst_n) img_rd_req.valid |=> !img_rd_req.valid);

  for (genvar p = 0; p < P; p++) begin : g_count_check
    for (genvar k = 0; k < EVENTS; k++) begin : g_saturate
      a_count_no_wrap :
      assert property (disable iff (!rst_n)
        ((count[p][k] == '1) && !count_clear[p][k]) |=> (count[p][k] == '1));
    end
  end
`endif

endmodule
