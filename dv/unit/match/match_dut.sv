// =============================================================================
// match_dut.sv : lps_match in one test configuration
// =============================================================================

module match_dut
  import lps_pkg::*;
#(
    parameter string CONFIG = "iq8",
    parameter int unsigned ENGINE = 0,
    localparam lps_cfg_t   CFG    = CONFIG == "iq64"  ? LPS_CFG_IQ64  :
                                    CONFIG == "cioq8" ? LPS_CFG_CIOQ8 : LPS_CFG_IQ8,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes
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

  if (CONFIG != "iq8" && CONFIG != "cioq8" && CONFIG != "iq64") begin : g_config
    $error("match_dut: unknown CONFIG %s", CONFIG);
  end

  lps_match #(
      .CFG   (CFG),
      .ENGINE(ENGINE)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .slot         (slot),
      .req_full     (req_full),
      .req_first    (req_first),
      .req_class    (req_class),
      .nonempty     (nonempty),
      .credit_ok    (credit_ok),
      .accept       (accept),
      .commit       (commit),
      .commit_xbar  (commit_xbar),
      .commit_class (commit_class),
      .commit_strobe(commit_strobe)
  );

endmodule
