// =============================================================================
// lps_itm_pkg.sv : Lipsia-ITM configuration, cell formats and unit types
// =============================================================================

package lps_itm_pkg;

  import lps_pkg::PORT_W;
  import lps_pkg::CLASS_W;
  import lps_pkg::VOQ_W;
  import lps_pkg::SEQ_W;
  import lps_pkg::COUNT_W;
  import lps_pkg::CRC_W;
  import lps_pkg::BUILD_TAG;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // the card is versioned apart from the scheduler
  localparam logic [3:0] ITM_VERSION_MAJOR = 4'd0;
  localparam logic [3:0] ITM_VERSION_MINOR = 4'd1;
  localparam logic [15:0] ITM_RELEASE_ID = {BUILD_TAG, ITM_VERSION_MAJOR, ITM_VERSION_MINOR};

  typedef struct packed {
    int unsigned outputs;       // fabric outputs served, VOQs are outputs x classes
    int unsigned classes;
    int unsigned grants;        // grants per grant word and cells per slot
    int unsigned axi_data_w;    // DRAM data width in bits
    int unsigned pages;         // DRAM pages the link RAM holds
    int unsigned head_cells;    // head cache entries
    int unsigned wbuf_cells;    // write buffer cells, also writes outstanding
    int unsigned record_depth;  // arrival record queue entries
    int unsigned delay_rows;    // grant delay line rows
    int unsigned build_id;      // value of the BUILD_ID register
  } lps_itm_cfg_t;

  localparam lps_itm_cfg_t LPS_ITM_CFG_IQ = '{
      outputs: 64,
      classes: 4,
      grants: 1,
      axi_data_w: 512,
      pages: 16384,
      head_cells: 128,
      wbuf_cells: 64,
      record_depth: 128,
      delay_rows: 64,
      build_id: {ITM_RELEASE_ID, 16'h4164}
  };

  localparam lps_itm_cfg_t LPS_ITM_CFG_CIOQ2 = '{
      outputs: 64,
      classes: 4,
      grants: 2,
      axi_data_w: 1024,
      pages: 16384,
      head_cells: 128,
      wbuf_cells: 64,
      record_depth: 128,
      delay_rows: 64,
      build_id: {ITM_RELEASE_ID, 16'h4264}
  };

  // test configurations of the same RTL, not shipped
  localparam lps_itm_cfg_t LPS_ITM_CFG_IQ8 = '{
      outputs: 8,
      classes: 4,
      grants: 1,
      axi_data_w: 512,
      pages: 64,
      head_cells: 64,
      wbuf_cells: 8,
      record_depth: 32,
      delay_rows: 64,
      build_id: {ITM_RELEASE_ID, 16'h4108}
  };

  localparam lps_itm_cfg_t LPS_ITM_CFG_CIOQ8 = '{
      outputs: 8,
      classes: 4,
      grants: 2,
      axi_data_w: 1024,
      pages: 64,
      head_cells: 64,
      wbuf_cells: 8,
      record_depth: 32,
      delay_rows: 64,
      build_id: {ITM_RELEASE_ID, 16'h4208}
  };

  // ===========================================================================
  // Fixed sizes
  // ===========================================================================

  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned CELL_W = CELL_BYTES * 8;
  localparam int unsigned HDR_BYTES = 16;
  localparam int unsigned HDR_W = HDR_BYTES * 8;
  localparam int unsigned PAYLOAD_BYTES = CELL_BYTES - HDR_BYTES;  // 240
  localparam int unsigned SEG_HDR_BYTES = 4;
  localparam int unsigned SEG_DATA_MAX = PAYLOAD_BYTES - SEG_HDR_BYTES;  // 236
  localparam int unsigned MIN_FREE = SEG_HDR_BYTES + 1;  // a cell with less free is closed
  localparam int unsigned FILL_W = 8;  // payload bytes used, 0 to 240

  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEAT_W = BEAT_BYTES * 8;
  localparam int unsigned BEATS_PER_CELL = CELL_BYTES / BEAT_BYTES;  // cell port beats
  localparam int unsigned BYTES_W = 7;  // 0 to 64 bytes of a beat
  localparam int unsigned EMPTY_W = 6;

  localparam int unsigned PKT_LEN_W = 14;
  localparam int unsigned PKT_LEN_MIN = 64;
  localparam int unsigned PKT_LEN_MAX = 9216;
  localparam int unsigned PKT_CELLS_MAX = (PKT_LEN_MAX + SEG_DATA_MAX - 1) / SEG_DATA_MAX;  // 40
  localparam int unsigned PKT_CELLS_W = 6;
  localparam int unsigned PKT_PAGES_W = 2;  // 0 to 3 pages per packet

  localparam int unsigned CELL_SEQ_W = 16;
  localparam int unsigned PAGE_CELLS = 16;
  localparam int unsigned CELL_IDX_W = 4;
  localparam int unsigned PAGE_W = 14;  // page index, up to 16,384 pages
  localparam int unsigned PAGES_W = PAGE_W + 1;  // page counts, 0 to 16,384
  localparam int unsigned CELLS_W = PAGE_W + CELL_IDX_W + 1;  // cell counts per VOQ
  localparam int unsigned PAGE_BYTES = PAGE_CELLS * CELL_BYTES;  // 4 KB

  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 4;
  localparam logic [AXI_ID_W-1:0] AXI_WRITE_ID = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] AXI_READ_ID = AXI_ID_W'(1);
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  localparam int unsigned GRANT_DELAY_W = 6;  // grant delay D in slots
  localparam int unsigned DELAY_MIN = 4;
  localparam int unsigned DELAY_MAX = 48;
  localparam int unsigned DELAY_RESET = 24;

  localparam int unsigned TIMEOUT_W = 16;  // flush timeout in slots
  localparam int unsigned ALPHA_W = 4;  // alpha code a, alpha = 2^a / 16
  localparam int unsigned ALPHA_MAX = 8;
  localparam int unsigned WITHHOLD_SLOTS = 256;  // ingress words withheld at a loss of lock
  localparam int unsigned SNAP_MAX = 511;

  // ===========================================================================
  // Slot phases
  // ===========================================================================

  // Every unit runs from the same slot timer. The grant word for slot t+1 is
  // processed in slot t, so its departures, snapshot and records are settled
  // before the ingress word and the cells leave in phase 0 of slot t+1.
  localparam logic [2:0] PH_GRANT_SAMPLE = 3'd0;  // grant word sampled, ingress word out
  localparam logic [2:0] PH_PENDING = 3'd2;  // grants of the received word are pending
  localparam logic [2:0] PH_DEPART_A = 3'd3;  // grant A of the processed word resolved
  localparam logic [2:0] PH_DEPART_B = 3'd4;  // grant B of the processed word resolved
  localparam logic [2:0] PH_ANNOUNCE = 3'd5;  // snapshot taken, records popped
  localparam logic [2:0] PH_EGRESS = 3'd6;  // egress status sampled
  localparam logic [2:0] PH_CELL_B = 3'd4;  // first beat of cell B on the cell port

  // ===========================================================================
  // Packet input
  // ===========================================================================

  typedef struct packed {
    logic [PORT_W-1:0]    out_port;
    logic [CLASS_W-1:0]   tclass;
    logic [PKT_LEN_W-1:0] length;
  } lps_itm_meta_t;

  // one beat of the packet port, valid and ready outside
  typedef struct packed {
    logic [BEAT_W-1:0]  data;   // byte i in bits 8i+7:8i
    logic               sop;
    logic               eop;
    logic [EMPTY_W-1:0] empty;  // unused bytes of the end beat
    logic               err;    // end beat only
    lps_itm_meta_t      meta;   // start beat only
  } lps_itm_pkt_beat_t;

  // ===========================================================================
  // Cell and segment formats
  // ===========================================================================

  // cell bytes 15:0, byte i in bits 8i+7:8i
  typedef struct packed {
    logic [72:0]           reserved;
    logic                  null_cell;
    logic [PORT_W-1:0]     source;
    logic [PORT_W-1:0]     out_port;
    logic [CLASS_W-1:0]    tclass;
    logic [CELL_SEQ_W-1:0] seq;
    logic [FILL_W-1:0]     used;       // payload bytes used, segment headers included
    logic [CRC_W-1:0]      crc;        // CRC-16 over bits 127:16
  } lps_itm_cell_hdr_t;

  // first four bytes of every segment
  typedef struct packed {
    logic [1:0]           reserved_high;
    logic [PKT_LEN_W-1:0] pkt_len;        // first segment only
    logic [4:0]           reserved_low;
    logic                 aborted;
    logic                 last;
    logic                 first;
    logic [FILL_W-1:0]    length;         // data bytes of this segment
  } lps_itm_seg_hdr_t;

  // ===========================================================================
  // AXI4 channels
  // ===========================================================================

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } lps_itm_axi_a_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } lps_itm_axi_w512_t;

  typedef struct packed {
    logic [1023:0] data;
    logic [127:0]  strb;
    logic          last;
  } lps_itm_axi_w1024_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } lps_itm_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [511:0]        data;
    logic [1:0]          resp;
    logic                last;
  } lps_itm_axi_r512_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1023:0]       data;
    logic [1:0]          resp;
    logic                last;
  } lps_itm_axi_r1024_t;

  // ===========================================================================
  // Unit interfaces
  // ===========================================================================

  // admitted packet beat, lps_itm_rx to lps_itm_pack
  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic                   sop;
    logic                   eop;
    logic [BYTES_W-1:0]     bytes;    // bytes of this beat to pack, 0 to 64
    logic                   aborted;  // end beat of an aborted packet
    logic [VOQ_W-1:0]       voq;      // {output, class}
    logic [PKT_LEN_W-1:0]   length;   // length field of the start beat
    logic [PKT_CELLS_W-1:0] cells;    // cells reserved at admission
    logic [PKT_PAGES_W-1:0] pages;    // pages reserved at admission
  } lps_itm_pack_beat_t;

  // admission query, lps_itm_rx to lps_itm_qm, answered one cycle later
  typedef struct packed {
    logic                   valid;
    logic [VOQ_W-1:0]       voq;
    logic [PKT_CELLS_W-1:0] cells;
    logic [PKT_PAGES_W-1:0] pages;
  } lps_itm_adm_req_t;

  typedef struct packed {
    logic valid;
    logic admit;
  } lps_itm_adm_rsp_t;

  // cell events of lps_itm_pack to lps_itm_qm
  typedef struct packed {
    logic                   open_valid;   // a cell of voq opened
    logic [VOQ_W-1:0]       open_voq;
    logic                   end_valid;    // end beat packed, unused reservation returned
    logic [VOQ_W-1:0]       end_voq;
    logic [PKT_CELLS_W-1:0] end_cells;
    logic [PKT_PAGES_W-1:0] end_pages;
    logic                   close_valid;  // cell handed to lps_itm_dram, address wanted
    logic [VOQ_W-1:0]       close_voq;
  } lps_itm_pack_evt_t;

  // DRAM location of one cell
  typedef struct packed {
    logic [PAGE_W-1:0]     page;
    logic [CELL_IDX_W-1:0] index;
  } lps_itm_loc_t;

  // write descriptor, lps_itm_qm to lps_itm_dram, in close order
  typedef struct packed {
    logic [VOQ_W-1:0] voq;
    lps_itm_loc_t     loc;
  } lps_itm_wdesc_t;

  // write response, lps_itm_dram to lps_itm_qm, in close order
  typedef struct packed {
    logic             valid;
    logic [VOQ_W-1:0] voq;
    logic             err;
  } lps_itm_wdone_t;

  // arrival record queue head, lps_itm_qm to lps_itm_link
  typedef struct packed {
    logic             valid;
    logic [VOQ_W-1:0] voq;
  } lps_itm_record_t;

  // fetch location request and answer, lps_itm_fetch and lps_itm_qm
  typedef struct packed {
    logic             valid;
    logic [VOQ_W-1:0] voq;
  } lps_itm_voq_req_t;

  typedef struct packed {
    logic             valid;
    logic [VOQ_W-1:0] voq;
    lps_itm_loc_t     loc;
  } lps_itm_floc_t;

  // DRAM read, lps_itm_fetch to lps_itm_dram, and the landed cell back
  localparam int unsigned TAG_W = 8;  // head cache entry

  typedef struct packed {
    lps_itm_loc_t     loc;
    logic [TAG_W-1:0] tag;
  } lps_itm_rd_req_t;

  typedef struct packed {
    logic              valid;
    logic [TAG_W-1:0]  tag;
    logic              err;
    logic [CELL_W-1:0] data;
  } lps_itm_rd_cell_t;

  // grant of a word, lps_itm_link to lps_itm_fetch
  typedef struct packed {
    logic             valid;
    logic [VOQ_W-1:0] voq;
  } lps_itm_grant_t;

  // outcome of one processed grant
  typedef enum logic [1:0] {
    DEPART_NONE    = 2'd0,  // no grant
    DEPART_LANDED  = 2'd1,  // first fetched cell has landed, header still to check
    DEPART_LATE    = 2'd2,
    DEPART_PHANTOM = 2'd3
  } lps_itm_depart_e;

  // departure decision, lps_itm_fetch to lps_itm_tx
  typedef struct packed {
    lps_itm_depart_e  outcome;
    logic [VOQ_W-1:0] voq;
    logic [TAG_W-1:0] tag;      // head cache entry of a landed cell
    logic             err;      // read response error of that entry
    lps_itm_loc_t     loc;
  } lps_itm_depart_t;

  // cell release, lps_itm_tx to lps_itm_qm, at the departure of a cell or
  // the discard of a bad one
  typedef struct packed {
    logic              valid;
    logic [VOQ_W-1:0]  voq;
    logic              page_free;  // last cell of its page
    logic [PAGE_W-1:0] page;
  } lps_itm_release_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  // settings, lps_itm_csr to the core units
  typedef struct packed {
    logic                     enable;
    logic [GRANT_DELAY_W-1:0] grant_delay;
    logic [TIMEOUT_W-1:0]     flush_timeout;
    logic [7:0]               bucket_rate;    // slots per token
    logic [7:0]               bucket_depth;
    logic [AXI_ADDR_W-1:12]   dram_base;
    logic [PAGES_W-1:0]       dram_pages;
    logic [PAGES_W-1:0]       adm_reserve;
    logic [3:0][CELLS_W-1:0]  adm_cap;
    logic [3:0][ALPHA_W-1:0]  adm_alpha;
    logic [7:0]               lock_loss;      // bad seq words to lose lock
  } lps_itm_settings_t;

  // status, core units to lps_itm_csr
  typedef struct packed {
    logic               ready;        // free list built
    logic               building;
    logic               locked;
    logic               withholding;
    logic [PAGES_W-1:0] free_pages;
  } lps_itm_status_t;

  // per-cycle event counts, core units to lps_itm_csr
  typedef struct packed {
    logic                 pkt_accepted;
    logic                 drop_meta;
    logic                 drop_not_ready;
    logic                 drop_admission;
    logic                 aborted;
    logic                 cell_closed;
    logic                 early_close;
    logic [1:0]           cell_announced;
    logic [1:0]           cell_departed;
    logic [1:0]           null_late;
    logic [1:0]           null_phantom;
    logic [1:0]           null_read_err;
    logic                 grant_crc;
    logic                 grant_seq;
    logic                 grant_missing;
    logic                 lock_lost;
    logic                 dram_write_err;
    logic                 dram_read_err;
    logic                 cell_written;
    logic [CLASS_W-1:0]   pkt_class;       // start beat of the packet
    logic [PKT_LEN_W-1:0] pkt_length;      // accepted or dropped here
  } lps_itm_events_t;

  // VOQ status window read, lps_itm_csr to lps_itm_qm and lps_itm_fetch
  typedef struct packed {
    logic             valid;
    logic [VOQ_W-1:0] voq;
  } lps_itm_voq_rd_req_t;

  typedef struct packed {
    logic               valid;
    logic [CELLS_W-1:0] cells;  // cells held or claimed
    logic [PAGES_W-1:0] pages;  // pages held
  } lps_itm_voq_rd_rsp_t;

  // register access, APB side to core side of lps_itm_csr
  typedef struct packed {
    logic [11:0] addr;
    logic        write;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } lps_itm_csr_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } lps_itm_csr_rsp_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // CRC-16 CCITT of the cell header, bits 127:16 with bit 127 first, the same
  // polynomial and initial value as the control words
  function automatic logic [CRC_W-1:0] lps_itm_hdr_crc(input logic [HDR_W-1:CRC_W] data);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = 16'hFFFF;
    for (int i = HDR_W - 1; i >= CRC_W; i--) begin
      feedback = crc[15] ^ data[i];
      crc      = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic lps_itm_cell_hdr_t lps_itm_hdr_seal(input lps_itm_cell_hdr_t header);
    lps_itm_cell_hdr_t sealed;
    sealed     = header;
    sealed.crc = lps_itm_hdr_crc(header[HDR_W-1:CRC_W]);
    return sealed;
  endfunction

  // cells a packet can open at most, ceil(length / 236), as a ladder of
  // compares to keep the divide out of the admission path
  function automatic logic [PKT_CELLS_W-1:0] lps_itm_pkt_cells(input logic [PKT_LEN_W-1:0] length);
    logic [PKT_CELLS_W-1:0] cells;
    cells = '0;
    for (int k = 0; k < PKT_CELLS_MAX; k++) begin
      if (32'(length) > k * SEG_DATA_MAX) cells = cells + 1'b1;
    end
    return cells;
  endfunction

  // new pages those cells can need at most, ceil(cells / 16)
  function automatic logic [PKT_PAGES_W-1:0] lps_itm_pkt_pages(input logic [PKT_CELLS_W-1:0] cells);
    return PKT_PAGES_W'(32'(cells > 0) + 32'(cells > 16) + 32'(cells > 32));
  endfunction

endpackage
