// =============================================================================
// lps_gls_xcheck_tb.sv : control outputs known after reset from X
// =============================================================================

`timescale 1ps / 1ps

module lps_gls_xcheck_tb;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned PORTS = 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned XBAR_W = 7;
  localparam int unsigned SLOT_CYCLES = 8;

  localparam time CLK_HALF = 1042;
  localparam time PCLK_HALF = 5000;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned PRESET_CYCLES = 4;

  // 150 slots, so that every row of the 128-row crossbar line is read once
  localparam int unsigned CHECK_CYCLES = 1200;
  localparam int unsigned PCHECK_CYCLES = 240;
  localparam int unsigned REPORT_LIMIT = 20;

  // ===========================================================================
  // Netlist
  // ===========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    pclk;
  logic                    presetn;
  logic [       PORTS-1:0] rx_valid;
  logic [PORTS*WORD_W-1:0] rx_word;
  wire  [       PORTS-1:0] tx_valid;
  wire  [PORTS*WORD_W-1:0] tx_word;
  wire                     slot_start;
  wire  [PORTS*XBAR_W-1:0] xbar_cfg;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [            13:0] paddr;
  logic [            31:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  wire  [            31:0] prdata;
  wire                     pready;
  wire                     pslverr;
  wire                     irq;

  lps_gls_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .pclk      (pclk),
      .presetn   (presetn),
      .rx_valid  (rx_valid),
      .rx_word   (rx_word),
      .tx_valid  (tx_valid),
      .tx_word   (tx_word),
      .slot_start(slot_start),
      .xbar_cfg  (xbar_cfg),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq)
  );

  // valid bit of each crossbar entry, the top bit of its field
  logic [PORTS-1:0] xbar_valid;

  for (genvar p = 0; p < PORTS; p++) begin : g_xbar_valid
    assign xbar_valid[p] = xbar_cfg[p*XBAR_W+XBAR_W-1];
  end

  // ===========================================================================
  // Clocks, resets and idle inputs
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(PCLK_HALF / 3);
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  initial begin
    rx_valid = '0;
    rx_word  = '0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    paddr    = '0;
    pwdata   = '0;
    pstrb    = '0;
    pprot    = '0;
  end

  logic apb_released;

  initial begin
    presetn      = 1'b0;
    apb_released = 1'b0;
    repeat (PRESET_CYCLES) @(negedge pclk);
    presetn = 1'b1;
    apb_released = 1'b1;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Outputs are sampled on the falling edge, half a cycle after the rising
  // edge that set them. rst_n is released on the falling edge of cycle c, so
  // cycle c + 2 is phase 0 of slot 0, and the core reset is low in every
  // cycle sampled before it.

  int unsigned reset_checked = 0;
  int unsigned core_checked = 0;
  int unsigned apb_checked = 0;
  int unsigned errors = 0;
  int unsigned slot_starts = 0;

  task automatic report(input string name, input logic [PORTS-1:0] value, input int cycle);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("xcheck: %s unknown in cycle %0d from the release (%b), time %0t ps", name,
               cycle, value, $time);
    end
  endtask

  task automatic report_value(input string name, input logic [PORTS-1:0] value,
                              input logic [PORTS-1:0] expected, input int cycle);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("xcheck: %s is %b in cycle %0d from the release, %b expected, time %0t ps",
               name, value, cycle, expected, $time);
    end
  endtask

  // unknown bits, then the value where it is defined
  task automatic check_output(input string name, input logic [PORTS-1:0] value,
                              input logic [PORTS-1:0] expected, input bit compare,
                              input int cycle);
    if ($isunknown(value)) begin
      report(name, value, cycle);
    end else if (compare && value !== expected) begin
      report_value(name, value, expected, cycle);
    end
  endtask

  // outputs of cycle c + cycle
  task automatic check_core(input int cycle);
    int               slot_cycle;
    logic             phase0;
    logic [PORTS-1:0] tx_expected;

    slot_cycle  = cycle - int'(RELEASE_CYCLES);
    phase0      = slot_cycle >= 0 && slot_cycle % int'(SLOT_CYCLES) == 0;
    tx_expected = phase0 && slot_cycle >= int'(SLOT_CYCLES) ? '1 : '0;

    check_output("tx_valid", tx_valid, tx_expected, 1'b1, cycle);
    check_output("slot_start", PORTS'(slot_start), PORTS'(phase0), 1'b1, cycle);
    check_output("xbar_cfg valid", xbar_valid, '0, slot_cycle < 0, cycle);

    if (cycle > 0 && slot_start === 1'b1) slot_starts++;
  endtask

  // The sample of the release cycle is taken before rst_n rises in the same
  // time step, so reset and checks run in one process.
  initial begin
    rst_n = 1'b0;
    for (int cycle = 1 - int'(RESET_CYCLES); cycle <= 0; cycle++) begin
      @(negedge clk);
      check_core(cycle);
      reset_checked++;
    end

    rst_n = 1'b1;
    while (core_checked < CHECK_CYCLES) begin
      @(negedge clk);
      core_checked++;
      check_core(int'(core_checked));
    end
  end

  always @(negedge pclk) begin
    if (apb_released && apb_checked < PCHECK_CYCLES) begin
      apb_checked++;
      if ($isunknown(pready)) report("pready", PORTS'(pready), apb_checked);
      if ($isunknown(pslverr)) report("pslverr", PORTS'(pslverr), apb_checked);
      if ($isunknown(irq)) report("irq", PORTS'(irq), apb_checked);
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // one slot_start per slot after the release

  initial begin
    wait (core_checked == CHECK_CYCLES && apb_checked == PCHECK_CYCLES);
    if (slot_starts != CHECK_CYCLES / SLOT_CYCLES) begin
      errors++;
      $display("xcheck: %0d slot_start pulses in %0d cycles, %0d expected", slot_starts,
               CHECK_CYCLES, CHECK_CYCLES / SLOT_CYCLES);
    end
    if (errors == 0) begin
      $display("xcheck: PASS, %0d clk cycles in reset, %0d clk and %0d pclk cycles checked",
               reset_checked, core_checked, apb_checked);
    end else begin
      $display("xcheck: FAIL, %0d errors in %0d clk and %0d pclk cycles", errors, core_checked,
               apb_checked);
    end
    $finish;
  end

  initial begin
    #((CHECK_CYCLES + RESET_CYCLES) * CLK_HALF * 4 + (PCHECK_CYCLES + PRESET_CYCLES) * PCLK_HALF * 4);
    $display("xcheck: FAIL, time-out with %0d clk and %0d pclk cycles checked", core_checked,
             apb_checked);
    $finish;
  end

endmodule
