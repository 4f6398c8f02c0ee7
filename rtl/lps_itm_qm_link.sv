// =============================================================================
// lps_itm_qm_link.sv : page link RAM banks
// =============================================================================

module lps_itm_qm_link
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              ce,
    input  logic              we,
    input  logic [PAGE_W-1:0] addr,
    input  logic [PAGE_W-1:0] wdata,
    output logic [PAGE_W-1:0] rdata
);

  // ===========================================================================
  // Bank layout
  // ===========================================================================

  localparam int unsigned BANK_DEPTH = CFG.pages > 2048 ? 2048 : CFG.pages;
  localparam int unsigned BANKS = CFG.pages / BANK_DEPTH;
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

  if (BANKS * BANK_DEPTH != CFG.pages || ROW_W + (BANKS > 1 ? BANK_W : 0) > PAGE_W)
  begin : g_bad_pages
    $error("lps_itm_qm_link: pages must be a power of two up to 2^PAGE_W");
  end

  logic [BANK_W-1:0]             bank_sel;
  logic [BANK_W-1:0]             bank_read;
  logic [ BANKS-1:0]             bank_ce;
  logic [ BANKS-1:0][PAGE_W-1:0] bank_rdata;
  logic [ ROW_W-1:0]             row;

  assign row = addr[ROW_W-1:0];

  if (BANKS > 1) begin : g_banked
    assign bank_sel = addr[ROW_W+:BANK_W];

    if (ROW_W + BANK_W < PAGE_W) begin : g_high
      logic unused_addr;
      assign unused_addr = ^addr[PAGE_W-1:ROW_W+BANK_W];
    end
  end else begin : g_single
    logic unused_addr;
    assign bank_sel    = '0;
    assign unused_addr = ^addr[PAGE_W-1:ROW_W];
  end

  assign bank_ce = ce ? BANKS'(1) << bank_sel : '0;

  // bank of the last read, to steer its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read <= '0;
    end else if (ce) begin
      bank_read <= bank_sel;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    lps_ram_1rw #(
        .DEPTH (BANK_DEPTH),
        .data_t(logic [PAGE_W-1:0])
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (bank_ce[b]),
        .we   (we),
        .addr (row),
        .wdata(wdata),
        .rdata(bank_rdata[b])
    );
  end

  assign rdata = bank_rdata[bank_read];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_addr_in_range :
  assert property (ce |-> 32'(addr) < CFG.pages);
`endif

endmodule
