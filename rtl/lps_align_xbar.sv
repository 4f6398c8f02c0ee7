// =============================================================================
// lps_align_xbar.sv : crossbar configuration delay line, one engine
// =============================================================================

module lps_align_xbar
  import lps_pkg::*;
#(
    parameter  lps_cfg_t                  CFG          = LPS_CFG_IQ64,
    parameter  logic        [PHASE_W-1:0] COMMIT_PHASE = PH_COMMIT_A,
    localparam int unsigned               P            = CFG.ports,
    localparam int unsigned               ROW_W        = $clog2(CFG.xbar_rows)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [PHASE_W-1:0] phase,
    input  logic      [  ROW_W-1:0] slot,
    input  logic      [  RTT_W-1:0] rtt_max,
    input  logic                    row_valid,
    input  lps_xbar_t [      P-1:0] commit_xbar,
    output lps_xbar_t [      P-1:0] xbar_cfg
);

  // ===========================================================================
  // Geometry and schedule
  // ===========================================================================

  localparam int unsigned LINE_BITS = P * XBAR_W;
  localparam int unsigned RAM_BITS = 64;
  localparam int unsigned RAMS = (LINE_BITS + RAM_BITS - 1) / RAM_BITS;

  localparam logic [PHASE_W-1:0] PH_LAST = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PH_READ = PH_LAST - 1'b1;

  if (COMMIT_PHASE == PH_READ) begin : g_bad_phase
    $error("lps_align_xbar: commit and read share phase %0d", PH_READ);
  end
  if (COMMIT_PHASE == '0) begin : g_bad_commit_phase
    $error("lps_align_xbar: the line access is set up in the phase before it");
  end
  if (ROW_W < RTT_W) begin : g_bad_rows
    $error("lps_align_xbar: line too short for the largest R");
  end

  // ===========================================================================
  // Line access
  // ===========================================================================

  // write m(s-1), read m(s-1-R)
  logic                 ce;
  logic                 we;
  logic [    ROW_W-1:0] addr;
  logic                 write_next;
  logic                 read_next;
  logic [    ROW_W-1:0] commit_row;
  logic [LINE_BITS-1:0] wdata;
  logic [LINE_BITS-1:0] rdata;

  // The RAM controls are registered one cycle ahead, so that the enable and
  // address pins of every line RAM are driven straight from flops. Neither
  // access phase is phase 0, so the slot number is the same in the cycle
  // before.
  assign write_next = (phase + 1'b1 == COMMIT_PHASE);
  assign read_next  = (phase + 1'b1 == PH_READ);
  assign commit_row = slot - 1'b1;

  // R is copied here, to keep the R register of lps_align off the address
  // logic of every line. It changes only at the end of phase 7 and is read in
  // phase 5.
  logic [RTT_W-1:0] rtt_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce       <= 1'b0;
      we       <= 1'b0;
      addr     <= '0;
      rtt_line <= RTT_W'(CFG.max_rtt);
    end else begin
      ce       <= write_next || read_next;
      we       <= write_next;
      addr     <= write_next ? commit_row : commit_row - ROW_W'(rtt_line);
      rtt_line <= rtt_max;
    end
  end

  always_comb begin
    for (int o = 0; o < P; o++) begin
      wdata[o*XBAR_W+:XBAR_W] = commit_xbar[o].valid ? commit_xbar[o] : '0;
    end
  end

  for (genvar g = 0; g < RAMS; g++) begin : g_ram
    localparam int unsigned LSB = g * RAM_BITS;
    localparam int unsigned WIDTH = (LINE_BITS - LSB < RAM_BITS) ? LINE_BITS - LSB : RAM_BITS;

    lps_ram_1rw #(
        .DEPTH (CFG.xbar_rows),
        .data_t(logic [WIDTH-1:0])
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata[LSB+:WIDTH]),
        .rdata(rdata[LSB+:WIDTH])
    );
  end

  // ===========================================================================
  // Configuration register
  // ===========================================================================

  // Read data sits on the RAM output through phase 7. Engine B writes in
  // phase 7, which only disturbs the output after this edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_cfg <= '0;
    end else if (phase == PH_LAST) begin
      xbar_cfg <= row_valid ? rdata : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [P-1:0][P-1:0] routed;

  always_comb begin
    for (int i = 0; i < P; i++) begin
      for (int o = 0; o < P; o++) begin
        routed[i][o] = xbar_cfg[o].valid && (xbar_cfg[o].in_port == PORT_W'(i));
      end
    end
  end

  for (genvar i = 0; i < P; i++) begin : g_assert_input
    a_one_to_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(routed[i]));
  end

  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) we == (phase == COMMIT_PHASE));

  a_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    ce == (phase == COMMIT_PHASE || phase == PH_READ));

  a_change_at_slot_edge :
  assert property (@(posedge clk) disable iff (!rst_n) phase != PH_RX_SAMPLE |-> $stable(xbar_cfg));
`endif

endmodule
