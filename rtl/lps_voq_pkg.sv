// =============================================================================
// lps_voq_pkg.sv : VOQ image operation types and bank schedule
// =============================================================================

package lps_voq_pkg;

  import lps_pkg::*;

  // ===========================================================================
  // Bank and window schedule
  // ===========================================================================

  // bank row {output, class[1]}, entry select class[0]
  localparam int unsigned ROW_W = VOQ_W - 1;
  localparam int unsigned BANK_ROWS = 1 << ROW_W;

  localparam int unsigned RES_CAP = 4;  // resolutions per window
  localparam int unsigned PREFETCH_DEPTH = 8;  // ring entries held per input
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH);

  localparam logic [PHASE_W-1:0] PH_PICK_FIRST = PH_RX_OPS;
  localparam logic [PHASE_W-1:0] PH_BANK_CLEAR = PH_SAMPLE_A;

  // Window picks. CIOQ2 picks three before and three after the engine B
  // commit, and its last pick falls into phase 0 of the next slot.
  function automatic logic [SLOT_CYCLES-1:0] window_pick_phases(int unsigned engines);
    return engines == 1 ? 8'b1111_1100 : 8'b1101_1101;
  endfunction

  function automatic logic [PHASE_W-1:0] window_last_pick(int unsigned engines);
    return engines == 1 ? PHASE_W'(SLOT_CYCLES - 1) : PHASE_W'(0);
  endfunction

  // bank read one cycle after the pick
  function automatic logic [SLOT_CYCLES-1:0] window_read_phases(int unsigned engines);
    logic [SLOT_CYCLES-1:0] picks;
    picks = window_pick_phases(engines);
    return {picks[SLOT_CYCLES-2:0], picks[SLOT_CYCLES-1]};
  endfunction

  // Read-modify-write of a validated commit. Its update lands in the commit
  // cycle of the other engine, or before the next commit in IQ64.
  function automatic logic [SLOT_CYCLES-1:0] commit_read_phases(int unsigned engines);
    return engines == 1 ? 8'b0000_0010 : 8'b0100_0100;
  endfunction

  function automatic logic [PHASE_W-1:0] commit_phase(int unsigned engine);
    return engine == 0 ? PH_COMMIT_A : PH_COMMIT_B;
  endfunction

  // ===========================================================================
  // Bank sweep
  // ===========================================================================

  // Every sweeping bank reads row (8t + p) mod 128 in phase p of slot t, so
  // the row is {slot[3:0], phase} and a slot covers four whole outputs.
  localparam int unsigned SWEEP_GROUP_W = ROW_W - PHASE_W;
  localparam int unsigned SWEEP_OUTPUTS = 2 * SLOT_CYCLES / (1 << CLASS_W);

  // found bits over all banks, one per entry of the row read three cycles ago
  typedef struct packed {
    logic [1:0]       found;
    logic [ROW_W-1:0] row;
  } lps_sweep_t;

  // ===========================================================================
  // Entries and operations
  // ===========================================================================

  typedef struct packed {
    logic [COUNT_W-1:0] image;
    logic [COUNT_W-1:0] inflight;
  } lps_voq_entry_t;

  typedef lps_voq_entry_t [1:0] lps_voq_row_t;

  typedef enum logic [1:0] {
    WORD_RESOLVE  = 2'd0,
    WORD_SNAPSHOT = 2'd1,
    WORD_ARRIVAL  = 2'd2
  } lps_word_op_e;

  typedef enum logic [1:0] {
    RES_APPLIED   = 2'd0,
    RES_MISSED    = 2'd1,
    RES_AMBIGUOUS = 2'd2
  } lps_res_kind_e;

  // operation picked from the queue of one input
  typedef struct packed {
    logic               valid;
    lps_word_op_e       kind;
    logic [VOQ_W-1:0]   voq;         // snapshot and arrival
    logic [COUNT_W-1:0] snap_count;
    lps_res_kind_e      res_kind;
    logic               res_part;    // grant B of the position
  } lps_word_op_t;

  typedef enum logic [2:0] {
    BANK_ARRIVAL  = 3'd0,
    BANK_COMMIT   = 3'd1,
    BANK_APPLIED  = 3'd2,
    BANK_MISSED   = 3'd3,
    BANK_SNAPSHOT = 3'd4,
    BANK_READ     = 3'd5
  } lps_bank_op_e;

  // ===========================================================================
  // Entry update
  // ===========================================================================

  function automatic lps_voq_entry_t apply_op(input lps_bank_op_e op, input lps_voq_entry_t entry,
                                              input logic [COUNT_W-1:0] snap_count);
    localparam logic [COUNT_W-1:0] FULL = COUNT_W'(COUNT_MAX);
    lps_voq_entry_t               result;
    logic                         image_full;
    logic                         inflight_full;
    logic                         inflight_zero;
    logic           [COUNT_W-1:0] room;

    result        = entry;
    image_full    = entry.image == FULL;
    inflight_full = entry.inflight == FULL;
    inflight_zero = entry.inflight == '0;

    // 511 - N is the bitwise complement of N
    room          = ~entry.inflight;

    unique case (op)
      BANK_ARRIVAL: begin
        if (!image_full) result.image = entry.image + 1'b1;
      end
      BANK_COMMIT: begin
        result.image = entry.image - 1'b1;
        if (!inflight_full) result.inflight = entry.inflight + 1'b1;
      end
      BANK_APPLIED: begin
        if (!inflight_zero) result.inflight = entry.inflight - 1'b1;
      end
      BANK_MISSED: begin
        if (!inflight_zero) result.inflight = entry.inflight - 1'b1;
        if (!image_full) result.image = entry.image + 1'b1;
      end
      BANK_SNAPSHOT: begin
        if (snap_count == FULL) result.image = entry.image > room ? entry.image : room;
        else result.image = snap_count > entry.inflight ? snap_count - entry.inflight : '0;
      end
      default: ;
    endcase
    return result;
  endfunction

endpackage
