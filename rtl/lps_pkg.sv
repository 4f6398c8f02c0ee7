// =============================================================================
// lps_pkg.sv : Lipsia-SCH configuration, word formats and shared types
// =============================================================================

package lps_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // release fields of BUILD_ID, above the engine count and the port count
  localparam logic [7:0] BUILD_TAG = 8'h4C;
  localparam logic [3:0] VERSION_MAJOR = 4'd1;
  localparam logic [3:0] VERSION_MINOR = 4'd0;
  localparam logic [15:0] RELEASE_ID = {BUILD_TAG, VERSION_MAJOR, VERSION_MINOR};

  typedef struct packed {
    int unsigned ports;           // crossbar ports, also inputs and outputs
    int unsigned classes;         // traffic classes, class 0 is strict
    int unsigned engines;         // matchings per slot
    int unsigned ring_depth;      // history ring positions per input
    int unsigned grant_delay;     // grant delay line rows (slots)
    int unsigned xbar_rows;       // crossbar delay line rows (slots)
    int unsigned max_rtt;         // design maximum of R
    int unsigned op_queue_words;  // operation queue depth per input
    int unsigned build_id;        // value of the BUILD_ID register
  } lps_cfg_t;

  localparam lps_cfg_t LPS_CFG_IQ64 = '{
      ports: 64,
      classes: 4,
      engines: 1,
      ring_depth: 128,
      grant_delay: 64,
      xbar_rows: 128,
      max_rtt: 64,
      op_queue_words: 8,
      build_id: {RELEASE_ID, 16'h0164}
  };

  localparam lps_cfg_t LPS_CFG_CIOQ2 = '{
      ports: 64,
      classes: 4,
      engines: 2,
      ring_depth: 128,
      grant_delay: 64,
      xbar_rows: 128,
      max_rtt: 64,
      op_queue_words: 8,
      build_id: {RELEASE_ID, 16'h0264}
  };

  // test configurations of the same RTL, not shipped
  localparam lps_cfg_t LPS_CFG_IQ8 = '{
      ports: 8,
      classes: 4,
      engines: 1,
      ring_depth: 128,
      grant_delay: 64,
      xbar_rows: 128,
      max_rtt: 64,
      op_queue_words: 8,
      build_id: {RELEASE_ID, 16'h0108}
  };

  localparam lps_cfg_t LPS_CFG_CIOQ8 = '{
      ports: 8,
      classes: 4,
      engines: 2,
      ring_depth: 128,
      grant_delay: 64,
      xbar_rows: 128,
      max_rtt: 64,
      op_queue_words: 8,
      build_id: {RELEASE_ID, 16'h0208}
  };

  localparam lps_cfg_t LPS_CFG_FORMAL = '{
      ports: 4,
      classes: 2,
      engines: 1,
      ring_depth: 128,
      grant_delay: 64,
      xbar_rows: 128,
      max_rtt: 64,
      op_queue_words: 8,
      build_id: {RELEASE_ID, 16'h0104}
  };

  // ===========================================================================
  // Fixed field widths
  // ===========================================================================

  localparam int unsigned PORT_W = 6;  // port index in words and records
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned VOQ_W = PORT_W + CLASS_W;  // {output, class}
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned POS_W = 7;  // history ring position
  localparam int unsigned COUNT_W = 9;  // image count I and in-flight N
  localparam int unsigned COUNT_MAX = 511;
  localparam int unsigned RTT_W = 7;  // R and r, 0 to 127
  localparam int unsigned DELAY_W = 6;  // per-port delay, 0 to 63
  localparam int unsigned QUANTUM_W = 4;
  localparam int unsigned CREDIT_W = 8;  // 0 to 128
  localparam int unsigned SLOT_W = 16;  // free-running slot number
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned SLOT_CYCLES = 8;

  // clk edges from the release of rst_n to the release of the core (lps_reset)
  localparam int unsigned RESET_STAGES = 2;

  localparam int unsigned WORD_W = 64;
  localparam int unsigned CRC_W = 16;

  // ===========================================================================
  // Slot phases
  // ===========================================================================

  localparam logic [PHASE_W-1:0] PH_RX_SAMPLE = 3'd0;  // link words sampled
  localparam logic [PHASE_W-1:0] PH_RX_OPS = 3'd2;  // decoded word ops valid
  localparam logic [PHASE_W-1:0] PH_COMMIT_A = 3'd3;  // engine A validation
  localparam logic [PHASE_W-1:0] PH_SAMPLE_A = 3'd4;  // engine A request sampling
  localparam logic [PHASE_W-1:0] PH_COMMIT_B = 3'd7;  // engine B validation
  localparam logic [PHASE_W-1:0] PH_SAMPLE_B = 3'd0;  // engine B request sampling
  localparam logic [PHASE_W-1:0] PH_TX_DRIVE = 3'd0;  // grant words on tx ports

  // slots from the sampling slot of a matching to the departure of its grant
  // word at delay 0
  localparam int unsigned INTERNAL_LATENCY = 2;

  // ===========================================================================
  // Control words
  // ===========================================================================

  typedef struct packed {
    logic [PORT_W-1:0]  out_port;
    logic [CLASS_W-1:0] tclass;
  } lps_arrival_t;

  // ingress control word, line card to scheduler
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;           // 63:56
    logic [1:0]         arr_count;     // 55:54
    lps_arrival_t       arr0;          // 53:46
    lps_arrival_t       arr1;          // 45:38
    logic [COUNT_W-1:0] snap_count;    // 37:29
    logic [2:0]         status;        // 28:26
    logic [7:0]         egress_fc;     // 25:18
    logic               egress_empty;  // 17
    logic               marker_echo;   // 16
    logic [CRC_W-1:0]   crc;           // 15:0
  } lps_ingress_word_t;

  // one grant or grant record
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  out_port;
    logic [CLASS_W-1:0] tclass;
  } lps_grant_t;

  localparam int unsigned GRANT_W = $bits(lps_grant_t);

  // grant word, scheduler to line card
  typedef struct packed {
    logic [SEQ_W-1:0] seq;       // 63:56
    logic             marker;    // 55
    lps_grant_t       grant_a;   // 54:46
    lps_grant_t       grant_b;   // 45:37
    logic [20:0]      reserved;  // 36:16
    logic [CRC_W-1:0] crc;       // 15:0
  } lps_grant_word_t;

  // crossbar configuration of one output
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] in_port;
  } lps_xbar_t;

  localparam int unsigned XBAR_W = $bits(lps_xbar_t);

  // ===========================================================================
  // Enums
  // ===========================================================================

  typedef enum logic [2:0] {
    LINK_DOWN    = 3'd0,  // hold after reset or a flap
    LINK_TRAIN   = 3'd1,  // counting consecutive good words
    LINK_MARKER  = 3'd2,  // marker sent, waiting for its echo
    LINK_UP      = 3'd3,  // aligned and in matching
    LINK_RTT_ERR = 3'd4   // measured r out of range
  } lps_link_state_e;

  typedef enum logic [1:0] {
    AUDIT_IDLE  = 2'd0,
    AUDIT_MASK  = 2'd1,  // class masked, waiting out the drain time
    AUDIT_EMPTY = 2'd2   // drain time over, waiting for an empty report
  } lps_audit_state_e;

  // ===========================================================================
  // Unit interface structs
  // ===========================================================================

  // operations of one good ingress word, lps_link_rx to lps_voq_image
  typedef struct packed {
    logic               valid;
    logic [SEQ_W-1:0]   seq;
    logic               res_valid;   // positions res_first to seq resolve
    logic [SEQ_W-1:0]   res_first;
    logic [2:0]         status;
    logic [COUNT_W-1:0] snap_count;
    logic [1:0]         arr_count;
    lps_arrival_t       arr0;
    lps_arrival_t       arr1;
  } lps_rx_ops_t;

  // per-port link view, lps_link_rx to the other units
  typedef struct packed {
    lps_link_state_e    state;
    logic               up;            // state is LINK_UP
    logic               went_down;     // one-cycle pulse at phase PH_RX_OPS
    logic               suspect;
    logic [RTT_W-1:0]   rtt;
    logic [DELAY_W-1:0] delay;
    logic               fc_valid;      // a good word carried flow control
    logic [7:0]         egress_fc;
    logic               egress_empty;
    logic [CLASS_W-1:0] fc_class;      // class of egress_fc, seq[1:0]
    logic               xoff;          // IQ64, from the last good word
    logic               marker_req;    // marker in the next grant word
  } lps_link_t;

  // per-port event pulses counted by lps_csr
  typedef struct packed {
    logic crc_err;
    logic range_err;
    logic seq_err;
    logic link_down;
    logic missed;
    logic ambiguous;
    logic forced_down;
    logic rtt_err;
    logic credit_err;
  } lps_port_events_t;

  // history ring write for one input, lps_grant_tx to lps_voq_image
  typedef struct packed {
    logic             valid;
    logic [POS_W-1:0] pos;
    lps_grant_t       grant_a;
    lps_grant_t       grant_b;
  } lps_ring_wr_t;

  // resolution event of one granted position, lps_voq_image to lps_credit
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  out_port;
    logic [CLASS_W-1:0] tclass;
    logic               missed;
    logic               ambiguous;
  } lps_res_evt_t;

  // image read port of lps_csr
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] in_port;
    logic [VOQ_W-1:0]  voq;
  } lps_img_rd_req_t;

  typedef struct packed {
    logic               valid;
    logic [COUNT_W-1:0] image;
    logic [COUNT_W-1:0] inflight;
  } lps_img_rd_rsp_t;

  // Register access, lps_csr to lps_csr_core. The request and ack bits are
  // kept outside these structs because only they pass through synchronizers,
  // and the operands and response are held stable around them.
  localparam int unsigned CSR_LANES = 3;  // byte lanes with writable fields

  typedef struct packed {
    logic [13:0]            addr;
    logic                   write;
    logic [CSR_LANES*8-1:0] wdata;
    logic [CSR_LANES-1:0]   strb;
  } lps_csr_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } lps_csr_rsp_t;

  // global controls, lps_csr to the core
  typedef struct packed {
    logic                enable;
    logic [RTT_W-1:0]    rtt_max;      // R
    logic [7:0]          up_thresh;
    logic [7:0]          down_thresh;
    logic [7:0]          down_window;
    logic [CREDIT_W-1:0] credit_cap;
  } lps_global_cfg_t;

  // per-port controls, lps_csr to the core
  typedef struct packed {
    logic                      enable;
    logic                      force_down;
    logic [3:1][QUANTUM_W-1:0] quantum;     // output deficit quanta
  } lps_port_cfg_t;

  // per-port status, core to lps_csr
  typedef struct packed {
    lps_link_state_e    state;
    logic               suspect;
    logic [RTT_W-1:0]   rtt;
    logic [DELAY_W-1:0] delay;
    logic               xoff;
    logic [3:0]         audit;
  } lps_port_status_t;

  // ===========================================================================
  // CRC-16 CCITT over word bits 63:16
  // ===========================================================================

  // polynomial 0x1021, initial 0xFFFF, bit 63 first, no reflection, no final
  // XOR
  function automatic logic [CRC_W-1:0] lps_crc16(input logic [WORD_W-1:CRC_W] data);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = 16'hFFFF;
    for (int i = WORD_W - 1; i >= CRC_W; i--) begin
      feedback = crc[15] ^ data[i];
      crc      = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic logic [WORD_W-1:0] lps_seal(input logic [WORD_W-1:CRC_W] body);
    return {body, lps_crc16(body)};
  endfunction

endpackage
