// =============================================================================
// lps_itm_fetch_cache_model.sv : small head cache model for the proofs
// =============================================================================

// Takes the place of lps_itm_fetch_cache, whose banks hold a multiple of 64
// entries. The proof build keeps no cell data, because the departure order is
// carried by the entry tags. The Verilator build stores every landed cell.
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

`ifdef FORMAL
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, write_valid, write_entry, write_data, read_valid,
                           read_entry};
  assign read_data = '0;
`else
  logic [CELL_W-1:0] cells[CFG.head_cells];

  logic unused_reset;
  assign unused_reset = rst_n;

  always_ff @(posedge clk) begin
    if (write_valid) cells[write_entry] <= write_data;
    if (read_valid) read_data <= cells[read_entry];
  end
`endif

endmodule
