// =============================================================================
// lps_itm_formal_tb.sv : random stimulus for the ITM proof harnesses
// =============================================================================

module lps_itm_formal_tb
  import lps_itm_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned CLK_HALF = 1000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned PAGES = 8;
  localparam int unsigned ROW_W = $clog2(PAGES);
  localparam int unsigned G = 2;
  localparam int unsigned IDX_W = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // ===========================================================================
  // Harnesses
  // ===========================================================================

  logic                        pages_enable;
  logic [ROW_W-1:0]            pages_code;
  logic                        pages_take;
  logic                        pages_chain;
  logic [ROW_W-1:0]            pages_chain_pick;
  logic                        pages_follow;
  logic [ROW_W-1:0]            pages_follow_pick;
  logic [    G-1:0]            pages_release;
  logic [    G-1:0][ROW_W-1:0] pages_release_pick;

  lps_itm_formal_pages #(
      .GRANTS(G),
      .PAGES (PAGES)
  ) u_pages (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (pages_enable),
      .pages_code  (pages_code),
      .take        (pages_take),
      .chain       (pages_chain),
      .chain_pick  (pages_chain_pick),
      .follow      (pages_follow),
      .follow_pick (pages_follow_pick),
      .release_page(pages_release),
      .release_pick(pages_release_pick)
  );

  logic             order_close;
  logic [IDX_W-1:0] order_close_pick;
  logic             order_desc_ready;
  logic             order_fetch;
  logic [IDX_W-1:0] order_fetch_pick;
  logic             order_release;
  logic             order_watch;
  logic [IDX_W-1:0] order_watch_pick;

  // Every VOQ can keep a partly filled page, and admission reserves a whole
  // free page, so the order harness needs more pages than VOQs to keep going.
  lps_itm_formal_order #(
      .PAGES(PAGES)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .close       (order_close),
      .close_pick  (order_close_pick),
      .desc_ready  (order_desc_ready),
      .fetch       (order_fetch),
      .fetch_pick  (order_fetch_pick),
      .release_head(order_release),
      .watch       (order_watch),
      .watch_pick  (order_watch_pick)
  );

  logic [G-1:0]            depart_grant;
  logic [G-1:0][IDX_W-1:0] depart_grant_pick;
  logic [  1:0]            depart_announce;
  logic [  1:0][IDX_W-1:0] depart_announce_pick;
  logic                    depart_loc_ready;
  logic                    depart_read_ready;
  logic                    depart_land;
  logic                    depart_land_err;

  lps_itm_formal_depart #(
      .GRANTS(G)
  ) u_depart (
      .clk          (clk),
      .rst_n        (rst_n),
      .grant        (depart_grant),
      .grant_pick   (depart_grant_pick),
      .announce_cell(depart_announce),
      .announce_pick(depart_announce_pick),
      .loc_ready    (depart_loc_ready),
      .read_ready   (depart_read_ready),
      .land         (depart_land),
      .land_err     (depart_land_err)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Rates in 1/16 per cycle. The regime changes every 4096 cycles, from light
  // traffic that drains every queue to heavy traffic that fills them.
  string       seed_name;
  int unsigned seed;
  int unsigned busy;

  function automatic logic chance(input int unsigned rate);
    return ($urandom % 16) < rate;
  endfunction

  task automatic draw(input int unsigned cycle);
    busy = (cycle / 4096) % 2 == 0 ? 4 : 14;
    pages_enable         <= 1'b1;
    pages_take           <= chance(busy / 2);
    pages_chain          <= chance(12);
    pages_chain_pick     <= ROW_W'($urandom);
    pages_follow         <= chance(4);
    pages_follow_pick    <= ROW_W'($urandom);
    pages_release        <= {chance(busy), chance(busy)};
    pages_release_pick   <= {ROW_W'($urandom), ROW_W'($urandom)};
    order_close          <= chance(busy);
    order_close_pick     <= IDX_W'($urandom);
    order_desc_ready     <= chance(12);
    order_fetch          <= chance(busy);
    order_fetch_pick     <= IDX_W'($urandom);
    order_release        <= chance(14);
    order_watch          <= chance(2);
    depart_grant         <= {chance(busy), chance(busy)};
    depart_grant_pick    <= {IDX_W'($urandom), IDX_W'($urandom)};
    depart_announce      <= {chance(busy), chance(busy)};
    depart_announce_pick <= {IDX_W'($urandom), IDX_W'($urandom)};
    depart_loc_ready     <= chance(14);
    depart_read_ready    <= chance(12);
    depart_land          <= chance(8);
    depart_land_err      <= chance(1);
  endtask

  int unsigned departures;
  int unsigned fetches;
  int unsigned pops;
  int unsigned pushes;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "itm-formal-default";
    seed = 0;
    foreach (seed_name[i]) seed = seed * 31 + int'(seed_name[i]);
    void'($urandom(seed));

    rst_n = 1'b0;
    pages_code = ROW_W'($urandom);
    order_watch_pick = IDX_W'($urandom);
    draw(0);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    departures = 0;
    fetches    = 0;
    pops       = 0;
    pushes     = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      draw(cycle);
      if (u_depart.landed_depart[0]) departures++;
      if (u_depart.landed_depart[1]) departures++;
      if (u_order.expect_rsp) fetches++;
      if (u_pages.op_pop) pops++;
      if (u_pages.op_push) pushes++;
    end

    if (departures == 0 || fetches == 0 || pushes == 0) begin
      $display(
          "FAIL itm_formal_tb %s: no traffic (%0d departures, %0d tracked fetches, %0d pushes)",
          seed_name, departures, fetches, pushes);
      $fatal(1);
    end
    $display("PASS itm_formal_tb %s: %0d departures, %0d tracked fetches, %0d pops, %0d pushes",
             seed_name, departures, fetches, pops, pushes);
    $finish;
  end

endmodule
