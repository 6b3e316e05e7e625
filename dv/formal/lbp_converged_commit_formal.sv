// ============================================================================
// lbp_converged_commit_formal.sv : converged flag of the result record
// ============================================================================

module lbp_converged_commit_formal (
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
    sel_found,
    sel_best_unsat,
    sel_best_weight,
    sch_pass_done,
    sch_pass_abort,
    sch_abort_code,
    ctx_obs_mask,
    ctx_commit_flags,
    vpu_best_rd_data,
    m_res_tready
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int WORD_W = 64;
  localparam int WIN_W = 16;
  localparam int JOB_W = 16;
  localparam int LCM_W = 9;
  localparam int INDEX_W = 6;

  input logic clk;
  input logic rst_n;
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
  input logic [LBP_LEG_W-1:0] sel_found;
  input logic [LBP_UNSAT_W-1:0] sel_best_unsat;
  input logic [LBP_WEIGHT_W-1:0] sel_best_weight;
  input logic sch_pass_done;
  input logic sch_pass_abort;
  input logic [LBP_ERR_CODE_W-1:0] sch_abort_code;
  input logic [LBP_SWEEP_VARS*LBP_OBS-1:0] ctx_obs_mask;
  input logic [LBP_SWEEP_VARS-1:0] ctx_commit_flags;
  input logic [WORD_W-1:0] vpu_best_rd_data;
  input logic m_res_tready;

  logic cmt_pass_req;
  logic cmt_ctx_busy;
  logic cmt_obs_rd;
  logic [LBP_SWEEP_W-1:0] cmt_obs_step;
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
  logic cmt_job_done;
  logic cmt_job_error;
  logic [LBP_ERR_CODE_W-1:0] cmt_job_err_code;
  logic cmt_out_stall;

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
      .sel_found        (sel_found),
      .sel_best_unsat   (sel_best_unsat),
      .sel_best_weight  (sel_best_weight),
      .cmt_pass_req     (cmt_pass_req),
      .sch_pass_done    (sch_pass_done),
      .sch_pass_abort   (sch_pass_abort),
      .sch_abort_code   (sch_abort_code),
      .cmt_ctx_busy     (cmt_ctx_busy),
      .cmt_obs_rd       (cmt_obs_rd),
      .cmt_obs_step     (cmt_obs_step),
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
      .cmt_job_done     (cmt_job_done),
      .cmt_job_error    (cmt_job_error),
      .cmt_job_err_code (cmt_job_err_code),
      .cmt_out_stall    (cmt_out_stall)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Leg controller rule
  // ==========================================================================
  // After a window summary the next one waits for the release of the
  // window. The summary fields themselves are free: the selector's own
  // guarantee (the best has no unsatisfied check only when a satisfying
  // leg was chosen) is what gives sel_best_unsat == 0 its meaning.
  logic held;

  always @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else if (leg_win_done) held <= 1'b1;
    else if (cmt_win_release) held <= 1'b0;
  end

  always @(*) begin
    if (rst_n && held) assume (!leg_win_done);
  end

  // ==========================================================================
  // Window model
  // ==========================================================================
  // The selector's values taken with each summary, carried with the window
  // from the summary to its record. The record fields are checked where
  // the beats enter the output FIFO, whose order is proved by lbp_fifo.
  localparam logic [1:0] REC_IDLE = 2'd0;
  localparam logic [1:0] REC_EMIT = 2'd1;
  localparam logic [1:0] SRC_BEAT0 = 2'd0;
  localparam logic [1:0] SRC_BEAT2 = 2'd2;

  typedef struct packed {
    logic                   sat;
    logic                   error;
    logic [LBP_LEG_W-1:0]   found;
    logic [LBP_UNSAT_W-1:0] unsat;
  } summary_t;

  summary_t taken;
  summary_t front;
  summary_t record;
  logic record_sat_q;
  logic record_loaded;

  assign taken = '{
          sat: !leg_win_error && sel_best_unsat == '0,
          error: leg_win_error,
          found: sel_found,
          unsat: sel_best_unsat
      };

  always @(posedge clk) begin
    if (leg_win_done) front <= taken;
    if (dut.cmt_handoff) record <= front;
    if (!rst_n) begin
      record_sat_q  <= 1'b0;
      record_loaded <= 1'b0;
    end else begin
      if (dut.cmt_rec_accepted) record_sat_q <= record.sat;
      if (dut.cmt_handoff) record_loaded <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every summary is taken. A record beat 0 has CONVERGED set exactly when
  // its summary was not an error and the selector's best had no
  // unsatisfied check, FAILED set in the other non-error case, and neither
  // on an error record (an aborted OUTPUT pass turns the record into one).
  // Beat 2 carries the selector's UNSAT and SOLUTIONS of that cycle.
  logic [WORD_W-1:0] beat0;
  logic [WORD_W-1:0] beat2;
  logic push0;
  logic push2;
  logic beat0_error;

  assign beat0 = dut.cmt_rec_beat0_q;
  assign beat2 = dut.cmt_rec_beat2_q;
  assign push0 = dut.cmt_valid_pu && dut.cmt_src_pu == SRC_BEAT0;
  assign push2 = dut.cmt_valid_pu && dut.cmt_src_pu == SRC_BEAT2;
  assign beat0_error = beat0[LBP_REC_ERR_BIT];

  always @(posedge clk) begin
    if (rst_n) begin
      if (leg_win_done) p_done_taken : assert (!dut.cmt_front_valid_q);
      if (push0 && dut.cmt_data_pu[LBP_REC_CONV_BIT]) p_converged_source : assert (record.sat);
      if (push0 && !dut.cmt_data_pu[LBP_REC_ERR_BIT]) begin
        p_converged_exact :
        assert (dut.cmt_data_pu[LBP_REC_CONV_BIT] == record.sat &&
                                    dut.cmt_data_pu[LBP_REC_FAIL_BIT] == !record.sat);
      end
      if (push0 && dut.cmt_data_pu[LBP_REC_ERR_BIT]) begin
        p_error_quiet :
        assert (!dut.cmt_data_pu[LBP_REC_CONV_BIT] && !dut.cmt_data_pu[LBP_REC_FAIL_BIT]);
      end
      if (push0 && record.error) p_error_kept : assert (dut.cmt_data_pu[LBP_REC_ERR_BIT]);
      if (push2 && !beat0_error) begin
        p_fields_source :
        assert (dut.cmt_data_pu[LBP_REC_UNSAT_LSB+:LBP_UNSAT_W] == record.unsat &&
                                  dut.cmt_data_pu[LBP_REC_SOLS_LSB+:LBP_LEG_W] == record.found);
      end
      if (cmt_win_done && cmt_win_converged) p_win_converged : assert (record_sat_q);
    end
  end

  // Invariants that close the induction
  always @(posedge clk) begin
    if (rst_n) begin
      p_held :
      assert (held == (dut.cmt_front_valid_q || dut.cmt_release_q ||
                                (dut.cmt_rec_state_q != REC_IDLE && dut.cmt_rec_error_q)));
      if (dut.cmt_release_q || (dut.cmt_rec_state_q != REC_IDLE && dut.cmt_rec_error_q)) begin
        p_release_alone : assert (!dut.cmt_front_valid_q);
      end
      p_rec_state : assert (dut.cmt_rec_state_q <= 2'd2);
      if (dut.cmt_front_valid_q) begin
        p_front :
        assert (dut.cmt_front_unsat_q == front.unsat &&
                          dut.cmt_front_found_q == front.found &&
                          (!front.error || dut.cmt_front_error_q) &&
                          front.sat == (!front.error && front.unsat == '0));
      end
      p_error_last :
      assert ((!dut.cmt_rec_error_q || dut.cmt_rec_job_end_q) &&
                             (!dut.cmt_front_error_q || dut.cmt_front_last_q));
      if (dut.cmt_win_conv_q) p_win_state : assert (record_sat_q);
      p_fifo_flags :
      assert (dut.u_out_fifo.fifo_count_q <= 3'd4 &&
                             dut.u_out_fifo.fifo_valid_q == (dut.u_out_fifo.fifo_count_q != 3'd0));
      if (dut.cmt_valid_pu || dut.cmt_rec_state_q != REC_IDLE ||
          dut.u_out_fifo.fifo_count_q != 3'd0) begin
        p_record_loaded : assert (record_loaded);
      end
      if (record_loaded) begin
        p_record_error :
        assert (dut.cmt_rec_error_q == beat0_error &&
                                 (!record.error || beat0_error) &&
                                 record.sat == (!record.error && record.unsat == '0));
        if (!beat0_error) begin
          p_record_fields :
          assert (beat0[LBP_REC_CONV_BIT] == record.sat &&
                                    beat0[LBP_REC_FAIL_BIT] == !record.sat &&
                                    beat2[LBP_REC_UNSAT_LSB+:LBP_UNSAT_W] == record.unsat &&
                                    beat2[LBP_REC_SOLS_LSB+:LBP_LEG_W] == record.found);
        end else begin
          p_record_quiet : assert (!beat0[LBP_REC_CONV_BIT] && !beat0[LBP_REC_FAIL_BIT]);
        end
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      c_converged : cover (push0 && dut.cmt_data_pu[LBP_REC_CONV_BIT]);
      c_failed : cover (push0 && dut.cmt_data_pu[LBP_REC_FAIL_BIT]);
      c_abort_cleared : cover (push0 && record.sat && dut.cmt_data_pu[LBP_REC_ERR_BIT]);
      c_win_converged : cover (cmt_win_done && cmt_win_converged);
    end
  end

endmodule
