// =============================================================================
// lps_formal_tb.sv : random stimulus for the formal harness
// =============================================================================

module lps_formal_tb
  import lps_pkg::*;
#(
    parameter int unsigned SLOTS   = 20000,
    parameter int unsigned ENGINES = 1
);

  localparam int unsigned P = LPS_CFG_FORMAL.ports;
  localparam int unsigned C = LPS_CFG_FORMAL.classes;
  localparam int unsigned E = ENGINES;
  localparam int unsigned IMAGE_W = 2;
  localparam int unsigned CLK_HALF = 1000;
  localparam int unsigned RESET_CYCLES = 3;

  // XOFF masks with one engine, credit masks with two
  localparam int unsigned MASK_MODE = (ENGINES == 1) ? 1 : 2;

  logic                                            clk;
  logic                                            rst_n;
  logic [P-1:0][P-1:0][        C-1:0]              arrival;
  logic [P-1:0][P-1:0][        C-1:0]              snapshot;
  logic [P-1:0][P-1:0][        C-1:0][IMAGE_W-1:0] snapshot_count;
  logic [P-1:0][C-1:0]                             class_ok_next;
  logic [E-1:0][P-1:0][        C-1:0]              credit_extra;
  logic [P-1:0][  3:1][QUANTUM_W-1:0]              quantum;

  lps_formal_harness #(
      .ENGINES  (ENGINES),
      .IMAGE_W  (IMAGE_W),
      .MASK_MODE(MASK_MODE)
  ) u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .arrival       (arrival),
      .snapshot      (snapshot),
      .snapshot_count(snapshot_count),
      .class_ok_next (class_ok_next),
      .credit_extra  (credit_extra),
      .quantum       (quantum)
  );

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Rates in 1/1024 per cycle and VOQ. Each seed walks through a few traffic
  // regimes so that long premise runs and class-0 contention both occur.
  string       seed_name;
  int unsigned seed;
  int unsigned arrival_rate  [C];
  int unsigned snapshot_rate;
  int unsigned mask_rate;
  int unsigned regime;

  // FNV-1a of the seed name
  function automatic int unsigned name_hash(string name);
    int unsigned hash = 32'h811C_9DC5;
    for (int k = 0; k < name.len(); k++) hash = (hash ^ int'(name[k])) * 32'h0100_0193;
    return hash;
  endfunction

  function automatic logic chance(int unsigned rate);
    return ($urandom % 1024) < rate;
  endfunction

  task automatic pick_regime();
    regime          = $urandom % 4;
    arrival_rate[0] = (regime == 0) ? 0 : (regime == 1) ? 4 : 24;
    for (int c = 1; c < C; c++) arrival_rate[c] = (regime == 3) ? 8 : 40;
    snapshot_rate = (regime == 2) ? 30 : 3;
    mask_rate     = (regime == 3) ? 200 : 40;
  endtask

  task automatic drive();
    for (int i = 0; i < P; i++) begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) begin
          arrival[i][o][c]        = chance(arrival_rate[c]);
          snapshot[i][o][c]       = chance(snapshot_rate);
          snapshot_count[i][o][c] = IMAGE_W'($urandom);
        end
      end
    end
    for (int o = 0; o < P; o++) begin
      for (int c = 0; c < C; c++) begin
        if (MASK_MODE == 1 || chance(1024 / SLOT_CYCLES)) class_ok_next[o][c] = !chance(mask_rate);
      end
    end
    for (int e = 0; e < E; e++) begin
      for (int o = 0; o < P; o++) begin
        for (int c = 0; c < C; c++) credit_extra[e][o][c] = chance(512);
      end
    end
    for (int p = 0; p < P; p++) begin
      for (int c = 1; c <= 3; c++) quantum[p][c] = chance(8) ? QUANTUM_W'($urandom) : quantum[p][c];
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  longint unsigned commits;
  int unsigned     longest_wait;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) commits += $countones(u_harness.committed);
      for (int t = 0; t < P * P * C; t++) begin
        if (int'(u_harness.waited[t]) > longest_wait) longest_wait = int'(u_harness.waited[t]);
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "formal-granite";
    seed = name_hash(seed_name);
    void'($urandom(seed));
    commits       = 0;
    longest_wait  = 0;
    quantum       = '0;
    class_ok_next = '1;
    pick_regime();
    drive();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int s = 0; s < SLOTS; s++) begin
      if (s % 500 == 0) pick_regime();
      for (int cycle = 0; cycle < SLOT_CYCLES; cycle++) begin
        @(negedge clk);
        drive();
      end
    end

    $display("PASS formal_tb %s: %0d slots, %0d engines, %0d commits, longest wait %0d matchings",
             seed_name, SLOTS, E, commits, longest_wait);
    $finish;
  end

endmodule
