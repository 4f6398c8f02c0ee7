// =============================================================================
// lps_itm_dram.sv : AXI4 master for cell writes and reads
// =============================================================================

module lps_itm_dram
  import lps_itm_pkg::*;
#(
    parameter lps_itm_cfg_t CFG     = LPS_ITM_CFG_IQ,
    parameter type          axi_w_t = lps_itm_axi_w512_t,
    parameter type          axi_r_t = lps_itm_axi_r512_t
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

    input  logic             rd_valid,
    output logic             rd_ready,
    input  lps_itm_rd_req_t  rd_req,
    output lps_itm_rd_cell_t rd_cell,

    output lps_itm_axi_a_t m_axi_aw,
    output logic           m_axi_awvalid,
    input  logic           m_axi_awready,
    output axi_w_t         m_axi_w,
    output logic           m_axi_wvalid,
    input  logic           m_axi_wready,
    input  lps_itm_axi_b_t m_axi_b,
    input  logic           m_axi_bvalid,
    output logic           m_axi_bready,
    output lps_itm_axi_a_t m_axi_ar,
    output logic           m_axi_arvalid,
    input  logic           m_axi_arready,
    input  axi_r_t         m_axi_r,
    input  logic           m_axi_rvalid,
    output logic           m_axi_rready,

    output logic write_err,
    output logic read_err
);

  // ===========================================================================
  // Writes
  // ===========================================================================

  lps_itm_dram_write #(
      .CFG    (CFG),
      .axi_w_t(axi_w_t)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .dram_base    (dram_base),
      .close_valid  (close_valid),
      .close_ready  (close_ready),
      .close_cell   (close_cell),
      .wdesc_valid  (wdesc_valid),
      .wdesc_ready  (wdesc_ready),
      .wdesc        (wdesc),
      .wdone        (wdone),
      .record_room  (record_room),
      .m_axi_aw     (m_axi_aw),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_w      (m_axi_w),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_b      (m_axi_b),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .write_err    (write_err)
  );

  // ===========================================================================
  // Reads
  // ===========================================================================

  lps_itm_dram_read #(
      .CFG    (CFG),
      .axi_r_t(axi_r_t)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .dram_base    (dram_base),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_req       (rd_req),
      .rd_cell      (rd_cell),
      .m_axi_ar     (m_axi_ar),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_r      (m_axi_r),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .read_err     (read_err)
  );

endmodule
