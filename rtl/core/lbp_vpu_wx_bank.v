// ============================================================================
// lbp_vpu_wx_bank.v : write crossbar select of one posterior bank
// ============================================================================

module lbp_vpu_wx_bank (
    plane_step,
    source_lane,
    bank_step
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEP_W = LBP_MSG_W + 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire [LBP_LANES*STEP_W-1:0] plane_step;
  input wire [LBP_LANE_W-1:0] source_lane;
  output wire [STEP_W-1:0] bank_step;

  assign bank_step = plane_step[source_lane*STEP_W+:STEP_W];

endmodule
