// =============================================================================
// lps_itm_dram_read.sv : AXI4 read bursts and cell assembly
// =============================================================================

module lps_itm_dram_read
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG     = LPS_ITM_CFG_IQ,
    parameter type          axi_r_t = lps_itm_axi_r512_t
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [AXI_ADDR_W-1:12] dram_base,

    input  logic             rd_valid,
    output logic             rd_ready,
    input  lps_itm_rd_req_t  rd_req,
    output lps_itm_rd_cell_t rd_cell,

    output lps_itm_axi_a_t m_axi_ar,
    output logic           m_axi_arvalid,
    input  logic           m_axi_arready,
    input  axi_r_t         m_axi_r,
    input  logic           m_axi_rvalid,
    output logic           m_axi_rready,

    output logic read_err
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned DATA_W = CFG.axi_data_w;
  localparam int unsigned BEATS = CELL_W / DATA_W;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);
  localparam int unsigned DEPTH = CFG.head_cells;
  localparam int unsigned ENTRY_W = $clog2(DEPTH);
  localparam int unsigned OCC_W = $clog2(DEPTH + 1);
  localparam int unsigned AR_DEPTH = 2;
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS - 1);

  if ($bits(m_axi_r.data) != DATA_W || BEATS < 2) begin : g_bad_width
    $error("lps_itm_dram_read: the R data width must match axi_data_w");
  end

  if (DEPTH != 1 << ENTRY_W) begin : g_bad_depth
    $error("lps_itm_dram_read: head_cells must be a power of two");
  end

  // ===========================================================================
  // Read addresses
  // ===========================================================================

  // Two address slots keep rd_ready free of arready at one read per cycle.
  lps_itm_axi_a_t                ar_slots    [AR_DEPTH];
  lps_itm_axi_a_t                ar;
  logic                          ar_rd;
  logic                          ar_wr;
  logic           [AR_DEPTH-1:0] ar_count;
  logic                          accept;
  logic                          ar_go;
  logic           [   OCC_W-1:0] outstanding;
  logic                          r_go;
  logic                          r_end;

  assign rd_ready = ar_count != AR_DEPTH'(AR_DEPTH) && outstanding != OCC_W'(DEPTH);
  assign accept   = rd_valid && rd_ready;
  assign ar_go    = m_axi_arvalid && m_axi_arready;

  always_comb begin
    ar       = '0;
    ar.id    = AXI_READ_ID;
    ar.addr  = {dram_base + (AXI_ADDR_W - 12)'(rd_req.loc.page), rd_req.loc.index, 8'h00};
    ar.len   = 8'(BEATS - 1);
    ar.size  = 3'($clog2(DATA_W / 8));
    ar.burst = AXI_BURST_INCR;
    ar.cache = 4'b0011;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_rd       <= 1'b0;
      ar_wr       <= 1'b0;
      ar_count    <= '0;
      outstanding <= '0;
    end else begin
      ar_wr       <= ar_wr ^ accept;
      ar_rd       <= ar_rd ^ ar_go;
      ar_count    <= ar_count + AR_DEPTH'(accept) - AR_DEPTH'(ar_go);
      outstanding <= outstanding + OCC_W'(accept) - OCC_W'(r_end);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) ar_slots[ar_wr] <= ar;
  end

  assign m_axi_arvalid = ar_count != '0;
  assign m_axi_ar      = ar_slots[ar_rd];

  // ===========================================================================
  // Tags in read order
  // ===========================================================================

  logic [  TAG_W-1:0] tags   [DEPTH];
  logic [ENTRY_W-1:0] tag_rd;
  logic [ENTRY_W-1:0] tag_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_rd <= '0;
      tag_wr <= '0;
    end else begin
      tag_wr <= tag_wr + ENTRY_W'(accept);
      tag_rd <= tag_rd + ENTRY_W'(r_end);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) tags[tag_wr] <= rd_req.tag;
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [BEAT_IDX_W-1:0] r_beat;
  logic                  r_err;
  logic                  beat_err;
  logic [    CELL_W-1:0] cell_data;
  logic                  cell_valid;
  logic [     TAG_W-1:0] cell_tag;
  logic                  cell_err;

  // Reset is released synchronously, so it gates rready directly. A flop
  // would hold rready low in the first cycle after reset.
  assign m_axi_rready = rst_n;

  assign r_go         = m_axi_rvalid && m_axi_rready;
  assign r_end        = r_go && r_beat == LAST_BEAT;
  assign beat_err     = m_axi_r.resp != AXI_RESP_OKAY;

  // The assembly register is also the output. The next read's first beat
  // lands a cycle after rd_cell, so the data holds for its one valid cycle.
  always_ff @(posedge clk) begin
    if (r_go) cell_data[32'(r_beat)*DATA_W+:DATA_W] <= m_axi_r.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat     <= '0;
      r_err      <= 1'b0;
      cell_valid <= 1'b0;
      cell_tag   <= '0;
      cell_err   <= 1'b0;
    end else begin
      cell_valid <= r_end;
      if (r_go) begin
        r_beat <= r_end ? '0 : r_beat + 1'b1;
        r_err  <= r_end ? 1'b0 : r_err || beat_err;
      end
      if (r_end) begin
        cell_tag <= tags[tag_rd];
        cell_err <= r_err || beat_err;
      end
    end
  end

  always_comb begin
    rd_cell       = '0;
    rd_cell.valid = cell_valid;
    rd_cell.tag   = cell_tag;
    rd_cell.err   = cell_err;
    rd_cell.data  = cell_data;
  end

  assign read_err = cell_valid && cell_err;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_ar));

  a_r_outstanding :
  assert property (m_axi_rvalid |-> outstanding != '0);

  a_r_id :
  assert property (m_axi_rvalid |-> m_axi_r.id == AXI_READ_ID);

  a_r_last :
  assert property (r_go |-> m_axi_r.last == (r_beat == LAST_BEAT));

  a_outstanding_bound :
  assert property (outstanding <= OCC_W'(DEPTH));

  a_ar_bound :
  assert property (ar_count <= AR_DEPTH'(AR_DEPTH));
`endif

endmodule
