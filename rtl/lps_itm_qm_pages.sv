// =============================================================================
// lps_itm_qm_pages.sv : free page list, prefetch and link port
// =============================================================================

module lps_itm_qm_pages
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               enable,
    input  logic [PAGES_W-1:0] dram_pages,
    output logic               ready,
    output logic               building,
    output logic               build_done,

    output logic              page_valid,
    output logic [PAGE_W-1:0] page_next,
    input  logic              page_take,

    input logic              chain_valid,
    input logic [PAGE_W-1:0] chain_page,
    input logic [PAGE_W-1:0] chain_next,

    input  logic              follow_valid,
    input  logic [PAGE_W-1:0] follow_page,
    output logic              follow_done,
    output logic [PAGE_W-1:0] follow_next,

    input logic [G-1:0]             return_valid,
    input logic [G-1:0][PAGE_W-1:0] return_page
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned RETURN_DEPTH = 4;
  localparam int unsigned RETURN_W = $clog2(RETURN_DEPTH);

  typedef enum logic [1:0] {
    LIST_IDLE  = 2'd0,
    LIST_BUILD = 2'd1,
    LIST_READY = 2'd2
  } list_state_e;

  // ===========================================================================
  // Link port arbitration
  // ===========================================================================

  list_state_e                  state;
  logic        [   PAGES_W-1:0] build_index;
  logic                         build_last;
  logic        [    PAGE_W-1:0] list_head;
  logic        [   PAGES_W-1:0] list_count;
  logic                         pop_wait;

  logic        [    PAGE_W-1:0] prefetch       [PREFETCH_DEPTH];
  logic        [PREFETCH_W-1:0] prefetch_rd;
  logic        [PREFETCH_W-1:0] prefetch_wr;
  logic        [  PREFETCH_W:0] prefetch_count;

  logic        [    PAGE_W-1:0] returns        [  RETURN_DEPTH];
  logic        [  RETURN_W-1:0] return_rd;
  logic        [  RETURN_W-1:0] return_wr;
  logic        [    RETURN_W:0] return_count;
  logic        [    RETURN_W:0] return_in;
  logic        [  RETURN_W-1:0] return_slot    [             G];

  logic                         chain_q;
  logic        [    PAGE_W-1:0] chain_page_q;
  logic        [    PAGE_W-1:0] chain_next_q;

  logic                         op_build;
  logic                         op_chain;
  logic                         op_follow;
  logic                         op_push;
  logic                         op_pop;
  logic                         link_ce;
  logic                         link_we;
  logic        [    PAGE_W-1:0] link_addr;
  logic        [    PAGE_W-1:0] link_wdata;
  logic        [    PAGE_W-1:0] link_rdata;

  assign build_last = build_index == dram_pages - 1'b1;

  // A chain is written a cycle after its page is taken, to keep the close
  // placement off the port. Its old tail page cannot be returned or followed
  // before then, because the fetch pointer has not left it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q      <= 1'b0;
      chain_page_q <= '0;
      chain_next_q <= '0;
    end else begin
      chain_q <= chain_valid;
      if (chain_valid) begin
        chain_page_q <= chain_page;
        chain_next_q <= chain_next;
      end
    end
  end

  // A pop leaves the list head stale for one cycle, until the link read returns.
  // Pushes and pops wait that cycle out.
  assign op_build = state == LIST_BUILD;
  assign op_chain = !op_build && chain_q;
  assign op_follow = !op_build && !chain_q && follow_valid && !follow_done;
  assign op_push = state == LIST_READY && !chain_q && !op_follow && !pop_wait && return_count != '0;
  assign op_pop = state == LIST_READY && !chain_q && !op_follow && !pop_wait &&
                  return_count == '0 && list_count != '0 &&
                  prefetch_count < (PREFETCH_W + 1)'(PREFETCH_DEPTH);

  assign link_ce = op_build || op_chain || op_follow || op_push || op_pop;
  assign link_we = op_build || op_chain || op_push;

  always_comb begin
    link_addr  = list_head;
    link_wdata = list_head;
    if (op_build) begin
      link_addr  = PAGE_W'(build_index);
      link_wdata = PAGE_W'(build_index + 1'b1);
    end else if (op_chain) begin
      link_addr  = chain_page_q;
      link_wdata = chain_next_q;
    end else if (op_follow) begin
      link_addr = follow_page;
    end else if (op_push) begin
      link_addr = returns[return_rd];
    end
  end

  lps_itm_qm_link #(
      .CFG(CFG)
  ) u_link (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (link_ce),
      .we   (link_we),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  assign follow_next = link_rdata;

  // ===========================================================================
  // Build and free list
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= LIST_IDLE;
      build_index <= '0;
      list_head   <= '0;
      list_count  <= '0;
      pop_wait    <= 1'b0;
      follow_done <= 1'b0;
    end else begin
      pop_wait    <= op_pop;
      follow_done <= op_follow;

      unique case (state)
        LIST_IDLE: begin
          if (enable) state <= LIST_BUILD;
        end
        LIST_BUILD: begin
          build_index <= build_index + 1'b1;
          if (build_last) begin
            state      <= LIST_READY;
            list_head  <= '0;
            list_count <= dram_pages;
          end
        end
        default: begin
          if (op_push) begin
            list_head  <= returns[return_rd];
            list_count <= list_count + 1'b1;
          end else if (op_pop) begin
            list_count <= list_count - 1'b1;
          end else if (pop_wait) begin
            list_head <= link_rdata;
          end
        end
      endcase
    end
  end

  assign ready      = state == LIST_READY;
  assign building   = state == LIST_BUILD;
  assign build_done = op_build && build_last;

  // ===========================================================================
  // Returned pages
  // ===========================================================================

  always_comb begin
    return_in = '0;
    for (int g = 0; g < G; g++) return_in = return_in + (RETURN_W + 1)'(return_valid[g]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_rd    <= '0;
      return_wr    <= '0;
      return_count <= '0;
    end else begin
      return_wr    <= return_wr + RETURN_W'(return_in);
      return_rd    <= return_rd + RETURN_W'(op_push);
      return_count <= return_count + return_in - (RETURN_W + 1)'(op_push);
    end
  end

  // CIOQ2 can return two pages in one cycle
  always_comb begin
    return_slot[0] = return_wr;
    for (int g = 1; g < G; g++) begin
      return_slot[g] = return_slot[g-1] + RETURN_W'(return_valid[g-1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < G; g++) begin
      if (return_valid[g]) returns[return_slot[g]] <= return_page[g];
    end
  end

  // ===========================================================================
  // Prefetched pages
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_rd    <= '0;
      prefetch_wr    <= '0;
      prefetch_count <= '0;
    end else begin
      prefetch_wr    <= prefetch_wr + PREFETCH_W'(op_pop);
      prefetch_rd    <= prefetch_rd + PREFETCH_W'(page_take);
      prefetch_count <= prefetch_count + (PREFETCH_W + 1)'(op_pop) -
                        (PREFETCH_W + 1)'(page_take);
    end
  end

  always_ff @(posedge clk) begin
    if (op_pop) prefetch[prefetch_wr] <= list_head;
  end

  assign page_valid = prefetch_count != '0;
  assign page_next  = prefetch[prefetch_rd];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_take_needs_page :
  assert property (page_take |-> page_valid);

  a_pop_from_list :
  assert property (op_pop |-> list_count != '0);

  a_prefetch_bound :
  assert property (prefetch_count <= (PREFETCH_W + 1)'(PREFETCH_DEPTH));

  a_return_no_overflow :
  assert property (return_count + return_in <= (RETURN_W + 1)'(RETURN_DEPTH));

  a_return_only_ready :
  assert property (return_valid != '0 |-> ready);

  a_chain_only_ready :
  assert property (chain_valid |-> ready);

  a_follow_only_ready :
  assert property (follow_valid |-> ready);

  a_free_bound :
  assert property (ready |-> 32'(list_count) + 32'(prefetch_count) + 32'(return_count) <=
                   32'(dram_pages));

  a_build_pages :
  assert property (building |-> dram_pages != '0 && 32'(dram_pages) <= CFG.pages);
`endif

endmodule
