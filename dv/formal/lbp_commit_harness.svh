// ============================================================================
// lbp_commit_harness.svh : commit unit instance and reset for formal
// ============================================================================

// Included in a formal harness that declares clk, rst_n, sel_found,
// sel_best_unsat and sel_best_weight.

  localparam int WORD_W = 64;
  localparam int WIN_W = 16;
  localparam int JOB_W = 16;
  localparam int LCM_W = 9;
  localparam int INDEX_W = 6;

  // Commit unit inputs
  input logic host_job_start;
  input logic [JOB_W-1:0] host_job_id;
  input logic host_job_dump;
  input logic [LCM_W-1:0] ctx_l_cm;
  input logic leg_win_done;
  input logic [WIN_W-1:0] leg_win_index;
  input logic leg_win_last;
  input logic leg_win_error;
  input logic [LBP_ERR_CODE_W-1:0] leg_win_err_code;
  input logic [LBP_LEG_W-1:0] leg_win_legs;
  input logic [LBP_ITER_CNT_W-1:0] leg_win_iters;
  input logic sch_pass_done;
  input logic sch_pass_abort;
  input logic [LBP_ERR_CODE_W-1:0] sch_abort_code;
  input logic [LBP_SWEEP_VARS*LBP_OBS-1:0] ctx_obs_mask;
  input logic [LBP_SWEEP_VARS-1:0] ctx_commit_flags;
  input logic [WORD_W-1:0] vpu_best_rd_data;
  input logic m_res_tready;

  // Commit unit outputs
  logic cmt_pass_req;
  logic cmt_ctx_busy;
  logic cmt_obs_rd;
  logic [LBP_SWEEP_W-1:0] cmt_obs_step;
  logic [LBP_OBS_GROUPS-1:0] cmt_obs_rd_copies;
  logic [LBP_OBS_GROUPS*LBP_SWEEP_W-1:0] cmt_obs_step_copies;
  logic cmt_best_rd;
  logic cmt_best_rd_dump;
  logic [INDEX_W-1:0] cmt_best_rd_index;
  logic cmt_win_release;
  logic cmt_fold_apply;
  logic cmt_dump_busy;
  logic m_res_tvalid;
  logic [WORD_W-1:0] m_res_tdata;
  logic m_res_tlast;
  logic cmt_win_done;
  logic cmt_win_converged;
  logic cmt_win_failed;
  logic [LBP_LEG_W-1:0] cmt_win_legs;
  logic [LBP_ITER_CNT_W-1:0] cmt_win_iters;
  logic [LBP_OSD_CODE_W-1:0] cmt_win_osd;
  logic cmt_job_done;
  logic cmt_job_error;
  logic [LBP_ERR_CODE_W-1:0] cmt_job_err_code;

  lbp_commit dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_job_start   (host_job_start),
      .host_job_id      (host_job_id),
      .host_job_dump    (host_job_dump),
      .ctx_l_cm         (ctx_l_cm),
      .leg_win_done     (leg_win_done),
      .leg_win_index    (leg_win_index),
      .leg_win_last     (leg_win_last),
      .leg_win_error    (leg_win_error),
      .leg_win_err_code (leg_win_err_code),
      .leg_win_legs     (leg_win_legs),
      .leg_win_iters    (leg_win_iters),
      .leg_win_osd      (LBP_OSD_NOT_RUN),
      .sel_found        (sel_found),
      .sel_best_unsat   (sel_best_unsat),
      .sel_best_weight  (sel_best_weight),
      .cmt_pass_req     (cmt_pass_req),
      .sch_pass_done    (sch_pass_done),
      .sch_pass_abort   (sch_pass_abort),
      .sch_abort_code   (sch_abort_code),
      .cmt_ctx_busy     (cmt_ctx_busy),
      .cmt_obs_rd       (cmt_obs_rd_copies),
      .cmt_obs_step     (cmt_obs_step_copies),
      .ctx_obs_mask     (ctx_obs_mask),
      .ctx_commit_flags (ctx_commit_flags),
      .cmt_best_rd      (cmt_best_rd),
      .cmt_best_rd_dump (cmt_best_rd_dump),
      .cmt_best_rd_index(cmt_best_rd_index),
      .vpu_best_rd_data (vpu_best_rd_data),
      .cmt_win_release  (cmt_win_release),
      .cmt_fold_apply   (cmt_fold_apply),
      .cmt_dump_busy    (cmt_dump_busy),
      .m_res_tvalid     (m_res_tvalid),
      .m_res_tready     (m_res_tready),
      .m_res_tdata      (m_res_tdata),
      .m_res_tlast      (m_res_tlast),
      .cmt_win_done     (cmt_win_done),
      .cmt_win_converged(cmt_win_converged),
      .cmt_win_failed   (cmt_win_failed),
      .cmt_win_legs     (cmt_win_legs),
      .cmt_win_iters    (cmt_win_iters),
      .cmt_win_osd      (cmt_win_osd),
      .cmt_job_done     (cmt_job_done),
      .cmt_job_error    (cmt_job_error),
      .cmt_job_err_code (cmt_job_err_code)
  );

  // The harness reads with the copy of the first observable group
  assign cmt_obs_rd   = cmt_obs_rd_copies[0];
  assign cmt_obs_step = cmt_obs_step_copies[0+:LBP_SWEEP_W];

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);
