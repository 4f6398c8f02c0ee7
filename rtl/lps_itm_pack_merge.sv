// =============================================================================
// lps_itm_pack_merge.sv : cell registers, byte merge and open cell RAM
// =============================================================================

module lps_itm_pack_merge
  import lps_itm_pkg::*;
#(
    parameter  int unsigned V      = 256,
    localparam int unsigned ADDR_W = $clog2(V),
    localparam int unsigned POS_W  = 9
) (
    input logic clk,
    input logic rst_n,

    input logic                              op_valid,
    input logic                              op_write,
    input logic                              op_reg,
    input logic                              op_load_ram,
    input logic                              op_load_zero,
    input logic             [    BEAT_W-1:0] op_data,
    input logic             [     POS_W-1:0] op_first_lo,
    input logic             [     POS_W-1:0] op_first_hi,
    input logic                              op_spill,
    input logic             [   BYTES_W-1:0] op_next_bytes,
    input logic             [           5:0] op_next_rotate,
    input logic                              op_seg_valid,
    input logic             [     POS_W-1:0] op_seg_pos,
    input lps_itm_seg_hdr_t                  op_seg_hdr,
    input logic                              op_next_seg_valid,
    input lps_itm_seg_hdr_t                  op_next_seg_hdr,
    input logic                              op_close,
    input logic             [    ADDR_W-1:0] op_close_voq,
    input logic             [CELL_SEQ_W-1:0] op_close_seq,
    input logic             [    FILL_W-1:0] op_close_used,

    input logic                  side_valid,
    input logic                  side_reg,
    input logic                  side_load_ram,
    input logic [    ADDR_W-1:0] side_voq,
    input logic [CELL_SEQ_W-1:0] side_seq,
    input logic [    FILL_W-1:0] side_used,

    input logic              ram_read,
    input logic [ADDR_W-1:0] ram_read_voq,
    input logic              wb_valid,
    input logic              wb_reg,
    input logic [ADDR_W-1:0] wb_voq,

    output logic                  push_valid,
    output logic [CELL_W-1:HDR_W] push_payload,
    output logic [    ADDR_W-1:0] push_voq,
    output logic [CELL_SEQ_W-1:0] push_seq,
    output logic [    FILL_W-1:0] push_used
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned RAM_W = 256;
  localparam int unsigned RAM_SLICES = CELL_W / RAM_W;
  localparam logic [POS_W-1:0] NEXT_DATA_POS = POS_W'(HDR_BYTES + SEG_HDR_BYTES);

  typedef struct packed {
    logic                  write;
    logic                  cell_reg;
    logic                  load_ram;
    logic                  load_zero;
    logic [BEAT_W-1:0]     data;
    logic [POS_W-1:0]      first_lo;
    logic [POS_W-1:0]      first_hi;
    logic                  spill;
    logic [BYTES_W-1:0]    next_bytes;
    logic [5:0]            next_rotate;
    logic                  seg_valid;
    logic [POS_W-1:0]      seg_pos;
    lps_itm_seg_hdr_t      seg_hdr;
    logic                  next_seg_valid;
    lps_itm_seg_hdr_t      next_seg_hdr;
    logic                  close;
    logic [ADDR_W-1:0]     close_voq;
    logic [CELL_SEQ_W-1:0] close_seq;
    logic [FILL_W-1:0]     close_used;
  } op_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // out byte i is in byte (i - amount) mod 64
  function automatic logic [BEAT_W-1:0] rotate_beat(input logic [BEAT_W-1:0] beat,
                                                    input logic [5:0] amount);
    logic [2*BEAT_W-1:0] doubled;
    doubled = {beat, beat};
    return doubled[8*(BEAT_BYTES-32'(amount))+:BEAT_W];
  endfunction

  // cell bytes lo to hi - 1
  function automatic logic [CELL_BYTES-1:0] byte_range(input logic [POS_W-1:0] lo,
                                                       input logic [POS_W-1:0] hi);
    logic [CELL_BYTES-1:0] from_lo;
    logic [CELL_BYTES-1:0] below_hi;
    from_lo  = {CELL_BYTES{1'b1}} << lo;
    below_hi = ~({CELL_BYTES{1'b1}} << hi);
    return from_lo & below_hi;
  endfunction

  function automatic logic [CELL_W-1:0] byte_bits(input logic [CELL_BYTES-1:0] mask);
    logic [CELL_W-1:0] bits;
    for (int i = 0; i < CELL_BYTES; i++) bits[8*i+:8] = {8{mask[i]}};
    return bits;
  endfunction

  // ===========================================================================
  // Operation register
  // ===========================================================================

  op_t  op;
  logic op_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_live <= 1'b0;
    end else begin
      op_live <= op_valid;
    end
  end

  // The operation is loaded in every cycle and used only while op_live, so
  // that the late take of the packer drives no enable here.
  always_ff @(posedge clk) begin
    op.write          <= op_write;
    op.cell_reg       <= op_reg;
    op.load_ram       <= op_load_ram;
    op.load_zero      <= op_load_zero;
    op.data           <= op_data;
    op.first_lo       <= op_first_lo;
    op.first_hi       <= op_first_hi;
    op.spill          <= op_spill;
    op.next_bytes     <= op_next_bytes;
    op.next_rotate    <= op_next_rotate;
    op.seg_valid      <= op_seg_valid;
    op.seg_pos        <= op_seg_pos;
    op.seg_hdr        <= op_seg_hdr;
    op.next_seg_valid <= op_next_seg_valid;
    op.next_seg_hdr   <= op_next_seg_hdr;
    op.close          <= op_close;
    op.close_voq      <= op_close_voq;
    op.close_seq      <= op_close_seq;
    op.close_used     <= op_close_used;
  end

  // ===========================================================================
  // Sweep close register
  // ===========================================================================

  logic                  side_live;
  logic                  side_from_ram;
  logic                  side_cell_reg;
  logic [    ADDR_W-1:0] side_close_voq;
  logic [CELL_SEQ_W-1:0] side_close_seq;
  logic [    FILL_W-1:0] side_close_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_live <= 1'b0;
    end else begin
      side_live <= side_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (side_valid) begin
      side_from_ram   <= side_load_ram;
      side_cell_reg   <= side_reg;
      side_close_voq  <= side_voq;
      side_close_seq  <= side_seq;
      side_close_used <= side_used;
    end
  end

  // ===========================================================================
  // Open cell RAM
  // ===========================================================================

  logic              ram_ce;
  logic [ADDR_W-1:0] ram_addr;
  logic [CELL_W-1:0] ram_wdata;
  logic [CELL_W-1:0] ram_rdata;
  logic [CELL_W-1:0] cell_regs [2];

  assign ram_ce    = ram_read || wb_valid;
  assign ram_addr  = wb_valid ? wb_voq : ram_read_voq;
  assign ram_wdata = cell_regs[wb_reg];

  for (genvar k = 0; k < RAM_SLICES; k++) begin : g_cell_ram
    lps_ram_1rw #(
        .DEPTH (V),
        .data_t(logic [RAM_W-1:0])
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (ram_ce),
        .we   (wb_valid),
        .addr (ram_addr),
        .wdata(ram_wdata[RAM_W*k+:RAM_W]),
        .rdata(ram_rdata[RAM_W*k+:RAM_W])
    );
  end

  // ===========================================================================
  // Byte merge
  // ===========================================================================

  logic [    CELL_W-1:0] base;
  logic [    BEAT_W-1:0] first_data;
  logic [    BEAT_W-1:0] next_data;
  logic [CELL_BYTES-1:0] first_bytes;
  logic [CELL_BYTES-1:0] next_bytes;
  logic [CELL_BYTES-1:0] seg_bytes;
  logic [    CELL_W-1:0] seg_value;
  logic [    CELL_W-1:0] next_seg_value;
  logic [    CELL_W-1:0] first_keep;
  logic [    CELL_W-1:0] first_take;
  logic [    CELL_W-1:0] first_cell;
  logic [    CELL_W-1:0] next_cell;

  always_comb begin
    if (op.load_zero) base = '0;
    else if (op.load_ram) base = ram_rdata;
    else base = cell_regs[op.cell_reg];
  end

  assign first_data = rotate_beat(op.data, op.first_lo[5:0]);
  assign next_data = rotate_beat(op.data, op.next_rotate);
  assign first_bytes = byte_range(op.first_lo, op.first_hi);
  assign next_bytes = byte_range(NEXT_DATA_POS, NEXT_DATA_POS + POS_W'(op.next_bytes));

  // the segment header is written when its segment ends
  assign seg_bytes = op.seg_valid ? CELL_BYTES'(4'hF) << op.seg_pos : '0;
  assign seg_value = op.seg_valid ? CELL_W'(op.seg_hdr) << {op.seg_pos, 3'b000} : '0;
  assign next_seg_value = op.next_seg_valid ? CELL_W'(op.next_seg_hdr) << HDR_W : '0;

  assign first_keep = ~byte_bits(first_bytes | seg_bytes);
  assign first_take = byte_bits(first_bytes);
  assign first_cell = (base & first_keep) | ({BEATS_PER_CELL{first_data}} & first_take) | seg_value;
  assign next_cell = ({BEATS_PER_CELL{next_data}} & byte_bits(next_bytes)) | next_seg_value;

  always_ff @(posedge clk) begin
    if (op_live && op.write) cell_regs[op.cell_reg] <= op.spill ? next_cell : first_cell;
  end

  // ===========================================================================
  // Closed cell
  // ===========================================================================

  // A swept cell leaves as stored, its unused bytes are zero already.
  always_comb begin
    push_valid   = (op_live && op.close) || side_live;
    push_payload = first_cell[CELL_W-1:HDR_W];
    push_voq     = op.close_voq;
    push_seq     = op.close_seq;
    push_used    = op.close_used;
    if (side_live) begin
      push_payload = side_from_ram ? ram_rdata[CELL_W-1:HDR_W] : cell_regs[side_cell_reg][CELL_W-1:HDR_W];
      push_voq = side_close_voq;
      push_seq = side_close_seq;
      push_used = side_close_used;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_one_push :
  assert property (!(side_live && op_live && op.close));

  a_side_not_merged :
  assert property (side_live && op_live && op.write |-> side_from_ram || op.cell_reg != side_cell_reg);

  a_side_ram_free :
  assert property (side_live && side_from_ram |-> !(op_live && op.load_ram));

  a_ram_one_access :
  assert property (!(ram_read && wb_valid));

  a_wb_not_target :
  assert property (wb_valid && op_live && op.write |-> op.cell_reg != wb_reg);

  a_data_in_cell :
  assert property (op_live |-> op.first_lo <= op.first_hi && 32'(op.first_hi) <= CELL_BYTES);

  a_segment_in_payload :
  assert property (op_live && op.seg_valid |->
                   32'(op.seg_pos) >= HDR_BYTES && 32'(op.seg_pos) + SEG_HDR_BYTES < CELL_BYTES);

  a_close_not_empty :
  assert property (push_valid |-> push_used != '0 && 32'(push_used) <= PAYLOAD_BYTES);
`endif

endmodule
