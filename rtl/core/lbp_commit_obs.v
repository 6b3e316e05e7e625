// ============================================================================
// lbp_commit_obs.v : observable flip accumulation over the sweep
// ============================================================================

module lbp_commit_obs (
    clk,
    rst_n,
    obs_clear,
    obs_valid_x1,
    obs_all_x1,
    obs_mask_x1,
    obs_flags_x1,
    obs_best_x1,
    obs_pending,
    obs_flips
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer POSITIONS = LBP_SWEEP_VARS;
  localparam integer GROUP = 8;
  localparam integer GROUPS = POSITIONS / GROUP;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire obs_clear;
  input wire obs_valid_x1;
  input wire obs_all_x1;
  input wire [POSITIONS*LBP_OBS-1:0] obs_mask_x1;
  input wire [POSITIONS-1:0] obs_flags_x1;
  input wire [POSITIONS-1:0] obs_best_x1;
  output wire obs_pending;
  output wire [LBP_OBS-1:0] obs_flips;

  // ==========================================================================
  // X1: select and first three tree levels
  // ==========================================================================
  // A position flips its observables when its best bit is set and it is
  // committed, which the last window of a job does for every position.
  reg     [GROUPS*LBP_OBS-1:0] obs_group_x1;
  reg     [GROUPS*LBP_OBS-1:0] obs_group_x2;
  reg                          obs_valid_x2;
  reg     [       LBP_OBS-1:0] obs_flips_q;
  reg     [       LBP_OBS-1:0] obs_step_x2;
  wire    [     POSITIONS-1:0] obs_take_x1;
  integer                      group_index;
  integer                      member_index;
  integer                      position;

  assign obs_take_x1 = obs_best_x1 & (obs_flags_x1 | {POSITIONS{obs_all_x1}});

  always @(*) begin
    obs_group_x1 = {GROUPS * LBP_OBS{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      for (member_index = 0; member_index < GROUP; member_index = member_index + 1) begin
        position = group_index * GROUP + member_index;
        obs_group_x1[group_index*LBP_OBS+:LBP_OBS] = obs_group_x1[group_index*LBP_OBS+:LBP_OBS] ^
            ({LBP_OBS{obs_take_x1[position]}} & obs_mask_x1[position*LBP_OBS+:LBP_OBS]);
      end
    end
  end

  always @(posedge clk) begin
    if (obs_valid_x1) begin
      obs_group_x2 <= obs_group_x1;
    end
  end

  // ==========================================================================
  // X2: last three levels and accumulation
  // ==========================================================================
  always @(*) begin
    obs_step_x2 = {LBP_OBS{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      obs_step_x2 = obs_step_x2 ^ obs_group_x2[group_index*LBP_OBS+:LBP_OBS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_valid_x2 <= 1'b0;
      obs_flips_q  <= {LBP_OBS{1'b0}};
    end else begin
      obs_valid_x2 <= obs_valid_x1;
      if (obs_clear) begin
        obs_flips_q <= {LBP_OBS{1'b0}};
      end else if (obs_valid_x2) begin
        obs_flips_q <= obs_flips_q ^ obs_step_x2;
      end
    end
  end

  assign obs_pending = obs_valid_x1 | obs_valid_x2;
  assign obs_flips   = obs_flips_q;

endmodule
