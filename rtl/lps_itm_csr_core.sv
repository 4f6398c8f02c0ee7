// =============================================================================
// lps_itm_csr_core.sv : core-domain registers, counters and access sequencer
// =============================================================================

module lps_itm_csr_core
  import lps_pkg::VOQ_W;
  import lps_pkg::CLASS_W;
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG   = LPS_ITM_CFG_IQ,
    parameter type          req_t = lps_itm_csr_req_t,
    parameter type          rsp_t = lps_itm_csr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic request,
    input  req_t access,
    output logic ack,
    output rsp_t response,
    output logic irq_level,

    output lps_itm_settings_t settings,
    input  lps_itm_status_t   status,
    input  lps_itm_events_t   events,

    output lps_itm_voq_rd_req_t               voq_rd_req,
    input  lps_itm_voq_rd_rsp_t               voq_rd_rsp,
    input  logic                [CELLS_W-1:0] voq_occupancy
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [9:0] WORD_BUILD_ID = 10'h000;
  localparam logic [9:0] WORD_CTRL = 10'h001;
  localparam logic [9:0] WORD_STATUS = 10'h002;
  localparam logic [9:0] WORD_GRANT_DELAY = 10'h003;
  localparam logic [9:0] WORD_FLUSH_TIMEOUT = 10'h004;
  localparam logic [9:0] WORD_BUCKET = 10'h005;
  localparam logic [9:0] WORD_DRAM_BASE_LO = 10'h006;
  localparam logic [9:0] WORD_DRAM_BASE_HI = 10'h007;
  localparam logic [9:0] WORD_DRAM_PAGES = 10'h008;
  localparam logic [9:0] WORD_ADM_RESERVE = 10'h009;
  localparam logic [9:0] WORD_LOCK_LOSS = 10'h00A;
  localparam logic [9:0] WORD_IRQ_STATUS = 10'h00B;
  localparam logic [9:0] WORD_IRQ_ENABLE = 10'h00C;
  localparam logic [9:0] WORD_VOQ_SEL = 10'h00D;
  localparam logic [9:0] WORD_VOQ_OCC = 10'h00E;
  localparam logic [9:0] WORD_VOQ_CELLS = 10'h00F;
  localparam logic [9:0] WORD_VOQ_PAGES = 10'h010;
  localparam logic [9:0] WORD_ADM_CLASS0 = 10'h014;
  localparam logic [9:0] WORD_ADM_CLASS3 = 10'h017;
  localparam logic [9:0] WORD_COUNT_FIRST = 10'h040;
  localparam logic [9:0] WORD_CLASS_FIRST = 10'h060;

  localparam int unsigned COUNTERS = 19;
  localparam int unsigned COUNT_SEL_W = $clog2(COUNTERS);
  localparam int unsigned STEP_W = 2;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned CLASSES = 4;
  localparam int unsigned CLASS_KINDS = 4;
  localparam int unsigned CLASS_COUNTERS = CLASSES * CLASS_KINDS;
  localparam int unsigned CLASS_SEL_W = $clog2(CLASS_COUNTERS);

  localparam logic [9:0] WORD_COUNT_LAST = WORD_COUNT_FIRST + 10'(COUNTERS - 1);
  localparam logic [9:0] WORD_CLASS_LAST = WORD_CLASS_FIRST + 10'(CLASS_COUNTERS - 1);

  // class counter kinds, at 0x180 + 16c + 4k
  localparam int unsigned KIND_PKT_ACCEPTED = 0;
  localparam int unsigned KIND_BYTE_ACCEPTED = 1;
  localparam int unsigned KIND_PKT_DROPPED = 2;
  localparam int unsigned KIND_BYTE_DROPPED = 3;

  localparam lps_itm_settings_t SETTINGS_RESET = '{
      enable: 1'b0,
      grant_delay: GRANT_DELAY_W'(DELAY_RESET),
      flush_timeout: TIMEOUT_W'(32),
      bucket_rate: 8'd4,
      bucket_depth: 8'd8,
      dram_base: '0,
      dram_pages: PAGES_W'(CFG.pages),
      adm_reserve: '0,
      adm_cap: '1,
      adm_alpha: {CLASSES{ALPHA_W'(4)}},
      lock_loss: 8'd4
  };

  // ===========================================================================
  // Access sequencer
  // ===========================================================================

  // One-hot states, so that the execute bit is a single flop that a core
  // reset can only lower. It is the load enable of the response register,
  // which carries no reset.
  typedef enum logic [2:0] {
    ACCESS_IDLE    = 3'b000,
    ACCESS_SELECT  = 3'b001,
    ACCESS_EXECUTE = 3'b010,
    ACCESS_DONE    = 3'b100
  } access_state_e;

  localparam int unsigned EXECUTE_BIT = 1;

  access_state_e access_state;
  logic          request_seen;
  logic          select;
  logic          execute;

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
        ACCESS_SELECT:  access_state <= ACCESS_EXECUTE;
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

  assign select  = (access_state == ACCESS_SELECT);
  assign execute = access_state[EXECUTE_BIT];

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [            9:0] word;
  logic [COUNT_SEL_W-1:0] count_index;
  logic [CLASS_SEL_W-1:0] class_index;
  logic                   aligned;
  logic                   register_hit;
  logic                   count_hit;
  logic                   class_hit;
  logic                   mapped;
  logic [           31:0] lane_mask;

  assign word = access.addr[11:2];
  assign count_index = COUNT_SEL_W'(word - WORD_COUNT_FIRST);
  assign class_index = CLASS_SEL_W'(word - WORD_CLASS_FIRST);
  assign aligned = (access.addr[1:0] == 2'b00);

  assign register_hit = (word <= WORD_VOQ_PAGES) ||
                        (word >= WORD_ADM_CLASS0 && word <= WORD_ADM_CLASS3);
  assign count_hit = (word >= WORD_COUNT_FIRST) && (word <= WORD_COUNT_LAST);
  assign class_hit = (word >= WORD_CLASS_FIRST) && (word <= WORD_CLASS_LAST);
  assign mapped = aligned && (register_hit || count_hit || class_hit);

  assign lane_mask = {
    {8{access.strb[3]}}, {8{access.strb[2]}}, {8{access.strb[1]}}, {8{access.strb[0]}}
  };

  // ===========================================================================
  // Event counters
  // ===========================================================================

  lps_itm_events_t                            events_q;
  logic            [COUNTERS-1:0][STEP_W-1:0] count_step;
  logic            [COUNTERS-1:0][      31:0] count;

  // Events are registered once on entry, because they come from every unit
  // and the 32-bit adds leave no room for their wiring in the same cycle.
  // Counter k sits at 0x100 + 4k.
  assign count_step = {
    STEP_W'(events_q.cell_written),
    STEP_W'(events_q.dram_read_err),
    STEP_W'(events_q.dram_write_err),
    STEP_W'(events_q.lock_lost),
    STEP_W'(events_q.grant_missing),
    STEP_W'(events_q.grant_seq),
    STEP_W'(events_q.grant_crc),
    events_q.null_read_err,
    events_q.null_phantom,
    events_q.null_late,
    events_q.cell_departed,
    events_q.cell_announced,
    STEP_W'(events_q.early_close),
    STEP_W'(events_q.cell_closed),
    STEP_W'(events_q.aborted),
    STEP_W'(events_q.drop_admission),
    STEP_W'(events_q.drop_not_ready),
    STEP_W'(events_q.drop_meta),
    STEP_W'(events_q.pkt_accepted)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
      count    <= '0;
    end else begin
      events_q <= events;
      for (int k = 0; k < COUNTERS; k++) count[k] <= count[k] + 32'(count_step[k]);
    end
  end

  // ===========================================================================
  // Class counters
  // ===========================================================================

  logic [       CLASSES-1:0]       class_select;
  logic                            packet_dropped;
  logic [       CLASSES-1:0]       class_accepted;
  logic [       CLASSES-1:0]       class_dropped;
  logic [     PKT_LEN_W-1:0]       class_length;
  logic [CLASS_COUNTERS-1:0][31:0] class_count;

  assign class_select   = CLASSES'(1) << events_q.pkt_class;
  assign packet_dropped = events_q.drop_meta || events_q.drop_not_ready || events_q.drop_admission;

  // The step is registered once more so that the byte adds start from flops.
  // A read may see a count one cycle older, which the map allows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_accepted <= '0;
      class_dropped  <= '0;
      class_length   <= '0;
      class_count    <= '0;
    end else begin
      class_accepted <= class_select & {CLASSES{events_q.pkt_accepted}};
      class_dropped  <= class_select & {CLASSES{packet_dropped}};
      class_length   <= events_q.pkt_length;
      for (int c = 0; c < CLASSES; c++) begin
        class_count[CLASS_KINDS*c+KIND_PKT_ACCEPTED] <=
            class_count[CLASS_KINDS*c+KIND_PKT_ACCEPTED] + 32'(class_accepted[c]);
        class_count[CLASS_KINDS*c+KIND_BYTE_ACCEPTED] <=
            class_count[CLASS_KINDS*c+KIND_BYTE_ACCEPTED] +
            (class_accepted[c] ? 32'(class_length) : 32'd0);
        class_count[CLASS_KINDS*c+KIND_PKT_DROPPED] <=
            class_count[CLASS_KINDS*c+KIND_PKT_DROPPED] + 32'(class_dropped[c]);
        class_count[CLASS_KINDS*c+KIND_BYTE_DROPPED] <=
            class_count[CLASS_KINDS*c+KIND_BYTE_DROPPED] +
            (class_dropped[c] ? 32'(class_length) : 32'd0);
      end
    end
  end

  // ===========================================================================
  // Status samples and VOQ window
  // ===========================================================================

  lps_itm_status_t               status_q;
  logic            [  VOQ_W-1:0] voq_sel;
  logic                          voq_inside;
  logic            [CELLS_W-1:0] voq_occ_q;
  logic            [CELLS_W-1:0] voq_cells_q;
  logic            [PAGES_W-1:0] voq_pages_q;

  // A selection outside the build is not passed on, so that no unit indexes
  // past its VOQs, and its window reads zero.
  assign voq_inside = (32'(voq_sel[VOQ_W-1:CLASS_W]) < CFG.outputs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q    <= '0;
      voq_rd_req  <= '0;
      voq_occ_q   <= '0;
      voq_cells_q <= '0;
      voq_pages_q <= '0;
    end else begin
      status_q         <= status;
      voq_rd_req.valid <= 1'b1;
      voq_rd_req.voq   <= voq_inside ? voq_sel : '0;
      voq_occ_q        <= voq_inside ? voq_occupancy : '0;
      if (voq_rd_rsp.valid) begin
        voq_cells_q <= voq_inside ? voq_rd_rsp.cells : '0;
        voq_pages_q <= voq_inside ? voq_rd_rsp.pages : '0;
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [     31:0] register_rdata;
  logic [     31:0] current;

  always_comb begin
    register_rdata = '0;
    case (word)
      WORD_BUILD_ID:      register_rdata = CFG.build_id;
      WORD_CTRL:          register_rdata = 32'(settings.enable);
      WORD_STATUS: begin
        register_rdata[0]     = status_q.ready;
        register_rdata[1]     = status_q.building;
        register_rdata[2]     = status_q.locked;
        register_rdata[3]     = status_q.withholding;
        register_rdata[30:16] = status_q.free_pages;
      end
      WORD_GRANT_DELAY:   register_rdata = 32'(settings.grant_delay);
      WORD_FLUSH_TIMEOUT: register_rdata = 32'(settings.flush_timeout);
      WORD_BUCKET:        register_rdata = {16'd0, settings.bucket_depth, settings.bucket_rate};
      WORD_DRAM_BASE_LO:  register_rdata = {settings.dram_base[31:12], 12'd0};
      WORD_DRAM_BASE_HI:  register_rdata = 32'(settings.dram_base[AXI_ADDR_W-1:32]);
      WORD_DRAM_PAGES:    register_rdata = 32'(settings.dram_pages);
      WORD_ADM_RESERVE:   register_rdata = 32'(settings.adm_reserve);
      WORD_LOCK_LOSS:     register_rdata = 32'(settings.lock_loss);
      WORD_IRQ_STATUS:    register_rdata = 32'(irq_status);
      WORD_IRQ_ENABLE:    register_rdata = 32'(irq_enable);
      WORD_VOQ_SEL:       register_rdata = 32'(voq_sel);
      WORD_VOQ_OCC:       register_rdata = 32'(voq_occ_q);
      WORD_VOQ_CELLS:     register_rdata = 32'(voq_cells_q);
      WORD_VOQ_PAGES:     register_rdata = 32'(voq_pages_q);
      default: begin
        if (word >= WORD_ADM_CLASS0 && word <= WORD_ADM_CLASS3) begin
          register_rdata[CELLS_W-1:0] = settings.adm_cap[word[1:0]];
          register_rdata[27:24]       = settings.adm_alpha[word[1:0]];
        end
      end
    endcase
  end

  // The select stage holds the addressed word. Writes merge into it in the
  // execute stage, which is safe because only this sequencer changes the
  // writable registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= '0;
    end else if (select) begin
      if (count_hit) current <= count[count_index];
      else if (class_hit) current <= class_count[class_index];
      else current <= register_rdata;
    end
  end

  // ===========================================================================
  // Write merge and range checks
  // ===========================================================================

  logic [31:0] merged;
  logic        write;
  logic        locked_write;
  logic        range_err;
  logic        write_err;
  logic        commit;

  assign merged = (current & ~lane_mask) | (access.wdata & lane_mask);
  assign write = access.write && mapped;

  // DRAM and delay registers are frozen while the card is enabled
  assign locked_write = settings.enable && (word == WORD_GRANT_DELAY ||
                                            word == WORD_DRAM_BASE_LO ||
                                            word == WORD_DRAM_BASE_HI ||
                                            word == WORD_DRAM_PAGES);

  always_comb begin
    range_err = 1'b0;
    case (word)
      WORD_CTRL:          range_err = settings.enable && !merged[0];
      WORD_GRANT_DELAY: begin
        range_err = (32'(merged[GRANT_DELAY_W-1:0]) < DELAY_MIN) ||
                    (32'(merged[GRANT_DELAY_W-1:0]) > DELAY_MAX);
      end
      WORD_FLUSH_TIMEOUT: range_err = (merged[TIMEOUT_W-1:0] == '0);
      WORD_BUCKET:        range_err = (merged[7:0] == '0) || (merged[15:8] == '0);
      WORD_DRAM_PAGES: begin
        range_err = (merged[PAGES_W-1:0] == '0) || (32'(merged[PAGES_W-1:0]) > CFG.pages);
      end
      WORD_LOCK_LOSS:     range_err = (merged[7:0] == '0);
      default: begin
        if (word >= WORD_ADM_CLASS0 && word <= WORD_ADM_CLASS3) begin
          range_err = (32'(merged[27:24]) > ALPHA_MAX);
        end
      end
    endcase
  end

  assign write_err = write && (locked_write || range_err);
  assign commit    = execute && write && !locked_write && !range_err;

  // ===========================================================================
  // Settings
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings <= SETTINGS_RESET;
      voq_sel  <= '0;
    end else if (commit) begin
      case (word)
        WORD_CTRL:          settings.enable <= merged[0];
        WORD_GRANT_DELAY:   settings.grant_delay <= merged[GRANT_DELAY_W-1:0];
        WORD_FLUSH_TIMEOUT: settings.flush_timeout <= merged[TIMEOUT_W-1:0];
        WORD_BUCKET: begin
          settings.bucket_rate  <= merged[7:0];
          settings.bucket_depth <= merged[15:8];
        end
        WORD_DRAM_BASE_LO:  settings.dram_base[31:12] <= merged[31:12];
        WORD_DRAM_BASE_HI:  settings.dram_base[AXI_ADDR_W-1:32] <= merged[7:0];
        WORD_DRAM_PAGES:    settings.dram_pages <= merged[PAGES_W-1:0];
        WORD_ADM_RESERVE:   settings.adm_reserve <= merged[PAGES_W-1:0];
        WORD_LOCK_LOSS:     settings.lock_loss <= merged[7:0];
        WORD_VOQ_SEL:       voq_sel <= merged[VOQ_W-1:0];
        default: begin
          if (word >= WORD_ADM_CLASS0 && word <= WORD_ADM_CLASS3) begin
            settings.adm_cap[word[1:0]]   <= merged[CELLS_W-1:0];
            settings.adm_alpha[word[1:0]] <= merged[27:24];
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_event = {events_q.lock_lost, |events_q.null_read_err, events_q.dram_write_err};
  assign irq_clear = (commit && word == WORD_IRQ_STATUS && access.strb[0]) ?
      access.wdata[IRQ_W-1:0] : '0;

  // a new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_level  <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
      if (commit && word == WORD_IRQ_ENABLE) irq_enable <= merged[IRQ_W-1:0];
      irq_level <= |(irq_status & irq_enable);
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  // The response is read by the APB side, so a core reset must not clear it
  // while that side takes it.
  always_ff @(posedge clk) begin
    if (execute) begin
      response.err   <= !mapped || write_err;
      response.rdata <= (access.write || !mapped) ? '0 : current;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // acknowledge side of the four-phase handshake
  a_ack_follows_request :
  assert property ($rose(ack) |-> request_seen);

  a_ack_falls_after_release :
  assert property ($fell(ack) |-> !$past(request_seen));

  a_request_after_ack_low :
  assert property ($rose(request_seen) |-> !ack);

  a_ack_until_release :
  assert property ((ack && request_seen) |=> ack);

  a_response_stable :
  assert property (ack ##1 ack |-> $stable(response));

  a_response_only_on_execute :
  assert property (!$past(execute) |-> $stable(response));

  a_ack_after_response :
  assert property ($rose(ack) |-> $past(access_state == ACCESS_DONE));

  a_access_state_one_hot :
  assert property ($onehot0(access_state));

  // settings stay inside their ranges
  a_grant_delay_range :
  assert property (32'(settings.grant_delay) >= DELAY_MIN &&
                   32'(settings.grant_delay) <= DELAY_MAX);

  a_settings_nonzero :
  assert property (settings.flush_timeout != '0 && settings.bucket_rate != '0 &&
                   settings.bucket_depth != '0 && settings.lock_loss != '0);

  a_dram_pages_range :
  assert property (settings.dram_pages != '0 && 32'(settings.dram_pages) <= CFG.pages);

  // enable is set only, and the frozen registers hold while it is set
  a_enable_set_only :
  assert property (settings.enable |=> settings.enable);

  a_frozen_while_enabled :
  assert property (settings.enable |=> $stable(
      {settings.grant_delay, settings.dram_base, settings.dram_pages}
  ));

  // one packet decided per cycle, so one class step
  a_one_packet_event :
  assert property ($onehot0(
      {events_q.pkt_accepted, events_q.drop_meta, events_q.drop_not_ready, events_q.drop_admission}
  ));

  a_voq_window_inside :
  assert property (32'(voq_rd_req.voq[VOQ_W-1:CLASS_W]) < CFG.outputs);
`endif

endmodule
