// =============================================================================
// lps_pnr_units.sv : 8-port configurations for unit layout
// =============================================================================

// =============================================================================
// Matching engine A, IQ8
// =============================================================================

module lps_match_iq8
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_IQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic       [PHASE_W-1:0]                     phase,
    input  logic       [ SLOT_W-1:0]                     slot,
    input  logic       [      P-1:0][      P-1:0]        req_full,
    input  logic       [      P-1:0][      P-1:0]        req_first,
    input  logic       [CLASS_W-1:0][      P-1:0][P-1:0] req_class,
    input  logic       [      P-1:0][      P-1:0][C-1:0] nonempty,
    input  logic       [      P-1:0][      C-1:0]        credit_ok,
    output lps_grant_t [      P-1:0]                     accept,
    output lps_grant_t [      P-1:0]                     commit,
    output lps_xbar_t  [      P-1:0]                     commit_xbar,
    output logic       [      P-1:0][CLASS_W-1:0]        commit_class,
    output logic                                         commit_strobe
);

  lps_match #(
      .CFG   (CFG),
      .ENGINE(0)
  ) u_match (
      .*
  );

endmodule

// =============================================================================
// Matching engine B, CIOQ8
// =============================================================================

module lps_match_cioq8
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_CIOQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic       [PHASE_W-1:0]                     phase,
    input  logic       [ SLOT_W-1:0]                     slot,
    input  logic       [      P-1:0][      P-1:0]        req_full,
    input  logic       [      P-1:0][      P-1:0]        req_first,
    input  logic       [CLASS_W-1:0][      P-1:0][P-1:0] req_class,
    input  logic       [      P-1:0][      P-1:0][C-1:0] nonempty,
    input  logic       [      P-1:0][      C-1:0]        credit_ok,
    output lps_grant_t [      P-1:0]                     accept,
    output lps_grant_t [      P-1:0]                     commit,
    output lps_xbar_t  [      P-1:0]                     commit_xbar,
    output logic       [      P-1:0][CLASS_W-1:0]        commit_class,
    output logic                                         commit_strobe
);

  lps_match #(
      .CFG   (CFG),
      .ENGINE(1)
  ) u_match (
      .*
  );

endmodule

// =============================================================================
// Request generation, IQ8
// =============================================================================

module lps_req_iq8
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_IQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic            [PHASE_W-1:0]                     phase,
    input  lps_global_cfg_t                                   global_cfg,
    input  lps_port_cfg_t   [      P-1:0]                     port_cfg,
    input  lps_link_t       [      P-1:0]                     link,
    input  logic            [      P-1:0][P-1:0][      C-1:0] nonempty,
    input  logic            [      P-1:0][C-1:0]              class_ok,
    input  lps_xbar_t       [      E-1:0][P-1:0]              commit_xbar,
    input  logic            [      E-1:0][P-1:0][CLASS_W-1:0] commit_class,
    output logic            [      P-1:0][P-1:0]              req_full,
    output logic            [      P-1:0][P-1:0]              req_first,
    output logic            [CLASS_W-1:0][P-1:0][      P-1:0] req_class
);

  lps_req #(
      .CFG(CFG)
  ) u_req (
      .*
  );

endmodule

// =============================================================================
// Request generation, CIOQ8
// =============================================================================

module lps_req_cioq8
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_CIOQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic            [PHASE_W-1:0]                     phase,
    input  lps_global_cfg_t                                   global_cfg,
    input  lps_port_cfg_t   [      P-1:0]                     port_cfg,
    input  lps_link_t       [      P-1:0]                     link,
    input  logic            [      P-1:0][P-1:0][      C-1:0] nonempty,
    input  logic            [      P-1:0][C-1:0]              class_ok,
    input  lps_xbar_t       [      E-1:0][P-1:0]              commit_xbar,
    input  logic            [      E-1:0][P-1:0][CLASS_W-1:0] commit_class,
    output logic            [      P-1:0][P-1:0]              req_full,
    output logic            [      P-1:0][P-1:0]              req_first,
    output logic            [CLASS_W-1:0][P-1:0][      P-1:0] req_class
);

  lps_req #(
      .CFG(CFG)
  ) u_req (
      .*
  );

endmodule

// =============================================================================
// Flow control with XOFF, IQ8
// =============================================================================

module lps_credit_iq8
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_IQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic            [PHASE_W-1:0]                      phase,
    input  lps_link_t       [      P-1:0]                      link,
    input  lps_global_cfg_t                                    global_cfg,
    input  lps_grant_t      [      E-1:0][P-1:0]               commit,
    input  lps_xbar_t       [      E-1:0][P-1:0]               commit_xbar,
    input  lps_res_evt_t    [      P-1:0]                      res_evt,
    input  lps_grant_t      [      E-1:0][P-1:0]               cancelled,
    input  lps_sweep_t                                         sweep,
    output logic            [      P-1:0][C-1:0]               class_ok,
    output logic            [      E-1:0][P-1:0][       C-1:0] credit_ok,
    output logic            [      P-1:0][C-1:0][CREDIT_W-1:0] credit,
    output logic            [      P-1:0][  3:0]               audit,
    output logic            [      P-1:0]                      credit_err
);

  lps_credit #(
      .CFG(CFG)
  ) u_credit (
      .*
  );

endmodule

// =============================================================================
// Credit counters, CIOQ8
// =============================================================================

module lps_credit_cioq8
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_CIOQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic            [PHASE_W-1:0]                      phase,
    input  lps_link_t       [      P-1:0]                      link,
    input  lps_global_cfg_t                                    global_cfg,
    input  lps_grant_t      [      E-1:0][P-1:0]               commit,
    input  lps_xbar_t       [      E-1:0][P-1:0]               commit_xbar,
    input  lps_res_evt_t    [      P-1:0]                      res_evt,
    input  lps_grant_t      [      E-1:0][P-1:0]               cancelled,
    input  lps_sweep_t                                         sweep,
    output logic            [      P-1:0][C-1:0]               class_ok,
    output logic            [      E-1:0][P-1:0][       C-1:0] credit_ok,
    output logic            [      P-1:0][C-1:0][CREDIT_W-1:0] credit,
    output logic            [      P-1:0][  3:0]               audit,
    output logic            [      P-1:0]                      credit_err
);

  lps_credit #(
      .CFG(CFG)
  ) u_credit (
      .*
  );

endmodule

// =============================================================================
// VOQ image, IQ8
// =============================================================================

module lps_voq_image_iq8
  import lps_pkg::*;
  import lps_voq_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_IQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic            [PHASE_W-1:0]               phase,
    input  lps_rx_ops_t     [      P-1:0]               rx_ops,
    input  logic            [      P-1:0]               link_down,
    output logic            [      P-1:0]               queue_full,
    input  lps_ring_wr_t    [      P-1:0]               ring_wr,
    input  lps_grant_t      [      E-1:0][P-1:0]        accept,
    input  lps_grant_t      [      E-1:0][P-1:0]        commit,
    output logic            [      P-1:0][P-1:0][C-1:0] nonempty,
    output lps_res_evt_t    [      P-1:0]               res_evt,
    output lps_sweep_t                                  sweep,
    input  lps_img_rd_req_t                             img_rd_req,
    output lps_img_rd_rsp_t                             img_rd_rsp
);

  lps_voq_image #(
      .CFG(CFG)
  ) u_voq_image (
      .*
  );

endmodule

// =============================================================================
// Register block, IQ8
// =============================================================================

module lps_csr_iq8
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_IQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned C   = CFG.classes
) (
    input  logic                                                pclk,
    input  logic                                                presetn,
    input  logic                                                psel,
    input  logic                                                penable,
    input  logic                                                pwrite,
    input  logic             [       13:0]                      paddr,
    input  logic             [       31:0]                      pwdata,
    input  logic             [        3:0]                      pstrb,
    input  logic             [        2:0]                      pprot,
    output logic             [       31:0]                      prdata,
    output logic                                                pready,
    output logic                                                pslverr,
    output logic                                                irq,
    input  logic                                                clk,
    input  logic                                                rst_n,
    output lps_global_cfg_t                                     global_cfg,
    output lps_port_cfg_t    [      P-1:0]                      port_cfg,
    input  lps_port_status_t [      P-1:0]                      port_status,
    input  lps_port_events_t [      P-1:0]                      port_events,
    input  logic                                                rtt_pending,
    input  logic             [ SLOT_W-1:0]                      slot,
    input  logic             [PHASE_W-1:0]                      phase,
    input  logic             [      P-1:0][C-1:0][CREDIT_W-1:0] credit,
    output lps_img_rd_req_t                                     img_rd_req,
    input  lps_img_rd_rsp_t                                     img_rd_rsp
);

  lps_csr #(
      .CFG(CFG)
  ) u_csr (
      .*
  );

endmodule

// =============================================================================
// Delay lines, IQ8
// =============================================================================

module lps_align_iq8
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_IQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [PHASE_W-1:0]        phase,
    input  logic       [ SLOT_W-1:0]        slot,
    input  lps_grant_t [      E-1:0][P-1:0] commit,
    input  lps_xbar_t  [      E-1:0][P-1:0] commit_xbar,
    input  logic       [      E-1:0]        commit_strobe,
    input  lps_link_t  [      P-1:0]        link,
    input  logic       [  RTT_W-1:0]        rtt_cfg,
    output logic       [  RTT_W-1:0]        rtt_max,
    output logic                            rtt_pending,
    output lps_grant_t [      E-1:0][P-1:0] tx_rec,
    output lps_grant_t [      E-1:0][P-1:0] cancelled,
    output lps_xbar_t  [      E-1:0][P-1:0] xbar_cfg
);

  lps_align #(
      .CFG    (CFG),
      .grant_t(lps_grant_t)
  ) u_align (
      .*
  );

endmodule

// =============================================================================
// Grant words, CIOQ8
// =============================================================================

module lps_grant_tx_cioq8
  import lps_pkg::*;
#(
    localparam lps_cfg_t    CFG = LPS_CFG_CIOQ8,
    localparam int unsigned P   = CFG.ports,
    localparam int unsigned E   = CFG.engines
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic         [PHASE_W-1:0]             phase,
    input  logic         [ SLOT_W-1:0]             slot,
    input  lps_grant_t   [      E-1:0][     P-1:0] tx_rec,
    input  lps_link_t    [      P-1:0]             link,
    output logic         [      P-1:0]             tx_valid,
    output logic         [      P-1:0][WORD_W-1:0] tx_word,
    output lps_ring_wr_t [      P-1:0]             ring_wr
);

  lps_grant_tx #(
      .CFG    (CFG),
      .grant_t(lps_grant_t)
  ) u_grant_tx (
      .*
  );

endmodule
