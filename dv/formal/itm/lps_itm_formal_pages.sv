// =============================================================================
// lps_itm_formal_pages.sv : page ownership harness of lps_itm_qm_pages
// =============================================================================

module lps_itm_formal_pages
  import lps_itm_pkg::*;
#(
    parameter int unsigned GRANTS = 2,
    parameter int unsigned PAGES = 4,
    localparam lps_itm_cfg_t CFG = '{
        outputs: 2,
        classes: 2,
        grants: GRANTS,
        axi_data_w: 512,
        pages: PAGES,
        head_cells: 4,
        wbuf_cells: 2,
        record_depth: 4,
        delay_rows: 4,
        build_id: LPS_ITM_CFG_CIOQ2.build_id
    },
    localparam int unsigned G = CFG.grants,
    localparam int unsigned ROW_W = $clog2(PAGES)
) (
    input logic clk,
    input logic rst_n,

    input logic                        enable,
    input logic [ROW_W-1:0]            pages_code,
    input logic                        take,
    input logic                        chain,
    input logic [ROW_W-1:0]            chain_pick,
    input logic                        follow,
    input logic [ROW_W-1:0]            follow_pick,
    input logic [    G-1:0]            release_page,
    input logic [    G-1:0][ROW_W-1:0] release_pick
);

  localparam int unsigned COUNT_W = $clog2(PAGES + 1);

  typedef enum logic [2:0] {
    OWN_NONE     = 3'd0,
    OWN_FREE     = 3'd1,
    OWN_PREFETCH = 3'd2,
    OWN_RETURN   = 3'd3,
    OWN_HELD     = 3'd4
  } owner_e;

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end
`endif

  // ===========================================================================
  // Slot timer and page setting
  // ===========================================================================

  logic [        2:0] phase;
  logic [  ROW_W-1:0] pages_q;
  logic [PAGES_W-1:0] dram_pages;

  // The page count is taken once in reset and held, as the settings are while
  // the unit is enabled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pages_q <= pages_code;
  end

  assign dram_pages = PAGES_W'(pages_q) + 1'b1;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                          ready;
  logic                          building;
  logic                          build_done;
  logic                          page_valid;
  logic [PAGE_W-1:0]             page_next;
  logic                          page_take;
  logic                          chain_valid;
  logic [PAGE_W-1:0]             chain_page;
  logic                          follow_valid;
  logic [PAGE_W-1:0]             follow_page;
  logic                          follow_done;
  logic [PAGE_W-1:0]             follow_next;
  logic [     G-1:0]             return_valid;
  logic [     G-1:0][PAGE_W-1:0] return_page;

  lps_itm_qm_pages #(
      .CFG(CFG)
  ) u_pages (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .dram_pages  (dram_pages),
      .ready       (ready),
      .building    (building),
      .build_done  (build_done),
      .page_valid  (page_valid),
      .page_next   (page_next),
      .page_take   (page_take),
      .chain_valid (chain_valid),
      .chain_page  (chain_page),
      .chain_next  (page_next),
      .follow_valid(follow_valid),
      .follow_page (follow_page),
      .follow_done (follow_done),
      .follow_next (follow_next),
      .return_valid(return_valid),
      .return_page (return_page)
  );

  logic unused_outputs;
  assign unused_outputs = ^{building, follow_next};

  // ===========================================================================
  // Abstract VOQs
  // ===========================================================================

  owner_e [PAGES-1:0] owner;

  logic               follow_busy;
  logic   [ROW_W-1:0] follow_row;
  logic               follow_returned;
  logic   [    G-1:0] release_ok;

  // The VOQs hold every page between take and return. A chain names the tail
  // page, a follow the fetch page and a release the page of a departed cell,
  // so each names a held page, and a page under a chain or follow is not
  // returned in the same cycle.
  assign page_take = ready && take && page_valid;
  assign chain_valid = page_take && chain && owner[chain_pick] == OWN_HELD;
  assign chain_page = PAGE_W'(chain_pick);

  assign follow_valid = follow_busy;
  assign follow_page = PAGE_W'(follow_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_busy <= 1'b0;
      follow_row  <= '0;
    end else if (!follow_busy && ready && follow && owner[follow_pick] == OWN_HELD &&
                 !follow_returned) begin
      follow_busy <= 1'b1;
      follow_row  <= follow_pick;
    end else if (follow_done) begin
      follow_busy <= 1'b0;
    end
  end

  // releases arrive in phase 0, at most one per grant

  always_comb begin
    release_ok = '0;
    for (int g = 0; g < G; g++) begin
      release_ok[g] = ready && phase == '0 && release_page[g] &&
                      owner[release_pick[g]] == OWN_HELD &&
                      !(chain_valid && chain_pick == release_pick[g]) &&
                      !(follow_busy && follow_row == release_pick[g]);
      for (int h = 0; h < g; h++) begin
        if (release_ok[h] && release_pick[h] == release_pick[g]) release_ok[g] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < G; g++) return_page[g] = PAGE_W'(release_pick[g]);
  end

  assign return_valid = release_ok;

  always_comb begin
    follow_returned = 1'b0;
    for (int g = 0; g < G; g++) begin
      if (release_ok[g] && release_pick[g] == follow_pick) follow_returned = 1'b1;
    end
  end

  // ===========================================================================
  // Page owners
  // ===========================================================================

  logic              op_pop;
  logic              op_push;
  logic [PAGE_W-1:0] pop_page;
  logic [PAGE_W-1:0] push_page;

  assign op_pop    = u_pages.op_pop;
  assign op_push   = u_pages.op_push;
  assign pop_page  = u_pages.list_head;
  assign push_page = u_pages.returns[u_pages.return_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner <= '{default: OWN_NONE};
    end else begin
      if (build_done) begin
        for (int p = 0; p < PAGES; p++) begin
          if (PAGES_W'(p) < dram_pages) owner[p] <= OWN_FREE;
        end
      end
      if (op_pop) owner[pop_page[ROW_W-1:0]] <= OWN_PREFETCH;
      if (page_take) owner[page_next[ROW_W-1:0]] <= OWN_HELD;
      for (int g = 0; g < G; g++) begin
        if (return_valid[g]) owner[return_page[g][ROW_W-1:0]] <= OWN_RETURN;
      end
      if (op_push) owner[push_page[ROW_W-1:0]] <= OWN_FREE;
    end
  end

  logic [COUNT_W-1:0] free_owned;
  logic [COUNT_W-1:0] prefetch_owned;
  logic [COUNT_W-1:0] return_owned;
  logic [COUNT_W-1:0] held_owned;
  logic [COUNT_W-1:0] none_owned;
  logic               range_ok;

  always_comb begin
    range_ok = 1'b1;
    for (int p = 0; p < PAGES; p++) begin
      if ((owner[p] == OWN_NONE) != (!ready || PAGES_W'(p) >= dram_pages)) range_ok = 1'b0;
    end
  end

  always_comb begin
    free_owned     = '0;
    prefetch_owned = '0;
    return_owned   = '0;
    held_owned     = '0;
    none_owned     = '0;
    for (int p = 0; p < PAGES; p++) begin
      free_owned     = free_owned + COUNT_W'(owner[p] == OWN_FREE);
      prefetch_owned = prefetch_owned + COUNT_W'(owner[p] == OWN_PREFETCH);
      return_owned   = return_owned + COUNT_W'(owner[p] == OWN_RETURN);
      held_owned     = held_owned + COUNT_W'(owner[p] == OWN_HELD);
      none_owned     = none_owned + COUNT_W'(owner[p] == OWN_NONE);
    end
  end

  // ===========================================================================
  // Free list, prefetch and return queue contents
  // ===========================================================================

  // The list is walked from its head through the link RAM. In the cycle after
  // a pop the head register is stale and the new head is the link read data.
  logic [ PAGES-1:0][PAGE_W-1:0] link_word;
  logic [PAGE_W-1:0]             node;
  logic [ PAGES-1:0]             list_seen;
  logic                          list_ok;

  // The RAM words are copied at fixed addresses first, because a walk through
  // the RAM array itself forms a false loop in the SMT model.
  always_comb begin
    for (int p = 0; p < PAGES; p++) link_word[p] = u_pages.u_link.g_bank[0].u_ram.mem[p];
  end

  always_comb begin
    node      = u_pages.pop_wait ? u_pages.link_rdata : u_pages.list_head;
    list_seen = '0;
    list_ok   = 1'b1;
    for (int i = 0; i < PAGES; i++) begin
      if (COUNT_W'(i) < COUNT_W'(u_pages.list_count)) begin
        if (PAGES_W'(node) >= dram_pages || owner[node[ROW_W-1:0]] != OWN_FREE ||
            list_seen[node[ROW_W-1:0]]) begin
          list_ok = 1'b0;
        end
        list_seen[node[ROW_W-1:0]] = 1'b1;
        node = link_word[node[ROW_W-1:0]];
      end
    end
  end

  logic [ PAGES-1:0] prefetch_seen;
  logic [ PAGES-1:0] return_seen;
  logic              prefetch_ok;
  logic              return_ok;
  logic [PAGE_W-1:0] entry;

  always_comb begin
    prefetch_seen = '0;
    prefetch_ok   = 1'b1;
    return_seen   = '0;
    return_ok     = 1'b1;
    entry         = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < 3'(u_pages.prefetch_count)) begin
        entry = u_pages.prefetch[2'(u_pages.prefetch_rd+2'(i))];
        if (PAGES_W'(entry) >= dram_pages || owner[entry[ROW_W-1:0]] != OWN_PREFETCH ||
            prefetch_seen[entry[ROW_W-1:0]]) begin
          prefetch_ok = 1'b0;
        end
        prefetch_seen[entry[ROW_W-1:0]] = 1'b1;
      end
      if (3'(i) < 3'(u_pages.return_count)) begin
        entry = u_pages.returns[2'(u_pages.return_rd+2'(i))];
        if (PAGES_W'(entry) >= dram_pages || owner[entry[ROW_W-1:0]] != OWN_RETURN ||
            return_seen[entry[ROW_W-1:0]]) begin
          return_ok = 1'b0;
        end
        return_seen[entry[ROW_W-1:0]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic handout_ok;
  logic counts_ok;
  logic contents_ok;
  logic return_room_ok;

  assign handout_ok =
      (!op_pop || (PAGES_W'(pop_page) < dram_pages && owner[pop_page[ROW_W-1:0]] == OWN_FREE)) &&
      (!page_take ||
       (PAGES_W'(page_next) < dram_pages && owner[page_next[ROW_W-1:0]] == OWN_PREFETCH)) &&
      (!op_push || (PAGES_W'(push_page) < dram_pages && owner[push_page[ROW_W-1:0]] == OWN_RETURN));

  assign counts_ok = range_ok && (!ready ||
                     (PAGES_W'(u_pages.list_count) == PAGES_W'(free_owned) &&
                      3'(u_pages.prefetch_count) == 3'(prefetch_owned) &&
                      3'(u_pages.return_count) == 3'(return_owned) &&
                      PAGES_W'(free_owned) + PAGES_W'(prefetch_owned) +
                      PAGES_W'(return_owned) + PAGES_W'(held_owned) == dram_pages &&
                      PAGES_W'(none_owned) == PAGES_W'(PAGES) - dram_pages));

  assign contents_ok = !ready || (list_ok && prefetch_ok && return_ok);

  assign return_room_ok = 32'(u_pages.return_count) + 32'($countones(return_valid)) <= 4;

  always_comb begin
    if (rst_n) begin
      a_page_handout : assert (handout_ok);
      a_page_counts : assert (counts_ok);
      a_page_contents : assert (contents_ok);
      a_return_room : assert (return_room_ok);
    end
  end

  // Induction helpers. Before the build every page is unowned and the queues
  // are empty, and the queue pointers agree with their counts.
  logic helper_ok;
  logic build_ok;

  always_comb begin
    build_ok = PAGES_W'(u_pages.build_index) < dram_pages || u_pages.state != 2'd1;
    for (int p = 0; p < PAGES; p++) begin
      if (u_pages.state == 2'd1 && PAGES_W'(p) < u_pages.build_index &&
          link_word[p] != PAGE_W'(p + 1)) begin
        build_ok = 1'b0;
      end
    end
    if (u_pages.state == 2'd0 && u_pages.build_index != '0) build_ok = 1'b0;
  end

  assign helper_ok =
      (ready || (none_owned == COUNT_W'(PAGES) && u_pages.prefetch_count == '0 &&
                 u_pages.return_count == '0 && !follow_busy && !u_pages.pop_wait &&
                 u_pages.list_count == '0)) &&
      u_pages.state != 2'd3 && build_ok &&
      2'(u_pages.return_wr - u_pages.return_rd) == 2'(u_pages.return_count) &&
      u_pages.return_count <= 3'd4 &&
      2'(u_pages.prefetch_wr - u_pages.prefetch_rd) == 2'(u_pages.prefetch_count) &&
      (!follow_busy || owner[follow_row] == OWN_HELD) &&
      (!u_pages.follow_done || follow_busy);

  always_comb begin
    if (rst_n) a_induction_helper : assert (helper_ok);
  end

  // ===========================================================================
  // Concurrent form
  // ===========================================================================

`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  p_pop_free :
  assert property (op_pop |-> owner[pop_page[ROW_W-1:0]] == OWN_FREE);

  p_take_prefetched :
  assert property (page_take |-> owner[page_next[ROW_W-1:0]] == OWN_PREFETCH);

  p_push_returned :
  assert property (op_push |-> owner[push_page[ROW_W-1:0]] == OWN_RETURN);

  p_pop_leaves_list :
  assert property (op_pop |=> owner[$past(
      pop_page[ROW_W-1:0]
  )] == OWN_PREFETCH && u_pages.list_count == $past(
      u_pages.list_count
  ) - 1'b1);

  p_counts :
  assert property (ready |-> counts_ok);

  p_contents :
  assert property (ready |-> list_ok && prefetch_ok && return_ok);

  p_return_room :
  assert property (return_valid != '0 |-> return_room_ok);
`endif

endmodule
