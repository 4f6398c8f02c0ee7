// =============================================================================
// lps_itm_tx.sv : header checks, cell port and cell release
// =============================================================================

module lps_itm_tx
  import lps_pkg::PORT_W;
  import lps_pkg::PHASE_W;
  import lps_pkg::VOQ_W;
  import lps_pkg::CRC_W;
  import lps_itm_pkg::*;
#(
    parameter  lps_itm_cfg_t CFG = LPS_ITM_CFG_IQ,
    localparam int unsigned  G   = CFG.grants
) (
    input logic               clk,
    input logic               rst_n,
    input logic [PHASE_W-1:0] phase,
    input logic [ PORT_W-1:0] card_port,

    input lps_itm_depart_t [G-1:0] depart,

    output logic              hc_rd_valid,
    output logic [ TAG_W-1:0] hc_rd_tag,
    input  logic [CELL_W-1:0] hc_rd_data,
    output logic              hc_free_valid,
    output logic [ TAG_W-1:0] hc_free_tag,

    output lps_itm_release_t [G-1:0] release_cell,

    output logic              cell_valid,
    output logic              cell_first,
    output logic [BEAT_W-1:0] cell_data,

    output logic [1:0] cell_departed,
    output logic [1:0] null_late,
    output logic [1:0] null_phantom,
    output logic [1:0] null_read_err
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned V = CFG.outputs * CFG.classes;
  localparam int unsigned VOQ_INDEX_W = $clog2(V);

  // Cell A is read in phase 5 and checked in phase 7, cell B is read in phase
  // 6 and checked in phase 0 of the next slot, while cell A is on the port.
  localparam logic [PHASE_W-1:0] PH_READ_A = 3'd5;
  localparam logic [PHASE_W-1:0] PH_READ_B = 3'd6;
  localparam logic [PHASE_W-1:0] PH_CHECK_A = 3'd7;
  localparam logic [PHASE_W-1:0] PH_CHECK_B = 3'd0;
  localparam logic [PHASE_W-1:0] PH_EVENTS = 3'd1;

  localparam logic [CELL_IDX_W-1:0] LAST_INDEX = CELL_IDX_W'(PAGE_CELLS - 1);

  if (G < 1 || G > 2) begin : g_bad_grants
    $error("lps_itm_tx: one or two grants per word");
  end

  typedef enum logic [2:0] {
    RESULT_NONE,
    RESULT_CELL,
    RESULT_LATE,
    RESULT_PHANTOM,
    RESULT_READ_ERR
  } result_e;

  typedef logic [VOQ_INDEX_W-1:0] voq_index_t;

  function automatic logic [HDR_W-1:0] null_header(input logic [PORT_W-1:0] source,
                                                   input logic [VOQ_W-1:0] voq);
    lps_itm_cell_hdr_t header;
    header                           = '0;
    header.null_cell                 = 1'b1;
    header.source                    = source;
    {header.out_port, header.tclass} = voq;
    return lps_itm_hdr_seal(header);
  endfunction

  function automatic result_e check(
      input lps_itm_depart_e outcome, input logic err, input logic [VOQ_W-1:0] voq,
      input logic [CELL_SEQ_W-1:0] expected, input lps_itm_cell_hdr_t header);
    logic good;
    good = !err && header.crc == lps_itm_hdr_crc(header[HDR_W-1:CRC_W]) &&
        {header.out_port, header.tclass} == voq && header.seq == expected;
    case (outcome)
      DEPART_LANDED:  return good ? RESULT_CELL : RESULT_READ_ERR;
      DEPART_LATE:    return RESULT_LATE;
      DEPART_PHANTOM: return RESULT_PHANTOM;
      default:        return RESULT_NONE;
    endcase
  endfunction

  // ===========================================================================
  // Head cache reads and frees
  // ===========================================================================

  logic [G-1:0] landed;

  always_comb begin
    for (int g = 0; g < G; g++) landed[g] = depart[g].outcome == DEPART_LANDED;
  end

  // Every landed entry is read, even one with a response error, and freed
  // in the cycle after its read.
  always_comb begin
    hc_rd_valid   = 1'b0;
    hc_rd_tag     = depart[0].tag;
    hc_free_valid = 1'b0;
    hc_free_tag   = depart[0].tag;
    if (phase == PH_READ_A) begin
      hc_rd_valid = landed[0];
    end
    if (phase == PH_READ_B) begin
      hc_free_valid = landed[0];
      if (G > 1) begin
        hc_rd_valid = landed[G-1];
        hc_rd_tag   = depart[G-1].tag;
      end
    end
    if (phase == PH_CHECK_A && G > 1) begin
      hc_free_valid = landed[G-1];
      hc_free_tag   = depart[G-1].tag;
    end
  end

  // ===========================================================================
  // Expected sequence per VOQ
  // ===========================================================================

  logic [V-1:0][CELL_SEQ_W-1:0] seq_q;
  logic [G-1:0][CELL_SEQ_W-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q      <= '0;
      expected_q <= '0;
    end else begin
      if (phase == PH_READ_A) begin
        for (int g = 0; g < G; g++) begin
          expected_q[g] <= seq_q[voq_index_t'(depart[g].voq)];
        end
        if (G > 1 && landed[0] && depart[0].voq == depart[G-1].voq) begin
          expected_q[G-1] <= seq_q[voq_index_t'(depart[0].voq)] + 1'b1;
        end
      end

      // grant B writes last
      if (phase == PH_READ_B) begin
        for (int g = 0; g < G; g++) begin
          if (landed[g]) seq_q[voq_index_t'(depart[g].voq)] <= expected_q[g] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Cell registers and checks
  // ===========================================================================

  typedef struct packed {
    lps_itm_depart_e  outcome;
    logic [VOQ_W-1:0] voq;
    logic             err;
  } last_t;

  // The cell register holds the cell as read, and a null result replaces it
  // on the port by the null header and a zero payload.
  logic    [G-1:0][CELL_W-1:0] cell_q;
  logic    [G-1:0][ HDR_W-1:0] null_header_q;
  result_e [G-1:0]             result_q;
  last_t                       last_q;

  // capture and null headers
  always_ff @(posedge clk) begin
    if (phase == PH_READ_B && landed[0]) cell_q[0] <= hc_rd_data;
    if (phase == PH_CHECK_A && G > 1 && landed[G-1]) cell_q[G-1] <= hc_rd_data;
    if (phase == PH_CHECK_A) begin
      for (int g = 0; g < G; g++) null_header_q[g] <= null_header(card_port, depart[g].voq);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= {G{RESULT_NONE}};
      last_q   <= '0;
    end else begin
      if (phase == PH_CHECK_A) begin
        result_q[0] <= check(
            depart[0].outcome, depart[0].err, depart[0].voq, expected_q[0], cell_q[0][HDR_W-1:0]
        );
        last_q <= '{outcome: depart[G-1].outcome, voq: depart[G-1].voq, err: depart[G-1].err};
      end
      if (phase == PH_CHECK_B && G > 1) begin
        result_q[G-1] <=
            check(last_q.outcome, last_q.err, last_q.voq, expected_q[G-1], cell_q[G-1][HDR_W-1:0]);
      end
    end
  end

  // ===========================================================================
  // Cell port
  // ===========================================================================

  logic                                     sub_slot;
  logic    [               1:0]             beat;
  result_e                                  sub_result;
  logic    [BEATS_PER_CELL-1:0][BEAT_W-1:0] sub_beats;
  logic    [         HDR_W-1:0]             sub_null_header;

  assign sub_slot = G > 1 && phase[2];
  assign beat     = phase[1:0];

  // sub-slot select
  always_comb begin
    sub_result      = result_q[0];
    sub_beats       = cell_q[0];
    sub_null_header = null_header_q[0];
    if (sub_slot) begin
      sub_result      = result_q[G-1];
      sub_beats       = cell_q[G-1];
      sub_null_header = null_header_q[G-1];
    end
    if (G == 1 && phase[2]) sub_result = RESULT_NONE;
  end

  always_comb begin
    cell_valid = sub_result != RESULT_NONE;
    cell_first = cell_valid && beat == '0;
    cell_data  = '0;
    if (sub_result == RESULT_CELL) cell_data = sub_beats[beat];
    else if (cell_first) cell_data = BEAT_W'(sub_null_header);
  end

  // ===========================================================================
  // Release and events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_cell <= '0;
    end else begin
      for (int g = 0; g < G; g++) begin
        release_cell[g].valid <= phase == PH_CHECK_A && landed[g];
        if (phase == PH_CHECK_A) begin
          release_cell[g].voq       <= depart[g].voq;
          release_cell[g].page_free <= depart[g].loc.index == LAST_INDEX;
          release_cell[g].page      <= depart[g].loc.page;
        end
      end
    end
  end

  // event counts, one slot late
  always_comb begin
    cell_departed = '0;
    null_late     = '0;
    null_phantom  = '0;
    null_read_err = '0;
    if (phase == PH_EVENTS) begin
      for (int g = 0; g < G; g++) begin
        cell_departed = cell_departed + 2'(result_q[g] == RESULT_CELL);
        null_late     = null_late + 2'(result_q[g] == RESULT_LATE);
        null_phantom  = null_phantom + 2'(result_q[g] == RESULT_PHANTOM);
        null_read_err = null_read_err + 2'(result_q[g] == RESULT_READ_ERR);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic release_any;

  always_comb begin
    release_any = 1'b0;
    for (int g = 0; g < G; g++) release_any = release_any || release_cell[g].valid;
  end

  default disable iff (!rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_depart_stable :
  assert property (phase == PH_READ_A || phase == PH_READ_B |=> $stable(depart));

  a_read_phases :
  assert property (hc_rd_valid |-> phase == PH_READ_A || phase == PH_READ_B);

  a_free_after_read :
  assert property (hc_rd_valid |=> hc_free_valid && hc_free_tag == $past(hc_rd_tag));

  a_release_phase :
  assert property (release_any |-> phase == PH_CHECK_B);

  a_first_valid :
  assert property (cell_first |-> cell_valid);

  a_cell_sequence :
  assert property (phase == PH_EVENTS && result_q[0] == RESULT_CELL |->
                   cell_q[0][CRC_W+FILL_W+:CELL_SEQ_W] == expected_q[0]);
`endif

endmodule
