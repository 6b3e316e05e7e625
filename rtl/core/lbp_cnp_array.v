// ============================================================================
// lbp_cnp_array.v : check-node array, one processor per lane
// ============================================================================

module lbp_cnp_array (
    clk,
    rst_n,
    host_cfg_norm_a,
    host_cfg_norm_b,
    sch_valid_rx,
    sch_valid_cn1,
    sch_ctl_cn1,
    sch_valid_cn2,
    sch_ctl_cn2,
    sch_valid_fn,
    sch_valid_out,
    sch_ctl_out,
    emem_slot_valid_rx,
    chk_syn_bit_rx,
    vpu_q8_cn1,
    cnp_r_out
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer MSGS_W     = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam integer LANE_MSG_W = LBP_SLOTS * LBP_MSG_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_n;
  input  wire [LBP_NORM_A_W-1:0]   host_cfg_norm_a;
  input  wire [LBP_NORM_B_W-1:0]   host_cfg_norm_b;
  input  wire                      sch_valid_rx;
  input  wire                      sch_valid_cn1;
  // Only the group bits of the stage control words reach the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [LBP_CTL_W-1:0]      sch_ctl_cn1;
  input  wire                      sch_valid_cn2;
  input  wire [LBP_CTL_W-1:0]      sch_ctl_cn2;
  input  wire                      sch_valid_fn;
  input  wire                      sch_valid_out;
  input  wire [LBP_CTL_W-1:0]      sch_ctl_out;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  input  wire [LBP_LANES-1:0]      chk_syn_bit_rx;
  input  wire [MSGS_W-1:0]         vpu_q8_cn1;
  output wire [MSGS_W-1:0]         cnp_r_out;
  // verilog_format: on

  // ==========================================================================
  // Lanes
  // ==========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_lane
      lbp_cnp u_cnp (
          .clk               (clk),
          .rst_n             (rst_n),
          .host_cfg_norm_a   (host_cfg_norm_a),
          .host_cfg_norm_b   (host_cfg_norm_b),
          .sch_valid_rx      (sch_valid_rx),
          .sch_valid_cn1     (sch_valid_cn1),
          .sch_grp_first_cn1 (sch_ctl_cn1[LBP_CTL_GRP_FIRST]),
          .sch_valid_cn2     (sch_valid_cn2),
          .sch_grp_first_cn2 (sch_ctl_cn2[LBP_CTL_GRP_FIRST]),
          .sch_valid_fn      (sch_valid_fn),
          .sch_valid_out     (sch_valid_out),
          .sch_grp_last_out  (sch_ctl_out[LBP_CTL_GRP_LAST]),
          .emem_slot_valid_rx(emem_slot_valid_rx[lane*LBP_SLOTS+:LBP_SLOTS]),
          .chk_syn_bit_rx    (chk_syn_bit_rx[lane]),
          .vpu_q8_cn1        (vpu_q8_cn1[lane*LANE_MSG_W+:LANE_MSG_W]),
          .cnp_r_out         (cnp_r_out[lane*LANE_MSG_W+:LANE_MSG_W])
      );
    end
  endgenerate

endmodule
