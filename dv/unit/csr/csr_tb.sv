// =============================================================================
// csr_tb.sv : register block testbench across clock ratios
// =============================================================================

module csr_tb #(
    parameter int unsigned ENGINES = 1
);
  import lps_pkg::*;

  // ===========================================================================
  // Configuration and register map
  // ===========================================================================

  localparam lps_cfg_t CFG = ENGINES > 1 ? LPS_CFG_CIOQ8 : LPS_CFG_IQ8;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned C = CFG.classes;
  localparam int unsigned COUNTERS = 9;
  localparam int unsigned COUNT_MAX = 65535;
  localparam int unsigned WAIT_LIMIT = 400;

  // pclk edges after a core reset edge at which the APB port has seen it
  localparam int unsigned CORE_FALL_EDGES = 4;
  localparam int unsigned CORE_RISE_EDGES = 4;

  // release 1.0, engines, ports as two decimal digits
  localparam logic [31:0] BUILD_ID = {8'h4C, 4'd1, 4'd0, 8'(ENGINES), 8'h08};

  localparam logic [13:0] ADDR_BUILD_ID = 14'h0000;
  localparam logic [13:0] ADDR_CTRL = 14'h0004;
  localparam logic [13:0] ADDR_LINK_CFG = 14'h0008;
  localparam logic [13:0] ADDR_CREDIT_CFG = 14'h000C;
  localparam logic [13:0] ADDR_IRQ_STATUS = 14'h0010;
  localparam logic [13:0] ADDR_IRQ_ENABLE = 14'h0014;
  localparam logic [13:0] ADDR_IMG_SEL = 14'h0018;
  localparam logic [13:0] ADDR_IMG_DATA = 14'h001C;
  localparam logic [13:0] ADDR_SLOT = 14'h0020;

  localparam logic [13:0] PORT_BASE = 14'h1000;
  localparam logic [13:0] PORT_STRIDE = 14'h0040;
  localparam logic [13:0] OFFSET_PORT_CTRL = 14'h00;
  localparam logic [13:0] OFFSET_PORT_STATUS = 14'h04;
  localparam logic [13:0] OFFSET_QUANTUM = 14'h08;
  localparam logic [13:0] OFFSET_CREDIT = 14'h0C;
  localparam logic [13:0] OFFSET_COUNT = 14'h10;

  // reset values and writable bits
  localparam logic [31:0] CTRL_RESET = 32'h0000_4000;
  localparam logic [31:0] CTRL_MASK = 32'h0000_7F01;
  localparam logic [31:0] LINK_CFG_RESET = 32'h0020_0408;
  localparam logic [31:0] LINK_CFG_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] CREDIT_CFG_RESET = 32'h0000_0080;
  localparam logic [31:0] CREDIT_CFG_MASK = 32'h0000_00FF;
  localparam logic [31:0] IRQ_MASK = 32'h0000_0007;
  localparam logic [31:0] IMG_SEL_MASK = 32'h0000_FF3F;
  localparam logic [31:0] PORT_CTRL_RESET = 32'h0000_0001;
  localparam logic [31:0] PORT_CTRL_MASK = 32'h0000_0003;
  localparam logic [31:0] QUANTUM_RESET = 32'h0000_0111;
  localparam logic [31:0] QUANTUM_MASK = 32'h0000_0FFF;

  // counter order of the map, CNT_CRC first
  localparam int unsigned COUNT_LINK_DOWN = 3;
  localparam int unsigned COUNT_FORCED = 6;
  localparam int unsigned COUNT_RTT_ERR = 7;
  localparam int unsigned COUNT_CREDIT = 8;

  // pclk half periods against a clk half period of 1000 ps
  localparam int unsigned CLK_HALF = 1000;
  localparam int unsigned RATIOS = 3;
  localparam int unsigned PCLK_HALF[RATIOS] = '{3700, 390, 1130};

  // ===========================================================================
  // Clocks
  // ===========================================================================

  logic        clk;
  logic        pclk;
  int unsigned pclk_half;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    pclk      = 1'b0;
    pclk_half = PCLK_HALF[0];
    #(317);
    forever #(pclk_half) pclk = ~pclk;
  end

  // ===========================================================================
  // Block under test
  // ===========================================================================

  logic                                                rst_n;
  logic                                                presetn;
  logic                                                psel;
  logic                                                penable;
  logic                                                pwrite;
  logic             [       13:0]                      paddr;
  logic             [       31:0]                      pwdata;
  logic             [        3:0]                      pstrb;
  logic             [        2:0]                      pprot;
  logic             [       31:0]                      prdata;
  logic                                                pready;
  logic                                                pslverr;
  logic                                                irq;
  lps_global_cfg_t                                     global_cfg;
  lps_port_cfg_t    [      P-1:0]                      port_cfg;
  lps_port_status_t [      P-1:0]                      port_status;
  lps_port_events_t [      P-1:0]                      port_events;
  logic                                                rtt_pending;
  logic             [ SLOT_W-1:0]                      slot;
  logic             [PHASE_W-1:0]                      phase;
  logic             [      P-1:0][C-1:0][CREDIT_W-1:0] credit;
  lps_img_rd_req_t                                     img_rd_req;
  lps_img_rd_rsp_t                                     img_rd_rsp;

  lps_csr #(
      .CFG(CFG)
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
      .rst_n      (rst_n),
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

  // same reset and count as the slot timer of the top level
  logic [4:0] slot_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase    <= '0;
      slot_tag <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (phase == PHASE_W'(SLOT_CYCLES - 1)) slot_tag <= slot_tag + 1'b1;
    end
  end

  // ===========================================================================
  // Checks and random numbers
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  int unsigned random_state;

  function automatic void check(input string name, input logic [31:0] got,
                                input logic [31:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %h, expected %h (pclk half %0d ps)", name, got, expected, pclk_half);
    end
  endfunction

  function automatic int unsigned random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return random32() % limit;
  endfunction

  // ===========================================================================
  // APB master
  // ===========================================================================

  logic        [31:0] read_data;
  logic               access_err;
  int unsigned        access_waits;
  int unsigned        pclk_edges;
  int unsigned        setup_edge;

  longint             pclk_last;

  initial pclk_edges = 0;

  always @(posedge pclk) begin
    pclk_edges++;
    pclk_last = longint'($time);
  end

  // The bus is driven with blocking assignments 1 ps after a pclk edge,
  // because Verilator did not apply a nonblocking idle and setup given in one
  // time step in statement order.
  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
  endtask

  task automatic apb_setup(input logic write, input logic [13:0] addr, input logic [31:0] data,
                           input logic [3:0] strobes);
    #1;
    setup_edge = pclk_edges + 1;
    psel       = 1'b1;
    penable    = 1'b0;
    pwrite     = write;
    paddr      = addr;
    pwdata     = write ? data : random32();
    pstrb      = write ? strobes : 4'b0000;
    pprot      = 3'(random32());
  endtask

  // Called at or just after a pclk edge, and returns just after the
  // completing edge, so that the next access can follow back to back.
  task automatic apb_access(input logic write, input logic [13:0] addr, input logic [31:0] data,
                            input logic [3:0] strobes);
    apb_setup(write, addr, data, strobes);
    @(posedge pclk);
    #1;
    penable      = 1'b1;
    access_waits = 0;
    forever begin
      @(posedge pclk);
      if (pready) break;
      access_waits++;
      if (access_waits == WAIT_LIMIT) begin
        failed++;
        $display("FAIL access %h: no pready after %0d cycles", addr, WAIT_LIMIT);
        break;
      end
    end
    read_data  = prdata;
    access_err = pslverr;
    #1;
    apb_idle();
  endtask

  task automatic write_reg(input logic [13:0] addr, input logic [31:0] data);
    apb_access(1'b1, addr, data, 4'b1111);
    check($sformatf("write %h pslverr", addr), 32'(access_err), 0);
  endtask

  task automatic read_check(input logic [13:0] addr, input logic [31:0] expected);
    apb_access(1'b0, addr, '0, 4'b0000);
    check($sformatf("read %h pslverr", addr), 32'(access_err), 0);
    check($sformatf("read %h", addr), read_data, expected);
  endtask

  function automatic logic [13:0] port_addr(input int unsigned port, input logic [13:0] offset);
    return PORT_BASE + 14'(port) * PORT_STRIDE + offset;
  endfunction

  function automatic logic [13:0] count_addr(input int unsigned port, input int unsigned counter);
    return port_addr(port, OFFSET_COUNT + 14'(4 * counter));
  endfunction

  // ===========================================================================
  // Core side
  // ===========================================================================

  int unsigned expected_count[P][COUNTERS];
  logic [31:0] expected_ctrl;
  logic [31:0] expected_link_cfg;
  logic [31:0] expected_credit_cfg;
  logic [31:0] expected_irq_enable;
  logic [31:0] expected_img_sel;
  logic [31:0] expected_port_ctrl[P];
  logic [31:0] expected_quantum[P];

  task automatic expect_reset_values();
    expected_ctrl       = CTRL_RESET;
    expected_link_cfg   = LINK_CFG_RESET;
    expected_credit_cfg = CREDIT_CFG_RESET;
    expected_irq_enable = '0;
    expected_img_sel    = '0;
    for (int p = 0; p < P; p++) begin
      expected_port_ctrl[p] = PORT_CTRL_RESET;
      expected_quantum[p]   = QUANTUM_RESET;
      for (int k = 0; k < COUNTERS; k++) expected_count[p][k] = 0;
    end
  endtask

  // event bit of counter k
  function automatic lps_port_events_t event_of(input int unsigned counter);
    lps_port_events_t events;
    events = '0;
    case (counter)
      0: events.crc_err = 1'b1;
      1: events.range_err = 1'b1;
      2: events.seq_err = 1'b1;
      3: events.link_down = 1'b1;
      4: events.missed = 1'b1;
      5: events.ambiguous = 1'b1;
      6: events.forced_down = 1'b1;
      7: events.rtt_err = 1'b1;
      default: events.credit_err = 1'b1;
    endcase
    return events;
  endfunction

  task automatic pulse_events(input int unsigned port, input int unsigned counter,
                              input int unsigned times);
    int unsigned counted;
    counted = (counter == COUNT_CREDIT && ENGINES == 1) ? 0 : times;
    for (int n = 0; n < times; n++) begin
      @(posedge clk);
      port_events[port] <= event_of(counter);
      @(posedge clk);
      port_events[port] <= '0;
    end
    expected_count[port][counter] = expected_count[port][counter] + counted > COUNT_MAX ?
        COUNT_MAX : expected_count[port][counter] + counted;
  endtask

  task automatic randomize_core_inputs();
    @(posedge clk);
    for (int p = 0; p < P; p++) begin
      port_status[p] <= lps_port_status_t'(random32());
      for (int c = 0; c < C; c++) credit[p][c] <= CREDIT_W'(random32());
    end
    rtt_pending <= 1'(random32());
    slot        <= SLOT_W'(random32());
    @(posedge clk);
  endtask

  function automatic logic [31:0] status_word(input lps_port_status_t status);
    logic [31:0] word;
    word        = '0;
    word[2:0]   = status.state;
    word[3]     = status.suspect;
    word[4]     = status.xoff;
    word[11:8]  = status.audit;
    word[22:16] = status.rtt;
    word[29:24] = status.delay;
    return word;
  endfunction

  function automatic logic [31:0] credit_word(input int unsigned port);
    logic [31:0] word;
    word = '0;
    for (int c = 0; c < C; c++) word[8*c+:8] = credit[port][c];
    return word;
  endfunction

  // image read port answers after a random delay with counts made from the
  // selection
  function automatic logic [COUNT_W-1:0] image_of(input lps_img_rd_req_t request);
    return COUNT_W'({request.in_port, request.voq} * 7 + 3);
  endfunction

  function automatic logic [COUNT_W-1:0] inflight_of(input lps_img_rd_req_t request);
    return COUNT_W'({request.voq, request.in_port} * 5 + 1);
  endfunction

  lps_img_rd_req_t image_request;
  int unsigned     image_reads;
  logic            image_hold;

  initial begin
    img_rd_rsp  = '0;
    image_reads = 0;
    image_hold  = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && img_rd_req.valid) begin
        image_request = img_rd_req;
        image_reads++;
        repeat (1 + random_below(12)) @(posedge clk);
        while (image_hold) @(posedge clk);
        img_rd_rsp.valid    <= 1'b1;
        img_rd_rsp.image    <= image_of(image_request);
        img_rd_rsp.inflight <= inflight_of(image_request);
        @(posedge clk);
        img_rd_rsp <= '0;
      end
    end
  end

  // ===========================================================================
  // Resets
  // ===========================================================================

  task automatic reset_both();
    apb_idle();
    presetn = 1'b0;
    rst_n   = 1'b0;
    repeat (4) @(posedge pclk);
    repeat (4) @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    presetn <= 1'b1;
    repeat (3) @(posedge pclk);
    expect_reset_values();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic check_core_outputs(input string name);
    check({name, " enable"}, 32'(global_cfg.enable), 32'(expected_ctrl[0]));
    check({name, " R"}, 32'(global_cfg.rtt_max), 32'(expected_ctrl[14:8]));
    check({name, " up threshold"}, 32'(global_cfg.up_thresh), 32'(expected_link_cfg[7:0]));
    check({name, " down threshold"}, 32'(global_cfg.down_thresh), 32'(expected_link_cfg[15:8]));
    check({name, " down window"}, 32'(global_cfg.down_window), 32'(expected_link_cfg[23:16]));
    check({name, " credit cap"}, 32'(global_cfg.credit_cap), 32'(expected_credit_cfg[7:0]));
    for (int p = 0; p < P; p++) begin
      check($sformatf("%s port %0d enable", name, p), 32'(port_cfg[p].enable),
            32'(expected_port_ctrl[p][0]));
      check($sformatf("%s port %0d force down", name, p), 32'(port_cfg[p].force_down),
            32'(expected_port_ctrl[p][1]));
      for (int c = 1; c < 4; c++) begin
        check($sformatf("%s port %0d quantum %0d", name, p, c), 32'(port_cfg[p].quantum[c]),
              32'(expected_quantum[p][4*(c-1)+:4]));
      end
    end
  endtask

  // every register against the values the testbench expects
  task automatic check_all_registers(input string name);
    randomize_core_inputs();
    @(posedge pclk);
    read_check(ADDR_BUILD_ID, BUILD_ID);
    read_check(ADDR_CTRL, expected_ctrl | {15'd0, rtt_pending, 16'd0});
    read_check(ADDR_LINK_CFG, expected_link_cfg);
    read_check(ADDR_CREDIT_CFG, expected_credit_cfg);
    read_check(ADDR_IRQ_ENABLE, expected_irq_enable);
    read_check(ADDR_IMG_SEL, expected_img_sel);
    read_check(ADDR_SLOT, 32'(slot));
    for (int p = 0; p < P; p++) begin
      read_check(port_addr(p, OFFSET_PORT_CTRL), expected_port_ctrl[p]);
      read_check(port_addr(p, OFFSET_PORT_STATUS), status_word(port_status[p]));
      read_check(port_addr(p, OFFSET_QUANTUM), expected_quantum[p]);
      read_check(port_addr(p, OFFSET_CREDIT), credit_word(p));
      for (int k = 0; k < COUNTERS; k++) read_check(count_addr(p, k), expected_count[p][k]);
    end
    check_core_outputs(name);
  endtask

  task automatic test_reset_values();
    read_check(ADDR_IRQ_STATUS, '0);
    read_check(ADDR_IMG_DATA, '0);
    check_all_registers("reset");
  endtask

  task automatic test_read_write();
    logic [31:0] value;

    // full-word writes
    for (int n = 0; n < 4; n++) begin
      value = random32();
      value[14:8] = 7'(1 + random_below(CFG.max_rtt));
      write_reg(ADDR_CTRL, value);
      expected_ctrl = value & CTRL_MASK;
      value = random32();
      write_reg(ADDR_LINK_CFG, value);
      expected_link_cfg = value & LINK_CFG_MASK;
      value = random32();
      write_reg(ADDR_CREDIT_CFG, value);
      expected_credit_cfg = value & CREDIT_CFG_MASK;
      value = random32();
      write_reg(ADDR_IRQ_ENABLE, value);
      expected_irq_enable = value & IRQ_MASK;
      for (int p = 0; p < P; p++) begin
        value = random32();
        write_reg(port_addr(p, OFFSET_PORT_CTRL), value);
        expected_port_ctrl[p] = value & PORT_CTRL_MASK;
        value = random32();
        write_reg(port_addr(p, OFFSET_QUANTUM), value);
        expected_quantum[p] = value & QUANTUM_MASK;
      end
      check_all_registers("write");
    end

    // byte strobes
    for (int lanes = 0; lanes < 16; lanes++) begin
      logic [31:0] strobe_mask;
      value = random32();
      for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{lanes[b]}};
      apb_access(1'b1, ADDR_LINK_CFG, value, 4'(lanes));
      check("strobe write pslverr", 32'(access_err), 0);
      expected_link_cfg = (expected_link_cfg & ~strobe_mask) | (value & strobe_mask & LINK_CFG_MASK);
      apb_access(1'b1, port_addr(lanes % P, OFFSET_QUANTUM), value, 4'(lanes));
      check("strobe write pslverr", 32'(access_err), 0);
      expected_quantum[lanes%P] = (expected_quantum[lanes%P] & ~strobe_mask) |
          (value & strobe_mask & QUANTUM_MASK);
      read_check(ADDR_LINK_CFG, expected_link_cfg);
      read_check(port_addr(lanes % P, OFFSET_QUANTUM), expected_quantum[lanes%P]);
    end

    // read-only registers ignore writes
    write_reg(ADDR_BUILD_ID, random32());
    write_reg(ADDR_IMG_DATA, random32());
    write_reg(ADDR_SLOT, random32());
    for (int p = 0; p < P; p++) begin
      write_reg(port_addr(p, OFFSET_PORT_STATUS), random32());
      write_reg(port_addr(p, OFFSET_CREDIT), random32());
    end
    check_all_registers("read only");
  endtask

  task automatic test_ctrl_range();
    logic [31:0] value;
    int unsigned bad_rtt[3] = '{0, 65, 127};

    for (int good = 1; good <= 64; good += 21) begin
      value = {17'd0, 7'(good), 7'd0, 1'b1};
      write_reg(ADDR_CTRL, value);
      expected_ctrl = value;
      foreach (bad_rtt[b]) begin
        value = random32();
        value[0] = 1'b0;
        value[14:8] = 7'(bad_rtt[b]);
        apb_access(1'b1, ADDR_CTRL, value, 4'b1111);
        check($sformatf("CTRL R %0d pslverr", bad_rtt[b]), 32'(access_err), 1);
        read_check(ADDR_CTRL, expected_ctrl | {15'd0, rtt_pending, 16'd0});
        check_core_outputs("CTRL range");
      end
    end
    write_reg(ADDR_CTRL, CTRL_RESET);
    expected_ctrl = CTRL_RESET;
  endtask

  task automatic test_counters();
    int unsigned port;
    int unsigned counter;

    // random counts on every counter, then read twice and clear
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < COUNTERS; k++) pulse_events(p, k, 1 + random_below(20));
    end
    repeat (4) @(posedge clk);
    @(posedge pclk);
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        read_check(count_addr(p, k), expected_count[p][k]);
        read_check(count_addr(p, k), expected_count[p][k]);
      end
    end
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        write_reg(count_addr(p, k), random32());
        expected_count[p][k] = 0;
        read_check(count_addr(p, k), 0);
      end
    end

    // saturation
    port    = random_below(P);
    counter = random_below(COUNTERS - 1);
    pulse_events(port, counter, COUNT_MAX + 3);
    repeat (4) @(posedge clk);
    @(posedge pclk);
    read_check(count_addr(port, counter), COUNT_MAX);
    write_reg(count_addr(port, counter), '0);
    expected_count[port][counter] = 0;
    read_check(count_addr(port, counter), 0);
  endtask

  task automatic wait_irq_settle();
    repeat (6) @(posedge clk);
    repeat (4) @(posedge pclk);
  endtask

  task automatic test_interrupts();
    int unsigned port;

    write_reg(ADDR_IRQ_ENABLE, '0);
    expected_irq_enable = '0;
    write_reg(ADDR_IRQ_STATUS, IRQ_MASK);
    read_check(ADDR_IRQ_STATUS, '0);

    port = random_below(P);
    pulse_events(port, COUNT_LINK_DOWN, 1);
    pulse_events((port + 1) % P, COUNT_FORCED, 1);
    pulse_events((port + 2) % P, COUNT_RTT_ERR, 1);
    wait_irq_settle();
    read_check(ADDR_IRQ_STATUS, 32'h7);
    check("irq masked", 32'(irq), 0);

    // write one to clear
    write_reg(ADDR_IRQ_STATUS, 32'h2);
    read_check(ADDR_IRQ_STATUS, 32'h5);
    write_reg(ADDR_IRQ_STATUS, 32'h0);
    read_check(ADDR_IRQ_STATUS, 32'h5);

    write_reg(ADDR_IRQ_ENABLE, 32'h2);
    expected_irq_enable = 32'h2;
    wait_irq_settle();
    check("irq enabled but clear", 32'(irq), 0);
    write_reg(ADDR_IRQ_ENABLE, 32'h4);
    expected_irq_enable = 32'h4;
    wait_irq_settle();
    check("irq raised", 32'(irq), 1);
    write_reg(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    read_check(ADDR_IRQ_STATUS, '0);
    wait_irq_settle();
    check("irq cleared", 32'(irq), 0);
    pulse_events(port, COUNT_RTT_ERR, 1);
    wait_irq_settle();
    check("irq raised again", 32'(irq), 1);
    write_reg(ADDR_IRQ_STATUS, 32'h4);
    write_reg(ADDR_IRQ_ENABLE, '0);
    expected_irq_enable = '0;
  endtask

  task automatic test_image_read();
    lps_img_rd_req_t        request;
    logic            [31:0] value;
    int unsigned            polls;

    for (int n = 0; n < 6; n++) begin
      value      = random32();
      value[5:0] = 6'(random_below(P));
      write_reg(ADDR_IMG_SEL, value);
      expected_img_sel = value & IMG_SEL_MASK;
      request          = '0;
      request.in_port  = value[5:0];
      request.voq      = value[15:8];

      polls            = 0;
      do begin
        apb_access(1'b0, ADDR_IMG_DATA, '0, 4'b0000);
        polls++;
      end while (!read_data[31] && polls < 50);
      check("IMG_DATA valid", 32'(read_data[31]), 1);
      check("IMG_DATA", read_data, image_expected(expected_img_sel));
      check("image request port", 32'(image_request.in_port), 32'(request.in_port));
      check("image request VOQ", 32'(image_request.voq), 32'(request.voq));
      read_check(ADDR_IMG_SEL, expected_img_sel);
    end
  endtask

  // ===========================================================================
  // Byte strobes
  // ===========================================================================

  function automatic logic [31:0] lane_mask(input logic [3:0] lanes);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{lanes[b]}};
    return mask;
  endfunction

  task automatic strobe_write(input logic [13:0] addr, input logic [31:0] value,
                              input logic [3:0] lanes);
    apb_access(1'b1, addr, value, lanes);
    check($sformatf("write %h strobes %b pslverr", addr, lanes), 32'(access_err), 0);
  endtask

  task automatic raise_irq_status();
    pulse_events(random_below(P), COUNT_LINK_DOWN, 1);
    pulse_events(random_below(P), COUNT_FORCED, 1);
    pulse_events(random_below(P), COUNT_RTT_ERR, 1);
    wait_irq_settle();
    read_check(ADDR_IRQ_STATUS, IRQ_MASK);
  endtask

  // every register written with all strobes low
  task automatic test_strobes_all_low();
    int unsigned reads_before;

    for (int p = 0; p < P; p++) pulse_events(p, random_below(COUNTERS), 1 + random_below(4));
    raise_irq_status();
    write_reg(ADDR_IMG_SEL, 32'h0000_1A03);
    expected_img_sel = 32'h0000_1A03;
    repeat (40) @(posedge clk);
    @(posedge pclk);
    reads_before = image_reads;

    strobe_write(ADDR_CTRL, 32'h0000_0001, 4'b0000);
    strobe_write(ADDR_LINK_CFG, random32(), 4'b0000);
    strobe_write(ADDR_CREDIT_CFG, random32(), 4'b0000);
    strobe_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0000);
    strobe_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF, 4'b0000);
    strobe_write(ADDR_IMG_SEL, random32(), 4'b0000);
    strobe_write(ADDR_BUILD_ID, random32(), 4'b0000);
    strobe_write(ADDR_IMG_DATA, random32(), 4'b0000);
    strobe_write(ADDR_SLOT, random32(), 4'b0000);
    for (int p = 0; p < P; p++) begin
      strobe_write(port_addr(p, OFFSET_PORT_CTRL), random32(), 4'b0000);
      strobe_write(port_addr(p, OFFSET_PORT_STATUS), random32(), 4'b0000);
      strobe_write(port_addr(p, OFFSET_QUANTUM), random32(), 4'b0000);
      strobe_write(port_addr(p, OFFSET_CREDIT), random32(), 4'b0000);
      for (int k = 0; k < COUNTERS; k++) strobe_write(count_addr(p, k), random32(), 4'b0000);
    end
    apb_access(1'b1, 14'h0024, random32(), 4'b0000);
    check("all-low write unmapped pslverr", 32'(access_err), 1);

    repeat (40) @(posedge clk);
    @(posedge pclk);
    check("all-low write starts no image read", image_reads, reads_before);
    read_check(ADDR_IRQ_STATUS, IRQ_MASK);
    read_check(ADDR_IMG_DATA, image_word(expected_img_sel));
    check_all_registers("all-low write");

    write_reg(ADDR_IRQ_STATUS, IRQ_MASK);
    read_check(ADDR_IRQ_STATUS, '0);
  endtask

  // RW fields, W1C bits and counters with some lanes low
  task automatic test_strobes_partial();
    logic        [31:0] value;
    logic        [31:0] mask;
    int unsigned        port;
    int unsigned        counter;

    for (int lanes = 1; lanes < 16; lanes++) begin
      mask = lane_mask(4'(lanes));
      port = random_below(P);

      value = random32();
      value[14:8] = 7'(1 + random_below(CFG.max_rtt));
      strobe_write(ADDR_CTRL, value, 4'(lanes));
      expected_ctrl = (expected_ctrl & ~mask) | (value & mask & CTRL_MASK);

      value = random32();
      strobe_write(ADDR_CREDIT_CFG, value, 4'(lanes));
      expected_credit_cfg = (expected_credit_cfg & ~mask) | (value & mask & CREDIT_CFG_MASK);

      value = random32();
      strobe_write(ADDR_IRQ_ENABLE, value, 4'(lanes));
      expected_irq_enable = (expected_irq_enable & ~mask) | (value & mask & IRQ_MASK);

      value = random32();
      strobe_write(port_addr(port, OFFSET_PORT_CTRL), value, 4'(lanes));
      expected_port_ctrl[port] = (expected_port_ctrl[port] & ~mask) |
          (value & mask & PORT_CTRL_MASK);

      read_check(ADDR_CTRL, expected_ctrl | {15'd0, rtt_pending, 16'd0});
      read_check(ADDR_CREDIT_CFG, expected_credit_cfg);
      read_check(ADDR_IRQ_ENABLE, expected_irq_enable);
      read_check(port_addr(port, OFFSET_PORT_CTRL), expected_port_ctrl[port]);
      check_core_outputs($sformatf("strobes %b", 4'(lanes)));

      // R of zero, an error only when its lane is written
      value = random32();
      value[14:8] = 7'd0;
      apb_access(1'b1, ADDR_CTRL, value, 4'(lanes));
      check($sformatf("CTRL R 0 strobes %b pslverr", 4'(lanes)), 32'(access_err), 32'(lanes[1]));
      if (!lanes[1]) expected_ctrl = (expected_ctrl & ~mask) | (value & mask & CTRL_MASK);
      read_check(ADDR_CTRL, expected_ctrl | {15'd0, rtt_pending, 16'd0});

      // W1C
      raise_irq_status();
      strobe_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'(lanes));
      read_check(ADDR_IRQ_STATUS, lanes[0] ? '0 : IRQ_MASK);
      write_reg(ADDR_IRQ_STATUS, IRQ_MASK);

      // WC
      counter = random_below(COUNTERS);
      pulse_events(port, counter, 1 + random_below(6));
      repeat (4) @(posedge clk);
      @(posedge pclk);
      strobe_write(count_addr(port, counter), random32(), 4'(lanes));
      if (lanes[0] || lanes[1]) expected_count[port][counter] = 0;
      read_check(count_addr(port, counter), expected_count[port][counter]);
    end
    check_all_registers("partial writes");
  endtask

  // ===========================================================================
  // Image selection edges
  // ===========================================================================

  function automatic logic [31:0] image_word(input logic [31:0] selection);
    lps_img_rd_req_t request;
    request         = '0;
    request.in_port = selection[5:0];
    request.voq     = selection[15:8];
    return {1'b1, 6'd0, inflight_of(request), 7'd0, image_of(request)};
  endfunction

  // zero counts outside the build
  function automatic logic [31:0] image_expected(input logic [31:0] selection);
    if (32'(selection[5:0]) >= P || 32'(selection[15:10]) >= P || 32'(selection[9:8]) >= C) begin
      return 32'h8000_0000;
    end
    return image_word(selection);
  endfunction

  function automatic logic [31:0] random_selection();
    return {16'd0, 6'(random_below(P)), 2'(random_below(C)), 2'd0, 6'(random_below(P))};
  endfunction

  task automatic image_wait(input string name, input logic [31:0] expected);
    int unsigned polls;
    polls = 0;
    do begin
      apb_access(1'b0, ADDR_IMG_DATA, '0, 4'b0000);
      polls++;
    end while (!read_data[31] && polls < 50);
    check({name, " IMG_DATA"}, read_data, expected);
  endtask

  task automatic test_image_edges();
    logic        [31:0] selection;
    logic        [31:0] value;
    logic        [31:0] mask;
    int unsigned        reads_before;

    // valid low until the read returns
    selection  = random_selection();
    image_hold = 1'b1;
    write_reg(ADDR_IMG_SEL, selection);
    repeat (20) @(posedge clk);
    @(posedge pclk);
    apb_access(1'b0, ADDR_IMG_DATA, '0, 4'b0000);
    check("IMG_DATA valid while the read is held", 32'(read_data[31]), 0);
    image_hold = 1'b0;
    image_wait("held read", image_word(selection));

    // The testbench image answers with counts for any selection, so the zero
    // counts of a selection outside the build come from the block.
    for (int n = 0; n < 6; n++) begin
      selection = random_selection();
      if (n % 3 != 1) selection[5:0] = 6'(P + random_below(64 - P));
      if (n % 3 != 0) selection[15:10] = 6'(P + random_below(64 - P));
      reads_before = image_reads;
      write_reg(ADDR_IMG_SEL, selection);
      image_wait($sformatf("outside %h", selection), 32'h8000_0000);
      check("outside read reaches the image", image_reads, reads_before + 1);
      read_check(ADDR_IMG_SEL, selection);
    end

    // lanes 0 and 1 start a read of the merged selection
    selection = random_selection();
    write_reg(ADDR_IMG_SEL, selection);
    image_wait("full selection", image_word(selection));
    for (int lanes = 1; lanes < 16; lanes++) begin
      mask         = lane_mask(4'(lanes));
      value        = random_selection() | {16'(random32()), 16'd0};
      reads_before = image_reads;
      strobe_write(ADDR_IMG_SEL, value, 4'(lanes));
      selection = (selection & ~mask) | (value & mask & IMG_SEL_MASK);
      read_check(ADDR_IMG_SEL, selection);
      if (lanes[0] || lanes[1]) begin
        image_wait($sformatf("strobes %b", 4'(lanes)), image_word(selection));
        check("partial selection starts one read", image_reads, reads_before + 1);
      end else begin
        repeat (40) @(posedge clk);
        @(posedge pclk);
        check("upper lanes start no read", image_reads, reads_before);
        read_check(ADDR_IMG_DATA, image_word(selection));
      end
    end
    expected_img_sel = selection;
  endtask

  // ===========================================================================
  // Port read timing
  // ===========================================================================

  // CREDIT and PORT_STATUS change in every core cycle. Each CREDIT byte holds
  // the phase of its cycle and a slot tag, so a read shows when it was taken.
  logic churn;

  function automatic logic [CREDIT_W-1:0] churn_credit(
      input int unsigned port, input int unsigned tclass, input logic [4:0] tag,
      input logic [PHASE_W-1:0] at_phase);
    return {5'(tag + 5'(port) + 5'(3 * tclass)), at_phase};
  endfunction

  task automatic churn_core_inputs();
    logic [PHASE_W-1:0] next_phase;
    logic [        4:0] next_tag;
    while (churn) begin
      @(posedge clk);
      next_phase = phase + 1'b1;
      next_tag   = (phase == PHASE_W'(SLOT_CYCLES - 1)) ? slot_tag + 1'b1 : slot_tag;
      for (int p = 0; p < P; p++) begin
        port_status[p] <= '{
            state: lps_link_state_e'(p % 5),
            suspect: 1'b0,
            rtt: 7'(next_tag),
            delay: 6'(p),
            xoff: 1'b0,
            audit: 4'(next_phase)
        };
        for (int c = 0; c < C; c++) credit[p][c] <= churn_credit(p, c, next_tag, next_phase);
      end
    end
  endtask

  function automatic logic tag_inside(input logic [4:0] tag, input logic [4:0] first,
                                      input logic [4:0] last);
    return 5'(tag - first) <= 5'(last - first);
  endfunction

  task automatic test_port_read_phase();
    logic        [4:0] first;
    logic        [4:0] last;
    logic        [4:0] tag;
    logic              good;
    int unsigned       port;

    churn = 1'b1;
    fork
      churn_core_inputs();
    join_none
    repeat (2) @(posedge clk);
    @(posedge pclk);

    for (int n = 0; n < 24; n++) begin
      port  = random_below(P);
      first = slot_tag;
      apb_access(1'b0, port_addr(port, OFFSET_CREDIT), '0, 4'b0000);
      last = slot_tag;
      check("churn CREDIT pslverr", 32'(access_err), 0);
      tag  = read_data[7:3] - 5'(port);
      good = tag_inside(tag, first, last);
      for (int c = 0; c < C; c++) begin
        good &= read_data[8*c+:8] == churn_credit(port, c, tag, PH_SAMPLE_A);
      end
      check($sformatf("CREDIT %0d in phase 4 of a slot of the access (%h)", port, read_data),
            32'(good), 1);

      first = slot_tag;
      apb_access(1'b0, port_addr(port, OFFSET_PORT_STATUS), '0, 4'b0000);
      last = slot_tag;
      check("churn PORT_STATUS audit", 32'(read_data[11:8]), 32'(PH_SAMPLE_A));
      check("churn PORT_STATUS slot", 32'(tag_inside(5'(read_data[22:16]), first, last)), 1);
      check("churn PORT_STATUS fixed fields", read_data & 32'h3F00_0007, {
            2'd0, 6'(port), 21'd0, 3'(port % 5)});
      if (n % 4 == 0) begin
        read_check(ADDR_SLOT, 32'(slot));
        read_check(port_addr(port, OFFSET_QUANTUM), expected_quantum[port]);
      end
    end

    churn = 1'b0;
    repeat (2) @(posedge clk);
    check_all_registers("after churn");
  endtask

  task automatic test_unmapped();
    logic [13:0] addresses[$];
    logic [31:0] value;

    addresses = '{
        14'h0024,
        14'h0028,
        14'h0800,
        14'h0FFC,
        14'h0006,
        14'h0001,
        14'h1002,
        14'h1034,
        14'h1038,
        14'h103C,
        14'h2000,
        14'h2004,
        14'h3FFC
    };
    for (int p = P; p < 64; p += (p < P + 2) ? 1 : 13) begin
      addresses.push_back(port_addr(p, OFFSET_PORT_CTRL));
      addresses.push_back(port_addr(p, OFFSET_QUANTUM));
      addresses.push_back(count_addr(p, 0));
    end
    addresses.push_back(port_addr(63, OFFSET_PORT_STATUS));

    foreach (addresses[a]) begin
      value = random32();
      apb_access(1'b0, addresses[a], '0, 4'b0000);
      check($sformatf("read %h pslverr", addresses[a]), 32'(access_err), 1);
      apb_access(1'b1, addresses[a], value, 4'b1111);
      check($sformatf("write %h pslverr", addresses[a]), 32'(access_err), 1);
    end
    check_all_registers("unmapped");
  endtask

  // ===========================================================================
  // Resets of one domain
  // ===========================================================================

  // Core reset in the access phase of a set-up access. The access completes
  // with pslverr at the fourth pclk edge after rst_n falls.
  task automatic reset_under_access(input string name);
    int unsigned edges;
    @(posedge pclk);
    #1;
    penable = 1'b1;
    #(CLK_HALF / 3);
    rst_n = 1'b0;
    edges = 0;
    forever begin
      @(posedge pclk);
      edges++;
      if (pready || edges == WAIT_LIMIT) break;
    end
    check({name, " pslverr"}, 32'(pslverr), 1);
    check({name, " edge of pready"}, edges, CORE_FALL_EDGES);
    #1;
    apb_idle();
  endtask

  // Holds until the APB port has seen the release of rst_n, so that the setup
  // phase of the next access is sampled at the first edge after that.
  task automatic wait_core_release_seen(input int unsigned release_edge);
    while (pclk_edges < release_edge + CORE_RISE_EDGES) @(posedge pclk);
  endtask

  task automatic test_core_reset_mid_access();
    logic        [31:0] value;
    int unsigned        release_edge;

    write_reg(ADDR_LINK_CFG, 32'h0011_2233);
    expected_link_cfg = 32'h0011_2233;
    value             = random32();

    apb_setup(1'b1, ADDR_LINK_CFG, value, 4'b1111);
    reset_under_access("core reset mid access");

    // accesses during core reset, also back to back
    repeat (2) @(posedge pclk);
    for (int n = 0; n < 3; n++) begin
      apb_access(1'b0, ADDR_CTRL, '0, 4'b0000);
      check("read in core reset pslverr", 32'(access_err), 1);
      check("read in core reset at once", access_waits, 0);
      apb_access(1'b1, ADDR_LINK_CFG, random32(), 4'b1111);
      check("write in core reset pslverr", 32'(access_err), 1);
      check("write in core reset at once", access_waits, 0);
    end
    check("pready low in core reset", 32'(pready), 0);

    // release, then access in the first cycle after the port has seen it
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    release_edge = pclk_edges;
    expect_reset_values();
    wait_core_release_seen(release_edge);
    read_check(ADDR_LINK_CFG, LINK_CFG_RESET);
    check_all_registers("after core reset");
  endtask

  // The bus is left idle until the previous handshake has returned to rest, so
  // that the read below waits for the core when the core reset arrives.
  task automatic test_core_reset_waiting_access();
    int unsigned release_edge;

    apb_idle();
    repeat (8) @(posedge clk);
    repeat (4) @(posedge pclk);

    apb_setup(1'b0, port_addr(random_below(P), OFFSET_PORT_STATUS), '0, 4'b0000);
    reset_under_access("core reset under a waiting read");

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    release_edge = pclk_edges;
    expect_reset_values();
    wait_core_release_seen(release_edge);
    read_check(ADDR_CTRL, expected_ctrl | {15'd0, rtt_pending, 16'd0});
  endtask

  // Accesses back to back from a short core reset. Those whose setup phase is
  // sampled up to the third pclk edge after rst_n falls complete with pslverr
  // at the fourth edge. Later ones up to the fourth edge after the release
  // complete at once with pslverr, and the first one after that completes
  // normally.
  task automatic test_core_reset_release();
    int unsigned fall_edge;
    int unsigned release_edge;
    int unsigned accesses;
    int unsigned done_edge;

    #(CLK_HALF / 3);
    rst_n = 1'b0;
    fall_edge = pclk_edges;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    release_edge = pclk_edges;
    expect_reset_values();
    accesses = 0;
    do begin
      apb_access(1'b0, ADDR_BUILD_ID, '0, 4'b0000);
      accesses++;
      done_edge = setup_edge + 1 + access_waits;
      if (setup_edge <= fall_edge + CORE_FALL_EDGES - 1) begin
        check("access in the core reset fall pslverr", 32'(access_err), 1);
        check("access in the core reset fall edge of pready", done_edge - fall_edge,
              CORE_FALL_EDGES);
      end else if (setup_edge <= release_edge + CORE_RISE_EDGES) begin
        check($sformatf("access at edge %0d after core release pslverr", setup_edge - release_edge),
              32'(access_err), 1);
        check("access before the release is seen at once", access_waits, 0);
      end else begin
        check("first access after the release is seen pslverr", 32'(access_err), 0);
        check("first access after the release is seen", read_data, BUILD_ID);
      end
    end while (setup_edge <= release_edge + CORE_RISE_EDGES && accesses < 10);
    check("accesses until the core release is seen", 32'(accesses > 1), 1);
  endtask

  // A write is in flight when presetn is asserted. It may be carried out or
  // dropped, and the bus must stay quiet while presetn is low.
  task automatic test_apb_reset_mid_access();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] quiet_value;
    int unsigned port;
    int unsigned ready_seen;

    old_value = random32() & LINK_CFG_MASK;
    new_value = random32() & LINK_CFG_MASK;
    write_reg(ADDR_LINK_CFG, old_value);
    write_reg(ADDR_IRQ_ENABLE, 32'h1);
    expected_irq_enable = 32'h1;
    port = random_below(P);

    apb_setup(1'b1, ADDR_LINK_CFG, new_value, 4'b1111);
    @(posedge pclk);
    #1;
    penable = 1'b1;
    @(posedge pclk);
    #(PCLK_HALF[1] / 2);
    presetn = 1'b0;
    apb_idle();

    // the core keeps counting while the APB side is in reset
    fork
      pulse_events(port, 0, 5);
    join_none

    // select held on a write of IRQ_ENABLE while presetn is low
    quiet_value = 32'h6;
    ready_seen  = 0;
    @(posedge pclk);
    apb_setup(1'b1, ADDR_IRQ_ENABLE, quiet_value, 4'b1111);
    for (int n = 0; n < 12; n++) begin
      @(posedge pclk);
      if (pready || pslverr) ready_seen++;
      #1;
      penable = 1'b1;
    end
    check("pready in APB reset", ready_seen, 0);
    apb_idle();
    @(posedge pclk);
    presetn <= 1'b1;

    // access in the first cycle after the release
    apb_access(1'b0, ADDR_LINK_CFG, '0, 4'b0000);
    check("read after APB reset pslverr", 32'(access_err), 0);
    check("write in flight at APB reset carried out or dropped",
          32'(read_data == old_value || read_data == new_value), 1);
    expected_link_cfg = read_data;

    // the next write completes normally
    write_reg(ADDR_LINK_CFG, LINK_CFG_RESET);
    expected_link_cfg = LINK_CFG_RESET;
    wait fork;
    repeat (8) @(posedge clk);
    @(posedge pclk);
    read_check(ADDR_IRQ_ENABLE, expected_irq_enable);
    check_all_registers("after APB reset");
    write_reg(ADDR_IRQ_ENABLE, '0);
    expected_irq_enable = '0;
  endtask

  // presetn falls in the cycle in which a write is taken, at several points of
  // that cycle, and once in the next cycle. The write is dropped in the first
  // case and carried out in the second, no other register changes, and an
  // access in the first cycle after the release completes normally.
  task automatic test_apb_reset_at_start();
    int unsigned offsets[5];
    logic [31:0] old_quantum;
    logic [31:0] new_quantum;
    logic [31:0] port_ctrl;
    int unsigned port;

    offsets = '{1, pclk_half / 2, pclk_half, 2 * pclk_half - 2, 3 * pclk_half};
    foreach (offsets[o]) begin
      port        = random_below(P);
      old_quantum = random32() & QUANTUM_MASK;
      new_quantum = random32() & QUANTUM_MASK;
      port_ctrl   = random32() & PORT_CTRL_MASK;

      // the previous write carries other data to another address
      write_reg(port_addr(port, OFFSET_QUANTUM), old_quantum);
      write_reg(port_addr(port, OFFSET_PORT_CTRL), port_ctrl);
      expected_port_ctrl[port] = port_ctrl;

      // handshake at rest, so that the port takes the access at its setup
      repeat (8) @(posedge clk);
      repeat (8) @(posedge pclk);
      apb_setup(1'b1, port_addr(port, OFFSET_QUANTUM), new_quantum, 4'b1111);
      @(posedge pclk);
      #1;
      penable = 1'b1;
      if (offsets[o] > 1) #(offsets[o] - 1);
      presetn = 1'b0;
      apb_idle();
      repeat (2) @(posedge pclk);
      presetn <= 1'b1;

      apb_access(1'b0, port_addr(port, OFFSET_QUANTUM), '0, 4'b0000);
      check($sformatf("read after APB reset at start +%0d pslverr", offsets[o]), 32'(access_err),
            0);
      expected_quantum[port] = offsets[o] < 2 * pclk_half ? old_quantum : new_quantum;
      check($sformatf("write cut by APB reset at +%0d", offsets[o]), read_data,
            expected_quantum[port]);
      check_core_outputs($sformatf("APB reset at start +%0d", offsets[o]));
    end
    check_all_registers("APB reset at start");
  endtask

  // the first cycle after presetn is released with the core idle
  task automatic test_apb_reset_idle();
    apb_idle();
    @(posedge pclk);
    presetn = 1'b0;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    read_check(ADDR_BUILD_ID, BUILD_ID);
    write_reg(ADDR_CREDIT_CFG, 32'h55);
    expected_credit_cfg = 32'h55;
    read_check(ADDR_CREDIT_CFG, expected_credit_cfg);
  endtask

  // ===========================================================================
  // Crossing timing
  // ===========================================================================

  // An edge that falls on a change in the other clock domain stands for a flop
  // whose setup time is violated, which can catch the change at that edge or
  // at the next. Each prediction is made twice, with such an edge counted
  // (early) and not counted (late), and a result between the two passes.

  function automatic longint floor_div(input longint value, input longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient--;
    return quotient;
  endfunction

  // number of the n-th pclk edge after time t
  function automatic longint pclk_after(input longint t, input int unsigned n, input bit early);
    longint period;
    longint offset;
    longint first;
    period = 2 * longint'(pclk_half);
    offset = t - pclk_last;
    first  = floor_div(offset, period) + 1;
    if (early && offset % period == 0) first--;
    return longint'(pclk_edges) + first + longint'(n) - 1;
  endfunction

  function automatic longint pclk_time(input longint number);
    return pclk_last + (number - longint'(pclk_edges)) * 2 * longint'(pclk_half);
  endfunction

  // time of the n-th clk edge after time t
  function automatic longint clk_after(input longint t, input int unsigned n, input bit early);
    longint period;
    longint offset;
    longint first;
    period = 2 * longint'(CLK_HALF);
    offset = t - longint'(CLK_HALF);
    first  = floor_div(offset, period) + 1;
    if (early && offset % period == 0) first--;
    return longint'(CLK_HALF) + (first + longint'(n) - 1) * period;
  endfunction

  function automatic longint later(input longint first, input longint second);
    return first > second ? first : second;
  endfunction

  // handshake of a global register access taken at edge take: the edge that
  // raises pready and lowers the request, the fall of ack, and the edge from
  // which the port can take the next access
  function automatic longint ready_edge(input longint take, input bit early);
    return pclk_after(clk_after(pclk_time(take + 3), 6, early), 3, early);
  endfunction

  function automatic longint ack_fall(input longint ready, input bit early);
    return clk_after(pclk_time(ready), 3, early);
  endfunction

  function automatic longint idle_edge(input longint ready, input bit early);
    return pclk_after(ack_fall(ready, early), 3, early);
  endfunction

  // Global register accesses, mostly back to back. Each one is taken at its
  // setup edge or at the edge from which the port is idle again, whichever is
  // later, and pready follows the handshake.
  task automatic test_handshake_timing();
    longint             take       [2];
    longint             ready;
    longint             done_edge;
    longint             first_done;
    longint             last_done;
    logic        [13:0] addr;
    logic        [31:0] value;
    int unsigned        kind;
    int unsigned        exact;

    apb_idle();
    repeat (8) @(posedge clk);
    repeat (8) @(posedge pclk);
    ready = -1;
    exact = 0;
    for (int n = 0; n < 24; n++) begin
      kind  = random_below(3);
      addr  = kind == 2 ? ADDR_BUILD_ID : ADDR_LINK_CFG;
      value = random32() & LINK_CFG_MASK;
      apb_access(kind == 0, addr, value, 4'b1111);
      done_edge = longint'(setup_edge) + longint'(access_waits) + 1;
      check("timed access pslverr", 32'(access_err), 0);
      if (kind == 0) expected_link_cfg = value;
      else check("timed read", read_data, kind == 2 ? BUILD_ID : expected_link_cfg);

      for (int e = 0; e < 2; e++) begin
        take[e] = longint'(setup_edge);
        if (ready >= 0) take[e] = later(take[e], idle_edge(ready, e == 0));
      end
      first_done = ready_edge(take[0], 1'b1) + 1;
      last_done  = ready_edge(take[1], 1'b0) + 1;
      check($sformatf(
            "access %0d completes from edge %0d to %0d",
            n,
            first_done - longint'(setup_edge),
            last_done - longint'(setup_edge)
            ), 32'(done_edge >= first_done && done_edge <= last_done), 1);
      if (first_done == last_done) exact++;

      ready = done_edge - 1;
      if (random_below(4) == 0) repeat (random_below(4)) @(posedge pclk);
    end
    check("handshake timing predicted exactly at least once", 32'(exact > 0), 1);
  endtask

  // Take of the first access after an APB reset released at edge
  // release_edge. The request side is free after the cut write when it was
  // carried out, and after the write before it otherwise. A carried write lost
  // its APB request to presetn, so the request side also waits until the
  // third edge after the port sees the core up, which is the third edge after
  // the release.
  function automatic longint take_after_reset(
      input logic carried, input longint take, input longint ready_old, input longint fall,
      input longint release_edge, input longint setup_at, input bit early);
    longint free;
    if (carried) begin
      free = later(pclk_after(ack_fall(ready_edge(take, early), early), 3, early),
                   pclk_after(fall, 4, early));
      free = later(free, release_edge + 6);
    end else begin
      free = later(pclk_after(ack_fall(ready_old, early), 3, early), ready_old + 4);
    end
    return later(later(release_edge + 6, free + 3), setup_at);
  endfunction

  // A write back to back after another is cut by presetn half a cycle before
  // its take, half a cycle after it, or half a cycle after the next edge. It
  // is dropped in the first two cases and carried out in the third. The read
  // in the first cycle after the release waits for the request side.
  task automatic test_apb_reset_take();
    logic        [31:0] old_value;
    logic        [31:0] new_value;
    longint             ready_old;
    longint             take         [2];
    longint             read_take    [2];
    longint             fall;
    longint             release_edge;
    longint             done_edge;
    longint             first_done;
    longint             last_done;
    longint             read_setup;
    int unsigned        mode;
    logic               carried;
    logic               either;
    int unsigned        exact;

    exact = 0;
    for (int n = 0; n < 18; n++) begin
      mode      = n % 3;
      old_value = random32() & LINK_CFG_MASK;
      new_value = old_value ^ 32'h0011_0101;
      write_reg(ADDR_LINK_CFG, old_value);
      ready_old = longint'(setup_edge) + longint'(access_waits);
      if (random_below(3) == 0) @(posedge pclk);

      apb_setup(1'b1, ADDR_LINK_CFG, new_value, 4'b1111);
      for (int e = 0; e < 2; e++) begin
        take[e] = later(longint'(setup_edge), idle_edge(ready_old, e == 0));
      end
      case (mode)
        0:       fall = pclk_time(take[0]) - longint'(pclk_half);
        1:       fall = pclk_time(take[1]) + longint'(pclk_half);
        default: fall = pclk_time(take[1] + 1) + longint'(pclk_half);
      endcase
      carried = mode == 2;
      either  = mode == 1 && take[0] != take[1];

      if (fall > pclk_time(longint'(setup_edge))) begin
        @(posedge pclk);
        #1;
        penable = 1'b1;
      end
      #(fall - longint'($time));
      presetn = 1'b0;
      apb_idle();
      repeat (1 + random_below(6)) @(posedge pclk);
      presetn <= 1'b1;
      #1;
      release_edge = longint'(pclk_edges);

      apb_access(1'b0, ADDR_LINK_CFG, '0, 4'b0000);
      done_edge  = longint'(setup_edge) + longint'(access_waits) + 1;
      read_setup = longint'(setup_edge);
      check("read after a cut write pslverr", 32'(access_err), 0);
      if (either) begin
        check("write cut within a cycle of its take carried out or dropped",
              32'(read_data == old_value || read_data == new_value), 1);
      end else begin
        check($sformatf("write cut by APB reset (%0d)", mode), read_data,
              carried ? new_value : old_value);
      end
      expected_link_cfg = read_data;

      // An ambiguous take spans a write dropped at the late take and one
      // carried out from the early take, whose request side is free later.
      read_take[0] =
          take_after_reset(carried, take[0], ready_old, fall, release_edge, read_setup, 1'b1);
      if (either) take[1] = take[0];
      read_take[1] = take_after_reset(carried || either, take[1], ready_old, fall, release_edge,
                                      read_setup, 1'b0);
      first_done = ready_edge(read_take[0], 1'b1) + 1;
      last_done = ready_edge(read_take[1], 1'b0) + 1;
      check($sformatf(
            "read after APB reset (%0d) completes at edge %0d, from %0d to %0d",
            mode,
            done_edge - release_edge,
            first_done - release_edge,
            last_done - release_edge
            ), 32'(done_edge >= first_done && done_edge <= last_done), 1);
      if (!either && first_done == last_done) exact++;
    end
    check("APB reset timing predicted exactly at least once", 32'(exact > 0), 1);
    check_all_registers("APB reset at the take");
  endtask

  // IRQ_STATUS changes at the clk edge that samples the event, and irq
  // follows at the second pclk edge after the next clk edge.
  task automatic test_irq_timing();
    longint      status_change;
    longint      first_edge;
    longint      last_edge;
    longint      raised;
    int unsigned port;

    write_reg(ADDR_IRQ_STATUS, IRQ_MASK);
    write_reg(ADDR_IRQ_ENABLE, 32'h4);
    expected_irq_enable = 32'h4;
    for (int n = 0; n < 8; n++) begin
      wait_irq_settle();
      check("irq low before the event", 32'(irq), 0);
      port = random_below(P);
      repeat (random_below(7)) @(posedge clk);
      @(posedge clk);
      port_events[port] <= event_of(COUNT_RTT_ERR);
      status_change = clk_after(longint'($time), 1, 1'b0);
      @(posedge clk);
      port_events[port] <= '0;
      expected_count[port][COUNT_RTT_ERR]++;

      raised = -1;
      for (int e = 0; e < 12 && raised < 0; e++) begin
        @(posedge pclk);
        #1;
        if (irq) raised = longint'(pclk_edges);
      end
      first_edge = pclk_after(clk_after(status_change, 1, 1'b0), 2, 1'b1);
      last_edge  = pclk_after(clk_after(status_change, 1, 1'b0), 2, 1'b0);
      check($sformatf("irq raised at edge %0d, expected %0d to %0d", raised, first_edge, last_edge),
            32'(raised >= first_edge && raised <= last_edge), 1);
      write_reg(ADDR_IRQ_STATUS, 32'h4);
    end
    write_reg(ADDR_IRQ_ENABLE, '0);
    expected_irq_enable = '0;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    string seed_name;
    string build_name;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "harbour";
    random_state = 32'h9E37_79B9;
    for (int i = 0; i < seed_name.len(); i++) begin
      random_state = (random_state ^ 32'(seed_name[i])) * 32'h0100_0193;
    end
    if (random_state == 0) random_state = 1;

    passed      = 0;
    failed      = 0;
    rst_n       = 1'b0;
    presetn     = 1'b0;
    port_events = '0;
    port_status = '0;
    credit      = '0;
    rtt_pending = 1'b0;
    slot        = '0;
    churn       = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pprot       = '0;
    apb_idle();

    for (int ratio = 0; ratio < RATIOS; ratio++) begin
      pclk_half = PCLK_HALF[ratio];
      $display("csr: pclk half period %0d ps, clk half period %0d ps", pclk_half, CLK_HALF);
      reset_both();
      test_reset_values();
      test_read_write();
      test_ctrl_range();
      test_counters();
      test_interrupts();
      test_irq_timing();
      test_image_read();
      test_strobes_all_low();
      test_strobes_partial();
      test_image_edges();
      test_port_read_phase();
      test_unmapped();
      test_core_reset_mid_access();
      test_core_reset_waiting_access();
      test_core_reset_release();
      test_apb_reset_mid_access();
      test_apb_reset_at_start();
      test_apb_reset_idle();
      test_handshake_timing();
      test_apb_reset_take();
    end

    build_name = ENGINES > 1 ? "cioq8" : "iq8";
    $display("csr %s: %0d checks passed, %0d failed", build_name, passed, failed);
    if (failed != 0 || passed == 0) begin
      $display("FAIL");
      $fatal(1, "csr: failures");
    end
    $display("PASS");
    $finish;
  end

endmodule
