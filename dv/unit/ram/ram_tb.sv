// =============================================================================
// ram_tb.sv : self-checking testbench of the RAM wrappers
// =============================================================================

module ram_tb;

  // ===========================================================================
  // Memories under test
  // ===========================================================================

  localparam int unsigned WIDE_DEPTH = 128;
  localparam int unsigned NARROW_DEPTH = 64;
  localparam int unsigned SINGLE_DEPTH = 128;
  localparam int unsigned RANDOM_STEPS = 4000;

  typedef logic [63:0] wide_t;

  typedef struct packed {
    logic [8:0] image;
    logic [8:0] inflight;
  } entry_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                              wide_re;
  logic   [  $clog2(WIDE_DEPTH)-1:0] wide_raddr;
  wide_t                             wide_rdata;
  logic                              wide_we;
  logic   [  $clog2(WIDE_DEPTH)-1:0] wide_waddr;
  wide_t                             wide_wdata;

  logic                              narrow_re;
  logic   [$clog2(NARROW_DEPTH)-1:0] narrow_raddr;
  entry_t                            narrow_rdata;
  logic                              narrow_we;
  logic   [$clog2(NARROW_DEPTH)-1:0] narrow_waddr;
  entry_t                            narrow_wdata;

  logic                              single_ce;
  logic                              single_we;
  logic   [$clog2(SINGLE_DEPTH)-1:0] single_addr;
  wide_t                             single_wdata;
  wide_t                             single_rdata;

  lps_ram_1r1w #(
      .DEPTH (WIDE_DEPTH),
      .data_t(wide_t)
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (wide_re),
      .raddr(wide_raddr),
      .rdata(wide_rdata),
      .we   (wide_we),
      .waddr(wide_waddr),
      .wdata(wide_wdata)
  );

  lps_ram_1r1w #(
      .DEPTH (NARROW_DEPTH),
      .data_t(entry_t)
  ) u_narrow (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (narrow_re),
      .raddr(narrow_raddr),
      .rdata(narrow_rdata),
      .we   (narrow_we),
      .waddr(narrow_waddr),
      .wdata(narrow_wdata)
  );

  lps_ram_1rw #(
      .DEPTH (SINGLE_DEPTH),
      .data_t(wide_t)
  ) u_single (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (single_ce),
      .we   (single_we),
      .addr (single_addr),
      .wdata(single_wdata),
      .rdata(single_rdata)
  );

  // ===========================================================================
  // Reference arrays and scoring
  // ===========================================================================

  wide_t wide_ref[WIDE_DEPTH];
  logic wide_known[WIDE_DEPTH];
  entry_t narrow_ref[NARROW_DEPTH];
  logic narrow_known[NARROW_DEPTH];
  wide_t single_ref[SINGLE_DEPTH];
  logic single_known[SINGLE_DEPTH];

  int passed = 0;
  int failed = 0;

  function automatic void check(input string name, input logic [63:0] got,
                                input logic [63:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %h, expected %h", name, got, expected);
    end
  endfunction

  // inputs change on the falling edge, outputs are checked there too
  task automatic step();
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic idle();
    wide_re   = 1'b0;
    wide_we   = 1'b0;
    narrow_re = 1'b0;
    narrow_we = 1'b0;
    single_ce = 1'b0;
    single_we = 1'b0;
  endtask

  function automatic wide_t random_wide();
    return {$urandom(), $urandom()};
  endfunction

  // ===========================================================================
  // Directed checks, one-read one-write
  // ===========================================================================

  task automatic directed_1r1w();
    wide_t first;
    wide_t second;
    first  = random_wide();
    second = ~first;

    // latency
    idle();
    wide_we    = 1'b1;
    wide_waddr = 7'd5;
    wide_wdata = first;
    step();
    wide_waddr = 7'd6;
    wide_wdata = second;
    step();
    idle();
    wide_re    = 1'b1;
    wide_raddr = 7'd6;
    step();
    wide_raddr = 7'd5;
    #1;
    check("1r1w data before the read edge", wide_rdata, second);
    step();
    idle();
    check("1r1w read latency one cycle", wide_rdata, first);

    // read during write of the same address
    wide_re    = 1'b1;
    wide_raddr = 7'd5;
    wide_we    = 1'b1;
    wide_waddr = 7'd5;
    wide_wdata = second;
    step();
    idle();
    check("1r1w read during write returns old data", wide_rdata, first);

    // hold while re is low, across a write of the read address
    wide_we    = 1'b1;
    wide_waddr = 7'd5;
    wide_wdata = random_wide();
    wide_raddr = 7'd9;
    step();
    idle();
    step();
    check("1r1w rdata holds without re", wide_rdata, first);
    wide_ref[5]   = wide_wdata;
    wide_known[5] = 1'b1;
    wide_ref[6]   = second;
    wide_known[6] = 1'b1;

    // next read sees the last write
    wide_re    = 1'b1;
    wide_raddr = 7'd5;
    step();
    idle();
    check("1r1w read after write", wide_rdata, wide_ref[5]);
  endtask

  // ===========================================================================
  // Directed checks, single port
  // ===========================================================================

  task automatic directed_1rw();
    wide_t first;
    first = random_wide();

    idle();
    single_ce    = 1'b1;
    single_we    = 1'b1;
    single_addr  = 7'd17;
    single_wdata = first;
    step();
    single_addr  = 7'd18;
    single_wdata = ~first;
    step();
    single_we = 1'b0;
    step();
    single_addr = 7'd17;
    #1;
    check("1rw data before the read edge", single_rdata, ~first);
    step();
    idle();
    check("1rw read latency one cycle", single_rdata, first);

    single_ce    = 1'b1;
    single_we    = 1'b1;
    single_addr  = 7'd17;
    single_wdata = ~first;
    step();
    idle();
    check("1rw write cycle returns old data", single_rdata, first);
    single_ref[17] = ~first;
    single_known[17] = 1'b1;

    single_addr = 7'd3;
    step();
    step();
    check("1rw rdata holds without ce", single_rdata, first);
  endtask

  // ===========================================================================
  // Random traffic against the reference arrays
  // ===========================================================================

  task automatic random_traffic();
    logic   wide_pending;
    wide_t  wide_expected;
    logic   wide_expected_known;
    wide_t  wide_hold;
    logic   narrow_pending;
    entry_t narrow_expected;
    logic   narrow_expected_known;
    logic   single_pending;
    wide_t  single_expected;
    logic   single_expected_known;

    wide_pending   = 1'b0;
    narrow_pending = 1'b0;
    single_pending = 1'b0;
    wide_hold      = wide_rdata;

    for (int n = 0; n < RANDOM_STEPS; n++) begin
      idle();

      wide_re = ($urandom_range(3) != 0);
      wide_we = ($urandom_range(1) != 0);
      wide_raddr = 7'($urandom_range(WIDE_DEPTH - 1));
      wide_waddr = ($urandom_range(3) == 0) ? wide_raddr : 7'($urandom_range(WIDE_DEPTH - 1));
      wide_wdata = random_wide();

      narrow_re = ($urandom_range(1) != 0);
      narrow_we = ($urandom_range(2) != 0);
      narrow_raddr = 6'($urandom_range(NARROW_DEPTH - 1));
      narrow_waddr = ($urandom_range(3) == 0) ? narrow_raddr : 6'($urandom_range(NARROW_DEPTH - 1));
      narrow_wdata = entry_t'($urandom());

      single_ce = ($urandom_range(3) != 0);
      single_we = ($urandom_range(1) != 0);
      single_addr = 7'($urandom_range(SINGLE_DEPTH - 1));
      single_wdata = random_wide();

      // expectations use the contents before this cycle's writes
      wide_pending = wide_re;
      wide_expected = wide_ref[wide_raddr];
      wide_expected_known = wide_known[wide_raddr];
      narrow_pending = narrow_re;
      narrow_expected = narrow_ref[narrow_raddr];
      narrow_expected_known = narrow_known[narrow_raddr];
      single_pending = single_ce;
      single_expected = single_ref[single_addr];
      single_expected_known = single_known[single_addr];

      if (wide_we) begin
        wide_ref[wide_waddr]   = wide_wdata;
        wide_known[wide_waddr] = 1'b1;
      end
      if (narrow_we) begin
        narrow_ref[narrow_waddr]   = narrow_wdata;
        narrow_known[narrow_waddr] = 1'b1;
      end
      if (single_ce && single_we) begin
        single_ref[single_addr]   = single_wdata;
        single_known[single_addr] = 1'b1;
      end

      step();

      if (wide_pending) begin
        if (wide_expected_known) check("1r1w random read", wide_rdata, wide_expected);
        wide_hold = wide_rdata;
      end else begin
        check("1r1w random hold", wide_rdata, wide_hold);
      end
      if (narrow_pending && narrow_expected_known) begin
        check("1r1w struct random read", 64'(narrow_rdata), 64'(narrow_expected));
      end
      if (single_pending && single_expected_known) begin
        check("1rw random read", single_rdata, single_expected);
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int a = 0; a < WIDE_DEPTH; a++) wide_known[a] = 1'b0;
    for (int a = 0; a < NARROW_DEPTH; a++) narrow_known[a] = 1'b0;
    for (int a = 0; a < SINGLE_DEPTH; a++) single_known[a] = 1'b0;

    rst_n = 1'b0;
    idle();
    step();
    rst_n = 1'b1;
    directed_1r1w();
    directed_1rw();
    random_traffic();

    $display("ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ram: failures");
    $finish;
  end

endmodule
