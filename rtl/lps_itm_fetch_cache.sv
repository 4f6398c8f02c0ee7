// =============================================================================
// lps_itm_fetch_cache.sv : head cache cell RAM with a write hold
// =============================================================================

module lps_itm_fetch_cache
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG     = LPS_ITM_CFG_IQ,
    localparam int unsigned  ENTRY_W = $clog2(CFG.head_cells)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               write_valid,
    input  logic [ENTRY_W-1:0] write_entry,
    input  logic [ CELL_W-1:0] write_data,
    input  logic               read_valid,
    input  logic [ENTRY_W-1:0] read_entry,
    output logic [ CELL_W-1:0] read_data
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned ROWS = 64;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BANKS = CFG.head_cells / ROWS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned SLICE_W = 256;
  localparam int unsigned SLICES = CELL_W / SLICE_W;

  if (BANKS * ROWS != CFG.head_cells) begin : g_bad_entries
    $error("lps_itm_fetch_cache: head cache entries must be a multiple of 64");
  end

  function automatic logic [BANK_W-1:0] bank_of(input logic [ENTRY_W-1:0] entry);
    return (BANKS > 1) ? BANK_W'(entry >> ROW_W) : '0;
  endfunction

  // ===========================================================================
  // Bank access
  // ===========================================================================

  // A read from lps_itm_tx must be answered in the next cycle and takes its
  // bank first. A landed cell that finds its bank busy waits in the hold
  // register. One hold register is enough while cells land at least two
  // cycles apart and reads come in two consecutive cycles of a slot.
  logic                           hold_valid;
  logic [ENTRY_W-1:0]             hold_entry;
  logic [ CELL_W-1:0]             hold_data;

  logic [  BANKS-1:0]             bank_read;
  logic [  BANKS-1:0]             bank_hold;
  logic [  BANKS-1:0]             bank_write;
  logic                           hold_drain;
  logic                           write_held;
  logic [ BANK_W-1:0]             read_bank_q;
  logic [  BANKS-1:0][CELL_W-1:0] bank_rdata;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b] = read_valid && bank_of(read_entry) == BANK_W'(b);
      bank_hold[b] = hold_valid && bank_of(hold_entry) == BANK_W'(b) && !bank_read[b];
      bank_write[b] = write_valid && bank_of(write_entry) == BANK_W'(b) && !bank_read[b] &&
          !(hold_valid && bank_of(hold_entry) == BANK_W'(b));
    end
  end

  assign hold_drain = bank_hold != '0;
  assign write_held = write_valid && bank_write == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid  <= 1'b0;
      hold_entry  <= '0;
      read_bank_q <= '0;
    end else begin
      hold_valid <= (hold_valid && !hold_drain) || write_held;
      if (write_held) hold_entry <= write_entry;
      if (read_valid) read_bank_q <= bank_of(read_entry);
    end
  end

  always_ff @(posedge clk) begin
    if (write_held) hold_data <= write_data;
  end

  // ===========================================================================
  // RAM banks
  // ===========================================================================

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [ ROW_W-1:0] row;
    logic [CELL_W-1:0] wdata;

    assign row   = bank_read[b] ? read_entry[ROW_W-1:0] :
                   bank_hold[b] ? hold_entry[ROW_W-1:0] : write_entry[ROW_W-1:0];
    assign wdata = bank_hold[b] ? hold_data : write_data;

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      lps_ram_1rw #(
          .DEPTH (ROWS),
          .data_t(logic [SLICE_W-1:0])
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (bank_read[b] || bank_hold[b] || bank_write[b]),
          .we   (bank_hold[b] || bank_write[b]),
          .addr (row),
          .wdata(wdata[s*SLICE_W+:SLICE_W]),
          .rdata(bank_rdata[b][s*SLICE_W+:SLICE_W])
      );
    end
  end

  assign read_data = bank_rdata[read_bank_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_write_spacing :
  assert property (write_valid |=> !write_valid);

  a_hold_no_overflow :
  assert property (!(hold_valid && !hold_drain && write_held));

  a_read_not_held :
  assert property (read_valid |-> !(hold_valid && hold_entry == read_entry));

  a_read_not_landing :
  assert property (read_valid |-> !(write_valid && write_entry == read_entry));
`endif

endmodule
