// ============================================================================
// lbp_commit.v : commit, observable flips and result stream
// ============================================================================

module lbp_commit (
    clk,
    rst_n,
    host_job_start,
    host_job_id,
    host_job_dump,
    ctx_l_cm,
    leg_win_done,
    leg_win_index,
    leg_win_last,
    leg_win_error,
    leg_win_err_code,
    leg_win_legs,
    leg_win_iters,
    leg_win_osd,
    sel_found,
    sel_best_unsat,
    sel_best_weight,
    cmt_pass_req,
    sch_pass_done,
    sch_pass_abort,
    sch_abort_code,
    cmt_ctx_busy,
    cmt_obs_rd,
    cmt_obs_step,
    ctx_obs_mask,
    ctx_commit_flags,
    cmt_best_rd,
    cmt_best_rd_dump,
    cmt_best_rd_index,
    vpu_best_rd_data,
    cmt_win_release,
    cmt_fold_apply,
    cmt_dump_busy,
    m_res_tvalid,
    m_res_tready,
    m_res_tdata,
    m_res_tlast,
    cmt_win_done,
    cmt_win_converged,
    cmt_win_failed,
    cmt_win_legs,
    cmt_win_iters,
    cmt_win_osd,
    cmt_job_done,
    cmt_job_error,
    cmt_job_err_code
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Widths and encodings
  // ==========================================================================
  localparam integer WORD_W = 64;
  localparam integer WIN_W = 16;
  localparam integer JOB_W = 16;
  localparam integer LCM_W = 9;
  localparam integer INDEX_W = 6;
  localparam integer FIELD_BEATS = 3;
  localparam integer REC_W = 7;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_COUNT_W = 3;
  localparam integer FIFO_W = WORD_W + 1;

  localparam integer STEP_LAST_I = LBP_SWEEP_STEPS - 1;
  localparam integer FIELDS_LAST_I = FIELD_BEATS - 1;
  localparam integer DUMP_LAST_I = FIELD_BEATS + LBP_SWEEP_STEPS - 1;

  localparam [LBP_SWEEP_W-1:0] STEP_ONE = 1;
  localparam [LBP_SWEEP_W-1:0] STEP_LAST = STEP_LAST_I[LBP_SWEEP_W-1:0];
  localparam [REC_W-1:0] REC_ONE = 1;
  localparam [REC_W-1:0] REC_FIELDS_LAST = FIELDS_LAST_I[REC_W-1:0];
  localparam [REC_W-1:0] REC_DUMP_LAST = DUMP_LAST_I[REC_W-1:0];
  localparam [INDEX_W-1:0] DUMP_FIRST = FIELD_BEATS[INDEX_W-1:0];
  localparam [FIFO_COUNT_W:0] FIFO_ROOM = FIFO_DEPTH[FIFO_COUNT_W:0];

  // Record stage states
  localparam [1:0] REC_IDLE = 2'd0;
  localparam [1:0] REC_EMIT = 2'd1;
  localparam [1:0] REC_END = 2'd2;

  // Beat sources
  localparam [1:0] SRC_BEAT0 = 2'd0;
  localparam [1:0] SRC_BEAT1 = 2'd1;
  localparam [1:0] SRC_BEAT2 = 2'd2;
  localparam [1:0] SRC_DUMP = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire host_job_start;
  input wire [JOB_W-1:0] host_job_id;
  input wire host_job_dump;
  input wire [LCM_W-1:0] ctx_l_cm;
  input wire leg_win_done;
  input wire [WIN_W-1:0] leg_win_index;
  input wire leg_win_last;
  input wire leg_win_error;
  input wire [LBP_ERR_CODE_W-1:0] leg_win_err_code;
  input wire [LBP_LEG_W-1:0] leg_win_legs;
  input wire [LBP_ITER_CNT_W-1:0] leg_win_iters;
  input wire [LBP_OSD_CODE_W-1:0] leg_win_osd;
  input wire [LBP_LEG_W-1:0] sel_found;
  input wire [LBP_UNSAT_W-1:0] sel_best_unsat;
  input wire [LBP_WEIGHT_W-1:0] sel_best_weight;
  output wire cmt_pass_req;
  input wire sch_pass_done;
  input wire sch_pass_abort;
  input wire [LBP_ERR_CODE_W-1:0] sch_abort_code;
  output wire cmt_ctx_busy;
  output wire [LBP_OBS_GROUPS-1:0] cmt_obs_rd;
  output wire [LBP_OBS_GROUPS*LBP_SWEEP_W-1:0] cmt_obs_step;
  input wire [LBP_SWEEP_VARS*LBP_OBS-1:0] ctx_obs_mask;
  input wire [LBP_SWEEP_VARS-1:0] ctx_commit_flags;
  output wire cmt_best_rd;
  output wire cmt_best_rd_dump;
  output wire [INDEX_W-1:0] cmt_best_rd_index;
  input wire [WORD_W-1:0] vpu_best_rd_data;
  output wire cmt_win_release;
  output wire cmt_fold_apply;
  output wire cmt_dump_busy;
  output wire m_res_tvalid;
  input wire m_res_tready;
  output wire [WORD_W-1:0] m_res_tdata;
  output wire m_res_tlast;
  output wire cmt_win_done;
  output wire cmt_win_converged;
  output wire cmt_win_failed;
  output wire [LBP_LEG_W-1:0] cmt_win_legs;
  output wire [LBP_ITER_CNT_W-1:0] cmt_win_iters;
  output wire [LBP_OSD_CODE_W-1:0] cmt_win_osd;
  output wire cmt_job_done;
  output wire cmt_job_error;
  output wire [LBP_ERR_CODE_W-1:0] cmt_job_err_code;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Job
  reg  [         JOB_W-1:0] cmt_job_id_q;
  reg                       cmt_job_dump_q;

  // Window in commit
  reg                       cmt_front_valid_q;
  reg                       cmt_front_error_q;
  reg                       cmt_front_last_q;
  reg  [         WIN_W-1:0] cmt_front_index_q;
  reg  [LBP_ERR_CODE_W-1:0] cmt_front_code_q;
  reg  [     LBP_LEG_W-1:0] cmt_front_legs_q;
  reg  [LBP_ITER_CNT_W-1:0] cmt_front_iters_q;
  reg  [LBP_OSD_CODE_W-1:0] cmt_front_osd_q;
  reg  [     LBP_LEG_W-1:0] cmt_front_found_q;
  reg  [   LBP_UNSAT_W-1:0] cmt_front_unsat_q;
  reg  [  LBP_WEIGHT_W-1:0] cmt_front_weight_q;
  reg                       cmt_pass_req_q;
  reg                       cmt_pass_wait_q;
  reg                       cmt_pass_ran_q;
  reg                       cmt_sweep_on_q;
  reg  [   LBP_SWEEP_W-1:0] cmt_sweep_step_q;
  reg                       cmt_sweep_on_next;
  reg  [   LBP_SWEEP_W-1:0] cmt_sweep_step_next;
  reg                       cmt_obs_valid_x1;
  wire                      cmt_accept;
  wire                      cmt_pass_needed;
  wire                      cmt_pass_end;
  wire                      cmt_pass_abort;
  wire                      cmt_obs_pending;
  wire [       LBP_OBS-1:0] cmt_flips;
  wire                      cmt_front_done;
  wire                      cmt_handoff;

  // Record
  reg  [               1:0] cmt_rec_state_q;
  reg  [        WORD_W-1:0] cmt_rec_beat0_q;
  reg  [        WORD_W-1:0] cmt_rec_beat1_q;
  reg  [        WORD_W-1:0] cmt_rec_beat2_q;
  reg  [        WORD_W-1:0] cmt_rec_beat0_next;
  reg  [        WORD_W-1:0] cmt_rec_beat2_next;
  reg                       cmt_rec_job_end_q;
  reg                       cmt_rec_error_q;
  reg  [         REC_W-1:0] cmt_rec_issue_q;
  reg  [         REC_W-1:0] cmt_rec_last_q;
  reg                       cmt_rec_issued_q;
  wire                      cmt_rec_converged;
  wire                      cmt_issue;
  wire                      cmt_issue_dump;
  wire                      cmt_issue_last;
  wire [       INDEX_W-1:0] cmt_dump_index;
  wire [  FIFO_COUNT_W-1:0] cmt_fifo_count;
  // The issue credit keeps the FIFO from overflowing, so in_ready is not
  // needed here. The bound checker asserts it on every push.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      cmt_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      cmt_pop;
  wire                      cmt_rec_accepted;

  // Push stage
  reg                       cmt_valid_pu;
  reg                       cmt_last_pu;
  reg  [               1:0] cmt_src_pu;
  reg  [        WORD_W-1:0] cmt_data_pu;

  // Outputs
  reg                       cmt_release_q;
  reg                       cmt_fold_apply_q;
  reg                       cmt_win_done_q;
  reg                       cmt_win_conv_q;
  reg                       cmt_win_fail_q;
  reg  [     LBP_LEG_W-1:0] cmt_win_legs_q;
  reg  [LBP_ITER_CNT_W-1:0] cmt_win_iters_q;
  reg  [LBP_OSD_CODE_W-1:0] cmt_win_osd_q;
  reg                       cmt_job_done_q;
  reg                       cmt_job_error_q;
  reg  [LBP_ERR_CODE_W-1:0] cmt_job_code_q;
  wire [        FIFO_W-1:0] cmt_fifo_out;

  // ==========================================================================
  // Job settings
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_job_id_q   <= {JOB_W{1'b0}};
      cmt_job_dump_q <= 1'b0;
    end else if (host_job_start) begin
      cmt_job_id_q   <= host_job_id;
      cmt_job_dump_q <= host_job_dump;
    end
  end

  // ==========================================================================
  // Window summary, fold pass and observable sweep
  // ==========================================================================
  // The last window of a job has no fold, and a table without fold rows
  // has no OUTPUT pass. chk_fold then holds an older pass, so no fold is
  // applied either.
  assign cmt_accept      = leg_win_done & ~cmt_front_valid_q;
  assign cmt_pass_needed = ~leg_win_error & ~leg_win_last & (ctx_l_cm != {LCM_W{1'b0}});
  assign cmt_pass_end    = cmt_pass_wait_q & ~cmt_pass_req_q & sch_pass_done;
  assign cmt_pass_abort  = cmt_pass_end & sch_pass_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_front_valid_q  <= 1'b0;
      cmt_front_error_q  <= 1'b0;
      cmt_front_last_q   <= 1'b0;
      cmt_front_index_q  <= {WIN_W{1'b0}};
      cmt_front_code_q   <= {LBP_ERR_CODE_W{1'b0}};
      cmt_front_legs_q   <= {LBP_LEG_W{1'b0}};
      cmt_front_iters_q  <= {LBP_ITER_CNT_W{1'b0}};
      cmt_front_osd_q    <= LBP_OSD_NOT_RUN;
      cmt_front_found_q  <= {LBP_LEG_W{1'b0}};
      cmt_front_unsat_q  <= {LBP_UNSAT_W{1'b0}};
      cmt_front_weight_q <= {LBP_WEIGHT_W{1'b0}};
      cmt_pass_req_q     <= 1'b0;
      cmt_pass_wait_q    <= 1'b0;
      cmt_pass_ran_q     <= 1'b0;
      cmt_sweep_on_q     <= 1'b0;
      cmt_sweep_step_q   <= {LBP_SWEEP_W{1'b0}};
      cmt_obs_valid_x1   <= 1'b0;
    end else begin
      cmt_pass_req_q   <= cmt_accept & cmt_pass_needed;
      cmt_obs_valid_x1 <= cmt_sweep_on_q;

      // Summary
      if (cmt_accept) begin
        cmt_front_valid_q  <= 1'b1;
        cmt_front_error_q  <= leg_win_error;
        cmt_front_last_q   <= leg_win_last | leg_win_error;
        cmt_front_index_q  <= leg_win_index;
        cmt_front_code_q   <= leg_win_error ? leg_win_err_code : LBP_JOB_OK;
        cmt_front_legs_q   <= leg_win_legs;
        cmt_front_iters_q  <= leg_win_iters;
        cmt_front_osd_q    <= leg_win_osd;
        cmt_front_found_q  <= sel_found;
        cmt_front_unsat_q  <= sel_best_unsat;
        cmt_front_weight_q <= sel_best_weight;
        cmt_pass_ran_q     <= cmt_pass_needed;
      end else if (cmt_handoff) begin
        cmt_front_valid_q <= 1'b0;
      end else if (cmt_pass_abort) begin
        // A conflict or watchdog in the OUTPUT pass turns the window into
        // the job's error record, so its partial fold is never applied
        cmt_front_error_q <= 1'b1;
        cmt_front_last_q  <= 1'b1;
        cmt_front_code_q  <= sch_abort_code;
        cmt_pass_ran_q    <= 1'b0;
      end

      // Fold pass
      if (cmt_accept) begin
        cmt_pass_wait_q <= cmt_pass_needed;
      end else if (cmt_pass_end) begin
        cmt_pass_wait_q <= 1'b0;
      end

      // Sweep steps
      cmt_sweep_on_q   <= cmt_sweep_on_next;
      cmt_sweep_step_q <= cmt_sweep_step_next;
    end
  end

  always @(*) begin
    cmt_sweep_on_next   = cmt_sweep_on_q;
    cmt_sweep_step_next = cmt_sweep_step_q;
    if (cmt_accept) begin
      cmt_sweep_on_next   = ~leg_win_error;
      cmt_sweep_step_next = {LBP_SWEEP_W{1'b0}};
    end else if (cmt_pass_abort) begin
      cmt_sweep_on_next = 1'b0;
    end else if (cmt_sweep_on_q) begin
      cmt_sweep_on_next   = cmt_sweep_step_q != STEP_LAST;
      cmt_sweep_step_next = cmt_sweep_step_q + STEP_ONE;
    end
  end

  lbp_commit_obs u_obs (
      .clk         (clk),
      .rst_n       (rst_n),
      .obs_clear   (cmt_accept),
      .obs_valid_x1(cmt_obs_valid_x1),
      .obs_all_x1  (cmt_front_last_q),
      .obs_mask_x1 (ctx_obs_mask),
      .obs_flags_x1(ctx_commit_flags),
      .obs_best_x1 (vpu_best_rd_data),
      .obs_pending (cmt_obs_pending),
      .obs_flips   (cmt_flips)
  );

  assign cmt_front_done = cmt_front_valid_q & (cmt_front_error_q |
      (~cmt_pass_wait_q & ~cmt_pass_req_q & ~cmt_sweep_on_q & ~cmt_obs_pending));
  assign cmt_handoff = cmt_front_done & (cmt_rec_state_q == REC_IDLE);

  // Context reads: the OUTPUT pass and the sweep, up to the cycle in which
  // the last sweep word returns. A sweep cut by an aborted pass still has
  // its last word returning. The summary cycle, which samples L_CM, is
  // added by the context store from leg_win_done.
  assign cmt_ctx_busy = cmt_obs_valid_x1 | (cmt_front_valid_q & ~cmt_front_error_q &
      (cmt_pass_req_q | cmt_pass_wait_q | cmt_sweep_on_q));
  assign cmt_pass_req = cmt_pass_req_q;

  // The context store reads the masks of a step in the cycle of its
  // best-bit read, so both return together. Each observable group RAM
  // takes its own copy of the sweep registers, so that no register drives
  // more than one RAM's address pins. Synthesis would otherwise merge the
  // copies into one driver, so they carry keep.
  reg [            LBP_OBS_GROUPS-1:0] cmt_obs_rd_q;
  reg [LBP_OBS_GROUPS*LBP_SWEEP_W-1:0] cmt_obs_step_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_obs_rd_q   <= {LBP_OBS_GROUPS{1'b0}};
      cmt_obs_step_q <= {(LBP_OBS_GROUPS * LBP_SWEEP_W) {1'b0}};
    end else begin
      cmt_obs_rd_q   <= {LBP_OBS_GROUPS{cmt_sweep_on_next}};
      cmt_obs_step_q <= {LBP_OBS_GROUPS{cmt_sweep_step_next}};
    end
  end

  assign cmt_obs_rd = cmt_obs_rd_q;
  assign cmt_obs_step = cmt_obs_step_q;

  // ==========================================================================
  // Record fields
  // ==========================================================================
  assign cmt_rec_converged = cmt_front_unsat_q == {LBP_UNSAT_W{1'b0}};

  always @(*) begin
    cmt_rec_beat0_next = {WORD_W{1'b0}};
    cmt_rec_beat2_next = {WORD_W{1'b0}};
    cmt_rec_beat0_next[LBP_REC_JOB_LSB+:JOB_W] = cmt_job_id_q;
    cmt_rec_beat0_next[LBP_REC_WIN_LSB+:WIN_W] = cmt_front_index_q;
    cmt_rec_beat0_next[LBP_REC_ERR_BIT] = cmt_front_error_q;
    cmt_rec_beat0_next[LBP_REC_LAST_BIT] = cmt_front_last_q;
    cmt_rec_beat2_next[LBP_REC_CODE_LSB+:LBP_ERR_CODE_W] = cmt_front_code_q;
    if (!cmt_front_error_q) begin
      cmt_rec_beat0_next[LBP_REC_CONV_BIT] = cmt_rec_converged;
      cmt_rec_beat0_next[LBP_REC_FAIL_BIT] = ~cmt_rec_converged;
      cmt_rec_beat0_next[LBP_REC_DUMP_BIT] = cmt_job_dump_q;
      cmt_rec_beat0_next[LBP_REC_OSD_LSB+:LBP_OSD_CODE_W] = cmt_front_osd_q;
      cmt_rec_beat0_next[LBP_REC_LEGS_LSB+:LBP_LEG_W] = cmt_front_legs_q;
      cmt_rec_beat0_next[LBP_REC_ITER_LSB+:LBP_ITER_CNT_W] = cmt_front_iters_q;
      cmt_rec_beat2_next[LBP_REC_WGT_LSB+:LBP_WEIGHT_W] = cmt_front_weight_q;
      cmt_rec_beat2_next[LBP_REC_UNSAT_LSB+:LBP_UNSAT_W] = cmt_front_unsat_q;
      cmt_rec_beat2_next[LBP_REC_SOLS_LSB+:LBP_LEG_W] = cmt_front_found_q;
    end
  end

  // ==========================================================================
  // Record stage
  // ==========================================================================
  // One record is in the stage from the handoff until its last beat is
  // accepted, so the output FIFO only ever holds beats of that record.
  assign cmt_issue      = (cmt_rec_state_q == REC_EMIT) & ~cmt_rec_issued_q &
      (({1'b0, cmt_fifo_count} + {{FIFO_COUNT_W{1'b0}}, cmt_valid_pu}) < FIFO_ROOM);
  assign cmt_issue_dump = cmt_issue & (cmt_rec_issue_q > REC_FIELDS_LAST);
  assign cmt_issue_last = cmt_rec_issue_q == cmt_rec_last_q;
  assign cmt_dump_index = cmt_rec_issue_q[INDEX_W-1:0] - DUMP_FIRST;
  assign cmt_pop = m_res_tvalid & m_res_tready;
  assign cmt_rec_accepted = cmt_pop & m_res_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_rec_state_q   <= REC_IDLE;
      cmt_rec_job_end_q <= 1'b0;
      cmt_rec_error_q   <= 1'b0;
      cmt_rec_issue_q   <= {REC_W{1'b0}};
      cmt_rec_last_q    <= {REC_W{1'b0}};
      cmt_rec_issued_q  <= 1'b0;
    end else begin
      case (cmt_rec_state_q)
        REC_IDLE: begin
          if (cmt_handoff) begin
            cmt_rec_state_q <= REC_EMIT;
            cmt_rec_job_end_q <= cmt_front_last_q;
            cmt_rec_error_q <= cmt_front_error_q;
            cmt_rec_issue_q <= {REC_W{1'b0}};
            cmt_rec_last_q    <= (cmt_job_dump_q && !cmt_front_error_q) ? REC_DUMP_LAST :
                REC_FIELDS_LAST;
            cmt_rec_issued_q <= 1'b0;
          end
        end
        REC_EMIT: begin
          if (cmt_issue) begin
            cmt_rec_issue_q  <= cmt_rec_issue_q + REC_ONE;
            cmt_rec_issued_q <= cmt_issue_last;
          end
          if (cmt_rec_accepted) begin
            cmt_rec_state_q <= cmt_rec_job_end_q ? REC_END : REC_IDLE;
          end
        end
        default: begin
          cmt_rec_state_q <= REC_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cmt_handoff) begin
      cmt_rec_beat0_q <= cmt_rec_beat0_next;
      cmt_rec_beat1_q <= cmt_front_error_q ? {WORD_W{1'b0}} : cmt_flips;
      cmt_rec_beat2_q <= cmt_rec_beat2_next;
    end
  end

  // Best-bit reads: sweep order during the sweep, physical order for dumps
  assign cmt_best_rd = cmt_sweep_on_q | cmt_issue_dump;
  assign cmt_best_rd_dump = ~cmt_sweep_on_q;
  assign cmt_best_rd_index = cmt_sweep_on_q ? {{(INDEX_W - LBP_SWEEP_W) {1'b0}}, cmt_sweep_step_q} :
      cmt_dump_index;

  // Dump busy covers the whole record, because the next window's first
  // capture must wait until the record, dump included, has left.
  assign cmt_dump_busy = cmt_front_valid_q | (cmt_rec_state_q != REC_IDLE);

  // ==========================================================================
  // Push stage and output FIFO
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_pu <= 1'b0;
      cmt_last_pu  <= 1'b0;
      cmt_src_pu   <= SRC_BEAT0;
    end else begin
      cmt_valid_pu <= cmt_issue;
      cmt_last_pu  <= cmt_issue & cmt_issue_last;
      if (cmt_issue) begin
        cmt_src_pu <= cmt_issue_dump ? SRC_DUMP : cmt_rec_issue_q[1:0];
      end
    end
  end

  always @(*) begin
    case (cmt_src_pu)
      SRC_BEAT0: cmt_data_pu = cmt_rec_beat0_q;
      SRC_BEAT1: cmt_data_pu = cmt_rec_beat1_q;
      SRC_BEAT2: cmt_data_pu = cmt_rec_beat2_q;
      default:   cmt_data_pu = vpu_best_rd_data;
    endcase
  end

  lbp_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmt_valid_pu),
      .in_ready (cmt_fifo_in_ready),
      .in_data  ({cmt_last_pu, cmt_data_pu}),
      .out_valid(m_res_tvalid),
      .out_ready(m_res_tready),
      .out_data (cmt_fifo_out),
      .count    (cmt_fifo_count)
  );

  assign m_res_tdata = cmt_fifo_out[WORD_W-1:0];
  assign m_res_tlast = cmt_fifo_out[WORD_W];

  // ==========================================================================
  // Release, window and job completion
  // ==========================================================================
  // A normal window is released at the handoff, before its record leaves.
  // An error window is released with the job end, so the ingest never
  // offers a later window of the failed job.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_release_q    <= 1'b0;
      cmt_fold_apply_q <= 1'b0;
      cmt_win_done_q   <= 1'b0;
      cmt_win_conv_q   <= 1'b0;
      cmt_win_fail_q   <= 1'b0;
      cmt_win_legs_q   <= {LBP_LEG_W{1'b0}};
      cmt_win_iters_q  <= {LBP_ITER_CNT_W{1'b0}};
      cmt_win_osd_q    <= LBP_OSD_NOT_RUN;
      cmt_job_done_q   <= 1'b0;
      cmt_job_error_q  <= 1'b0;
      cmt_job_code_q   <= {LBP_ERR_CODE_W{1'b0}};
    end else begin
      cmt_release_q <= (cmt_handoff & ~cmt_front_error_q) |
          ((cmt_rec_state_q == REC_END) & cmt_rec_error_q);
      cmt_fold_apply_q <= cmt_handoff & ~cmt_front_error_q & cmt_pass_ran_q;
      cmt_win_done_q <= cmt_rec_accepted;
      if (cmt_rec_accepted) begin
        cmt_win_conv_q  <= cmt_rec_beat0_q[LBP_REC_CONV_BIT];
        cmt_win_fail_q  <= cmt_rec_beat0_q[LBP_REC_FAIL_BIT];
        cmt_win_legs_q  <= cmt_rec_beat0_q[LBP_REC_LEGS_LSB+:LBP_LEG_W];
        cmt_win_iters_q <= cmt_rec_beat0_q[LBP_REC_ITER_LSB+:LBP_ITER_CNT_W];
        cmt_win_osd_q   <= cmt_rec_beat0_q[LBP_REC_OSD_LSB+:LBP_OSD_CODE_W];
      end
      cmt_job_done_q <= cmt_rec_state_q == REC_END;
      if (cmt_rec_state_q == REC_END) begin
        cmt_job_error_q <= cmt_rec_error_q;
        cmt_job_code_q  <= cmt_rec_beat2_q[LBP_REC_CODE_LSB+:LBP_ERR_CODE_W];
      end
    end
  end

  assign cmt_win_release   = cmt_release_q;
  assign cmt_fold_apply    = cmt_fold_apply_q;
  assign cmt_win_done      = cmt_win_done_q;
  assign cmt_win_converged = cmt_win_conv_q;
  assign cmt_win_failed    = cmt_win_fail_q;
  assign cmt_win_legs      = cmt_win_legs_q;
  assign cmt_win_iters     = cmt_win_iters_q;
  assign cmt_win_osd       = cmt_win_osd_q;
  assign cmt_job_done      = cmt_job_done_q;
  assign cmt_job_error     = cmt_job_error_q;
  assign cmt_job_err_code  = cmt_job_code_q;

endmodule
