// =============================================================================
// pack_dut.sv : lps_itm_pack with flat ports and its own slot timer
// =============================================================================

module pack_dut
  import lps_pkg::PORT_W;
  import lps_pkg::VOQ_W;
  import lps_pkg::SLOT_W;
  import lps_pkg::PHASE_W;
  import lps_itm_pkg::*;
#(
    parameter  string        CONFIG = "iq8",
    localparam lps_itm_cfg_t CFG    = CONFIG == "cioq8" ? LPS_ITM_CFG_CIOQ8 : LPS_ITM_CFG_IQ8,
    localparam int unsigned  V      = CFG.outputs * CFG.classes
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic [  PHASE_W-1:0] phase,
    output logic [   SLOT_W-1:0] slot,
    input  logic [   PORT_W-1:0] card_port,
    input  logic [TIMEOUT_W-1:0] flush_timeout,
    input  logic [          7:0] bucket_rate,
    input  logic [          7:0] bucket_depth,

    input  logic                   pack_valid,
    output logic                   pack_ready,
    input  logic [     BEAT_W-1:0] beat_data,
    input  logic                   beat_sop,
    input  logic                   beat_eop,
    input  logic [    BYTES_W-1:0] beat_bytes,
    input  logic                   beat_aborted,
    input  logic [      VOQ_W-1:0] beat_voq,
    input  logic [  PKT_LEN_W-1:0] beat_length,
    input  logic [PKT_CELLS_W-1:0] beat_cells,
    input  logic [PKT_PAGES_W-1:0] beat_pages,

    input logic [V-1:0] voq_held,

    output logic                   open_valid,
    output logic [      VOQ_W-1:0] open_voq,
    output logic                   end_valid,
    output logic [      VOQ_W-1:0] end_voq,
    output logic [PKT_CELLS_W-1:0] end_cells,
    output logic [PKT_PAGES_W-1:0] end_pages,
    output logic                   evt_close_valid,
    output logic [      VOQ_W-1:0] evt_close_voq,

    output logic              close_valid,
    input  logic              close_ready,
    output logic [CELL_W-1:0] close_cell,

    output logic cell_closed,
    output logic early_close
);

  if (CONFIG != "iq8" && CONFIG != "cioq8") begin : g_config
    $error("pack_dut: unknown CONFIG %s", CONFIG);
  end

  lps_itm_pack_beat_t beat;
  lps_itm_pack_evt_t  evt;

  assign beat = '{
          data: beat_data,
          sop: beat_sop,
          eop: beat_eop,
          bytes: beat_bytes,
          aborted: beat_aborted,
          voq: beat_voq,
          length: beat_length,
          cells: beat_cells,
          pages: beat_pages
      };

  assign open_valid = evt.open_valid;
  assign open_voq = evt.open_voq;
  assign end_valid = evt.end_valid;
  assign end_voq = evt.end_voq;
  assign end_cells = evt.end_cells;
  assign end_pages = evt.end_pages;
  assign evt_close_valid = evt.close_valid;
  assign evt_close_voq = evt.close_voq;

  lps_slot_timer u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .slot (slot)
  );

  lps_itm_pack #(
      .CFG        (CFG),
      .pack_beat_t(lps_itm_pack_beat_t),
      .pack_evt_t (lps_itm_pack_evt_t)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .slot         (slot),
      .card_port    (card_port),
      .flush_timeout(flush_timeout),
      .bucket_rate  (bucket_rate),
      .bucket_depth (bucket_depth),
      .pack_valid   (pack_valid),
      .pack_ready   (pack_ready),
      .pack_beat    (beat),
      .voq_held     (voq_held),
      .pack_evt     (evt),
      .close_valid  (close_valid),
      .close_ready  (close_ready),
      .close_cell   (close_cell),
      .cell_closed  (cell_closed),
      .early_close  (early_close)
  );

endmodule
