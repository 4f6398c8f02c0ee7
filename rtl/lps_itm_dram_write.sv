// =============================================================================
// lps_itm_dram_write.sv : write buffer and AXI4 write bursts
// =============================================================================

module lps_itm_dram_write
  import lps_pkg::VOQ_W;
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG     = LPS_ITM_CFG_IQ,
    parameter type          axi_w_t = lps_itm_axi_w512_t
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [AXI_ADDR_W-1:12] dram_base,

    input  logic              close_valid,
    output logic              close_ready,
    input  logic [CELL_W-1:0] close_cell,

    input  logic           wdesc_valid,
    output logic           wdesc_ready,
    input  lps_itm_wdesc_t wdesc,
    output lps_itm_wdone_t wdone,
    input  logic           record_room,

    output lps_itm_axi_a_t m_axi_aw,
    output logic           m_axi_awvalid,
    input  logic           m_axi_awready,
    output axi_w_t         m_axi_w,
    output logic           m_axi_wvalid,
    input  logic           m_axi_wready,
    input  lps_itm_axi_b_t m_axi_b,
    input  logic           m_axi_bvalid,
    output logic           m_axi_bready,

    output logic write_err
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned DATA_W = CFG.axi_data_w;
  localparam int unsigned BEATS = CELL_W / DATA_W;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);
  localparam int unsigned SLICE_W = 256;
  localparam int unsigned SLICES = CELL_W / SLICE_W;
  localparam int unsigned BEAT_SLICES = DATA_W / SLICE_W;
  localparam int unsigned DEPTH = CFG.wbuf_cells;
  localparam int unsigned ENTRY_W = $clog2(DEPTH);
  localparam int unsigned OCC_W = $clog2(DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS - 1);

  if ($bits(m_axi_w.data) != DATA_W || BEATS < 2 || DATA_W % SLICE_W != 0) begin : g_bad_width
    $error("lps_itm_dram_write: the W data width must match axi_data_w");
  end

  if (DEPTH != 1 << ENTRY_W) begin : g_bad_depth
    $error("lps_itm_dram_write: wbuf_cells must be a power of two");
  end

  // ===========================================================================
  // Buffer occupancy
  // ===========================================================================

  logic                  write_cell;
  logic                  issue;
  logic                  read_go;
  logic                  read_done;
  logic [   ENTRY_W-1:0] fill_entry;
  logic [   ENTRY_W-1:0] read_entry;
  logic [BEAT_IDX_W-1:0] read_beat;
  logic [     OCC_W-1:0] used;
  logic [     OCC_W-1:0] stored;
  logic [     OCC_W-1:0] issued;
  logic [     OCC_W-1:0] pending;
  logic                  aw_go;
  logic                  w_go;
  logic                  w_end;
  logic                  b_go;

  assign close_ready = used != OCC_W'(DEPTH);
  assign write_cell  = close_valid && close_ready;
  assign read_done   = read_go && read_beat == LAST_BEAT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_entry <= '0;
      read_entry <= '0;
      read_beat  <= '0;
      used       <= '0;
      stored     <= '0;
      issued     <= '0;
    end else begin
      fill_entry <= fill_entry + ENTRY_W'(write_cell);
      used       <= used + OCC_W'(write_cell) - OCC_W'(read_done);
      stored     <= stored + OCC_W'(write_cell) - OCC_W'(issue);
      issued     <= issued + OCC_W'(issue) - OCC_W'(read_done);
      if (read_go) read_beat <= read_beat + 1'b1;
      if (read_done) begin
        read_entry <= read_entry + 1'b1;
        read_beat  <= '0;
      end
    end
  end

  // ===========================================================================
  // Address issue
  // ===========================================================================

  // Descriptors wait in a short queue in close order, so that the address
  // register can reload in the cycle of its handshake or of a write response
  // without these inputs reaching back into qm.
  localparam int unsigned DESC_DEPTH = 2;

  typedef struct packed {
    logic [AXI_ADDR_W-1:8] addr;
    logic [VOQ_W-1:0]      voq;
  } desc_t;

  desc_t                desc_queue [DESC_DEPTH];
  desc_t                desc_in;
  desc_t                desc_head;
  logic                 desc_rd;
  logic                 desc_wr;
  logic           [1:0] desc_count;
  logic                 desc_push;
  logic                 aw_free;
  logic                 credit;
  lps_itm_axi_a_t       aw;

  assign wdesc_ready  = desc_count != 2'(DESC_DEPTH);
  assign desc_push    = wdesc_valid && wdesc_ready;
  assign desc_in.addr = {dram_base + (AXI_ADDR_W - 12)'(wdesc.loc.page), wdesc.loc.index};
  assign desc_in.voq  = wdesc.voq;
  assign desc_head    = desc_queue[desc_rd];

  always_ff @(posedge clk) begin
    if (desc_push) desc_queue[desc_wr] <= desc_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_rd    <= 1'b0;
      desc_wr    <= 1'b0;
      desc_count <= '0;
    end else begin
      desc_rd    <= desc_rd ^ issue;
      desc_wr    <= desc_wr ^ desc_push;
      desc_count <= desc_count + 2'(desc_push) - 2'(issue);
    end
  end

  // A write response hands its slot to the address loaded in the same cycle,
  // which reaches the bus one cycle after the response.
  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign credit  = pending != OCC_W'(DEPTH) || b_go;
  assign issue   = desc_count != '0 && aw_free && credit;
  assign aw_go   = m_axi_awvalid && m_axi_awready;

  always_comb begin
    aw       = '0;
    aw.id    = AXI_WRITE_ID;
    aw.addr  = {desc_head.addr, 8'h00};
    aw.len   = 8'(BEATS - 1);
    aw.size  = 3'($clog2(DATA_W / 8));
    aw.burst = AXI_BURST_INCR;
    aw.cache = 4'b0011;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_aw      <= '0;
    end else if (issue) begin
      m_axi_awvalid <= 1'b1;
      m_axi_aw      <= aw;
    end else if (aw_go) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  // ===========================================================================
  // Buffer RAM
  // ===========================================================================

  // A close writes all slices in one cycle and stalls the beat reads.
  logic [    SLICES-1:0]              slice_ce;
  logic [   ENTRY_W-1:0]              slice_addr;
  logic [    SLICES-1:0][SLICE_W-1:0] slice_wdata;
  logic [    SLICES-1:0][SLICE_W-1:0] slice_rdata;
  logic [   OUT_DEPTH:0]              out_count;
  logic                               in_flight;
  logic [BEAT_IDX_W-1:0]              flight_beat;

  // room counts a beat leaving on W this cycle
  assign read_go = issued != '0 && !write_cell &&
                   32'(out_count) + 32'(in_flight) < OUT_DEPTH + 32'(w_go);

  always_comb begin
    slice_ce   = '0;
    slice_addr = read_entry;
    if (write_cell) begin
      slice_ce   = '1;
      slice_addr = fill_entry;
    end else if (read_go) begin
      slice_ce = SLICES'({BEAT_SLICES{1'b1}}) << (32'(read_beat) * BEAT_SLICES);
    end
  end

  assign slice_wdata = close_cell;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    lps_ram_1rw #(
        .DEPTH (DEPTH),
        .data_t(logic [SLICE_W-1:0])
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (slice_ce[s]),
        .we   (write_cell),
        .addr (slice_addr),
        .wdata(slice_wdata[s]),
        .rdata(slice_rdata[s])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight   <= 1'b0;
      flight_beat <= '0;
    end else begin
      in_flight   <= read_go;
      flight_beat <= read_beat;
    end
  end

  // ===========================================================================
  // Write data
  // ===========================================================================

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
  } out_beat_t;

  out_beat_t             out_beats[OUT_DEPTH];
  out_beat_t             out_in;
  logic                  out_rd;
  logic                  out_wr;
  logic      [OCC_W-1:0] aw_lead;

  assign out_in.data = slice_rdata[32'(flight_beat)*BEAT_SLICES+:BEAT_SLICES];
  assign out_in.last = flight_beat == LAST_BEAT;

  always_ff @(posedge clk) begin
    if (in_flight) out_beats[out_wr] <= out_in;
  end

  // W of a burst waits until its AW has been taken.
  assign w_go  = m_axi_wvalid && m_axi_wready;
  assign w_end = w_go && out_beats[out_rd].last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rd    <= 1'b0;
      out_wr    <= 1'b0;
      out_count <= '0;
      aw_lead   <= '0;
    end else begin
      out_wr    <= out_wr ^ in_flight;
      out_rd    <= out_rd ^ w_go;
      out_count <= out_count + (OUT_DEPTH + 1)'(in_flight) - (OUT_DEPTH + 1)'(w_go);
      aw_lead   <= aw_lead + OCC_W'(aw_go) - OCC_W'(w_end);
    end
  end

  assign m_axi_wvalid = out_count != '0 && aw_lead != '0;

  always_comb begin
    m_axi_w      = '0;
    m_axi_w.data = out_beats[out_rd].data;
    m_axi_w.strb = '1;
    m_axi_w.last = out_beats[out_rd].last;
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================

  logic [VOQ_W-1:0] waiting[DEPTH];
  logic [ENTRY_W-1:0] waiting_rd;
  logic [ENTRY_W-1:0] waiting_wr;

  // record_room is high in reset, while every AXI ready must be low
  assign m_axi_bready = record_room && rst_n;
  assign b_go         = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_rd <= '0;
      waiting_wr <= '0;
      pending    <= '0;
      write_err  <= 1'b0;
    end else begin
      waiting_wr <= waiting_wr + ENTRY_W'(issue);
      waiting_rd <= waiting_rd + ENTRY_W'(b_go);
      pending    <= pending + OCC_W'(issue) - OCC_W'(b_go);
      write_err  <= b_go && m_axi_b.resp != AXI_RESP_OKAY;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) waiting[waiting_wr] <= desc_head.voq;
  end

  assign wdone.valid = b_go;
  assign wdone.voq   = waiting[waiting_rd];
  assign wdone.err   = m_axi_b.resp != AXI_RESP_OKAY;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  logic [BEAT_IDX_W-1:0] w_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_sent <= '0;
    else if (w_go) w_sent <= m_axi_w.last ? '0 : w_sent + 1'b1;
  end

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_aw));

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_w));

  a_w_beats :
  assert property (w_go |-> m_axi_w.last == (w_sent == LAST_BEAT));

  a_w_after_aw :
  assert property (m_axi_wvalid |-> aw_lead != '0);

  a_b_outstanding :
  assert property (m_axi_bvalid |-> pending != '0);

  a_b_id :
  assert property (m_axi_bvalid |-> m_axi_b.id == AXI_WRITE_ID);

  a_pending_bound :
  assert property (pending <= OCC_W'(DEPTH));

  a_issue_stored :
  assert property (issue |-> stored != '0);

  a_desc_bound :
  assert property (desc_count <= 2'(DESC_DEPTH) && 32'(desc_count) <= 32'(stored));

  a_buffer_bound :
  assert property (used <= OCC_W'(DEPTH) && 32'(stored) + 32'(issued) == 32'(used));

  a_out_bound :
  assert property (out_count <= (OUT_DEPTH + 1)'(OUT_DEPTH));

  a_aw_lead_bound :
  assert property (aw_lead <= pending);
`endif

endmodule
