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

  logic core_released;
  logic apb_released;

  initial begin
    rst_n         = 1'b0;
    core_released = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    core_released = 1'b1;
  end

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
  // edge that set them. Sampling starts at the first falling edge after the
  // release, so the release cycle itself is checked.

  int unsigned core_checked = 0;
  int unsigned apb_checked = 0;
  int unsigned errors = 0;
  int unsigned slot_starts = 0;

  task automatic report(input string name, input logic [PORTS-1:0] value, input int unsigned cycle);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("xcheck: %s unknown at cycle %0d after release (%b), time %0t ps", name, cycle,
               value, $time);
    end
  endtask

  always @(negedge clk) begin
    if (core_released && core_checked < CHECK_CYCLES) begin
      core_checked++;
      if ($isunknown(tx_valid)) report("tx_valid", tx_valid, core_checked);
      if ($isunknown(slot_start)) report("slot_start", PORTS'(slot_start), core_checked);
      if ($isunknown(xbar_valid)) report("xbar_cfg valid", xbar_valid, core_checked);
      if (slot_start === 1'b1) slot_starts++;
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

  // A netlist whose slot timer does not run would pass the checks above with
  // constant outputs, so slot_start must also pulse once per slot.

  initial begin
    wait (core_checked == CHECK_CYCLES && apb_checked == PCHECK_CYCLES);
    if (slot_starts != CHECK_CYCLES / SLOT_CYCLES) begin
      errors++;
      $display("xcheck: %0d slot_start pulses in %0d cycles, %0d expected", slot_starts,
               CHECK_CYCLES, CHECK_CYCLES / SLOT_CYCLES);
    end
    if (errors == 0) begin
      $display("xcheck: PASS, %0d clk and %0d pclk cycles checked", core_checked, apb_checked);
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
