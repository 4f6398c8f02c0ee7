// =============================================================================
// lps_align_grant.sv : column-banked grant record delay line
// =============================================================================

module lps_align_grant
  import lps_pkg::*;
#(
    parameter  lps_cfg_t    CFG     = LPS_CFG_IQ64,
    parameter  type         grant_t = lps_grant_t,
    localparam int unsigned P       = CFG.ports,
    localparam int unsigned E       = CFG.engines,
    localparam int unsigned ROW_W   = $clog2(CFG.grant_delay)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic   [PHASE_W-1:0]              phase,
    input  logic   [  ROW_W-1:0]              slot,
    input  logic   [    RTT_W:0]              elapsed,
    input  grant_t [      E-1:0][      P-1:0] commit,
    input  logic   [      P-1:0]              link_up,
    input  logic   [      P-1:0][DELAY_W-1:0] link_delay,
    output grant_t [      E-1:0][      P-1:0] tx_rec,
    output grant_t [      E-1:0][      P-1:0] cancelled
);

  // ===========================================================================
  // Geometry and schedule
  // ===========================================================================

  localparam int unsigned ROWS = CFG.grant_delay;
  localparam int unsigned PORT_BITS = E * GRANT_W;
  localparam int unsigned RAM_BITS = 64;
  localparam int unsigned PORTS_PER_RAM = RAM_BITS / PORT_BITS;
  localparam int unsigned RAMS = (P + PORTS_PER_RAM - 1) / PORTS_PER_RAM;

  localparam logic [PHASE_W-1:0] PH_LAST = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PH_WRITE = (E > 1) ? PH_COMMIT_B : PH_COMMIT_A;

  // IQ64 needs seven reads per RAM and starts them in phase 7 of the previous
  // slot. In CIOQ2 they must follow the row write of phase 7.
  localparam logic [PHASE_W-1:0] PH_READ = (E > 1) ? PHASE_W'(PH_COMMIT_B + 1) : PH_LAST;
  localparam logic [PHASE_W-1:0] PH_LATCH = PH_READ - 1'b1;

  // reads whose data is captured by the end of phase 6
  localparam int unsigned READ_SLOTS =
      (SLOT_CYCLES + int'(PH_LAST) - 2 - int'(PH_READ)) % SLOT_CYCLES + 1;

  if (E < 1 || E > 2) begin : g_bad_engines
    $error("lps_align_grant: one or two engines are supported");
  end
  if (PORTS_PER_RAM < 1 || PORTS_PER_RAM > READ_SLOTS) begin : g_bad_schedule
    $error("lps_align_grant: %0d reads per slot do not fit", PORTS_PER_RAM);
  end
  if (ROWS != 2 ** DELAY_W) begin : g_bad_rows
    $error("lps_align_grant: line depth must cover every delay");
  end

  function automatic grant_t clean(input grant_t rec);
    return rec.valid ? rec : '0;
  endfunction

  function automatic logic [PHASE_W-1:0] capture_phase(input int unsigned port);
    return PHASE_W'(int'(PH_READ) + port % PORTS_PER_RAM + 1);
  endfunction

  // ===========================================================================
  // Per-word state
  // ===========================================================================

  // Latch the delay only while the link is up. A port that went down keeps
  // its delay, so every record still in the line is read once and cancelled.
  logic [ROW_W-1:0]              base_row;
  logic [    P-1:0][DELAY_W-1:0] port_delay;
  logic [    P-1:0]              zero_delay;
  logic [    P-1:0]              known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_row   <= '0;
      port_delay <= '0;
    end else if (phase == PH_LATCH) begin
      base_row <= slot;
      for (int p = 0; p < P; p++) begin
        if (link_up[p]) port_delay[p] <= link_delay[p];
      end
    end
  end

  // The RAM is not reset. A record of m(s-1-d) counts only when s > d.
  always_comb begin
    for (int p = 0; p < P; p++) begin
      zero_delay[p] = (port_delay[p] == '0);
      known[p]      = (elapsed > (RTT_W + 1)'(port_delay[p]));
    end
  end

  // ===========================================================================
  // Row write
  // ===========================================================================

  grant_t [E-1:0][P-1:0] write_rec;
  grant_t [E-1:0][P-1:0] read_rec;

  if (E > 1) begin : g_engine_a_hold
    grant_t [P-1:0] engine_a;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        engine_a <= '0;
      end else if (phase == PH_COMMIT_A) begin
        for (int p = 0; p < P; p++) engine_a[p] <= clean(commit[0][p]);
      end
    end

    always_comb begin
      for (int p = 0; p < P; p++) begin
        write_rec[0][p] = engine_a[p];
        write_rec[1][p] = clean(commit[1][p]);
      end
    end
  end else begin : g_engine_a_direct
    always_comb begin
      for (int p = 0; p < P; p++) write_rec[0][p] = clean(commit[0][p]);
    end
  end

  // ===========================================================================
  // Column banks
  // ===========================================================================

  logic             line_we;
  logic [ROW_W-1:0] write_row;

  assign line_we   = (phase == PH_WRITE);
  assign write_row = slot - 1'b1;

  for (genvar g = 0; g < RAMS; g++) begin : g_ram
    localparam int unsigned FIRST = g * PORTS_PER_RAM;
    localparam int unsigned COUNT = (P - FIRST < PORTS_PER_RAM) ? P - FIRST : PORTS_PER_RAM;
    localparam int unsigned WIDTH = COUNT * PORT_BITS;

    logic             re;
    logic [ROW_W-1:0] raddr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;

    for (genvar j = 0; j < COUNT; j++) begin : g_column
      for (genvar e = 0; e < E; e++) begin : g_engine
        assign wdata[(j*E+e)*GRANT_W+:GRANT_W] = write_rec[e][FIRST+j];
        assign read_rec[e][FIRST+j]            = rdata[(j*E+e)*GRANT_W+:GRANT_W];
      end
    end

    // A zero-delay port takes the bypass. Its read is skipped because its row
    // may be the one written in the same cycle.
    always_comb begin
      re    = 1'b0;
      raddr = base_row;
      for (int j = 0; j < COUNT; j++) begin
        if (phase == PHASE_W'(int'(PH_READ) + j)) begin
          re    = !zero_delay[FIRST+j];
          raddr = base_row - port_delay[FIRST+j];
        end
      end
    end

    lps_ram_1r1w #(
        .DEPTH (ROWS),
        .data_t(logic [WIDTH-1:0])
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (line_we),
        .waddr(write_row),
        .wdata(wdata)
    );
  end

  // ===========================================================================
  // Read capture and bypass
  // ===========================================================================

  grant_t [E-1:0][P-1:0] delayed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed <= '0;
    end else begin
      for (int p = 0; p < P; p++) begin
        if (zero_delay[p]) begin
          if (phase == PH_COMMIT_A) delayed[0][p] <= known[p] ? clean(commit[0][p]) : '0;
        end else if (phase == capture_phase(p)) begin
          for (int e = 0; e < E; e++) delayed[e][p] <= known[p] ? read_rec[e][p] : '0;
        end
      end
    end
  end

  // ===========================================================================
  // Presentation and cancellation
  // ===========================================================================

  // Engine B commits in phase 7 itself. A zero-delay port takes its record
  // straight from the commit, whose fields are settled before validation. The
  // fields are passed on raw and only the valid bit carries the late result.
  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int p = 0; p < P; p++) begin
        grant_t rec;
        rec = delayed[e][p];
        if (E > 1 && e == E - 1 && zero_delay[p]) begin
          rec       = commit[e][p];
          rec.valid = known[p] && commit[e][p].valid;
        end
        tx_rec[e][p]       = rec;
        tx_rec[e][p].valid = link_up[p] && rec.valid;
        cancelled[e][p]    = (phase == PH_LAST && !link_up[p]) ? clean(rec) : '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar e = 0; e < E; e++) begin : g_assert_engine
    for (genvar p = 0; p < P; p++) begin : g_assert_port
      a_rec_needs_link :
      assert property (@(posedge clk) disable iff (!rst_n) tx_rec[e][p].valid |-> link_up[p]);

      a_cancel_in_last_phase :
      assert property (@(posedge clk) disable iff (!rst_n)
        cancelled[e][p].valid |-> phase == PH_LAST && !link_up[p]);
    end
  end

  for (genvar g = 0; g < RAMS; g++) begin : g_assert_ram
    a_no_row_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_ram[g].re && line_we |-> g_ram[g].raddr != write_row);
  end
`endif

endmodule
