// ============================================================================
// lbp_converged_select_formal.sv : converged flag from selector to record
// ============================================================================

module lbp_converged_select_formal (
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
    leg_win_start,
    leg_sweep_valid_sw0,
    leg_sweep_op_sw0,
    leg_sweep_last_sw0,
    ctx_prior_sw1,
    vpu_cand_sw1,
    leg_sel_req,
    leg_sel_unsat,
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

  input logic clk;
  input logic rst_n;

  `define SELECT_INSTANCE u_select
  `include "lbp_sol_select_harness.svh"

  `include "lbp_commit_harness.svh"

  // ==========================================================================
  // Leg controller rules
  // ==========================================================================
  // One selection request at a time and none in the cycle of a window
  // start. A window summary waits for the release of the one before it,
  // and a summary without an error comes in the cycle after a sel_done,
  // with no request and no window start since. The weight inputs stay free,
  // because the satisfying status does not depend on them.
  logic held;
  logic pending;
  logic decided;

  always @(posedge clk) begin
    if (!rst_n) begin
      held    <= 1'b0;
      pending <= 1'b0;
      decided <= 1'b0;
    end else begin
      if (leg_win_done) held <= 1'b1;
      else if (cmt_win_release) held <= 1'b0;
      if (leg_sel_req) pending <= 1'b1;
      else if (sel_done) pending <= 1'b0;
      decided <= sel_done;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (held) assume (!leg_win_done);
      if (leg_sel_req) assume (!pending && !leg_win_start);
      if (leg_win_start) assume (!pending);
      if (leg_win_done && !leg_win_error) assume (decided && !leg_sel_req && !leg_win_start);
    end
  end

  // ==========================================================================
  // Selection model
  // ==========================================================================
  // Whether a decided request of the window was satisfying
  logic req_unsat_zero;
  logic sat_seen;
  logic sat_seen_next;

  assign sat_seen_next = sat_seen || (sel_done && req_unsat_zero);

  always @(posedge clk) begin
    if (leg_sel_req) req_unsat_zero <= leg_sel_unsat == '0;
    if (!rst_n || leg_win_start) sat_seen <= 1'b0;
    else sat_seen <= sat_seen_next;
  end

  `include "lbp_converged_record.svh"

  // ==========================================================================
  // Summary invariants
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.cmt_front_valid_q) begin
        p_front :
        assert (dut.cmt_front_unsat_q == front.unsat &&
                          dut.cmt_front_found_q == front.found &&
                          (!front.error || dut.cmt_front_error_q) &&
                          (front.error || front.sat == (front.unsat == '0)) &&
                          (!front.sat || !front.error));
      end
      if (record_loaded) begin
        p_record_error :
        assert (dut.cmt_rec_error_q == beat0_error &&
                                 (!record.error || beat0_error) &&
                                 (record.error || record.sat == (record.unsat == '0)) &&
                                 (!record.sat || !record.error));
      end
    end
  end

  // Selector state against the model
  always @(posedge clk) begin
    if (rst_n) begin
      p_select_pending :
      assert (u_select.req_pending_q == (pending && !sel_done) &&
                                 (!pending || (u_select.req_unsat_q == '0) == req_unsat_zero));
      p_select_sat :
      assert (sat_seen_next == (u_select.have_best_q && u_select.best_unsat_q == '0) &&
                             sat_seen_next == (u_select.found_q != '0) &&
                             u_select.found_q <= LBP_MAX_LEGS);
      if (sel_done) p_select_done : assert (pending);
      if (decided) p_select_decided : assert (u_select.have_best_q);
    end
  end

  // Selector cover point
  always @(posedge clk) begin
    if (rst_n) begin
      c_satisfied_later : cover (push0 && dut.cmt_data_pu[LBP_REC_CONV_BIT] && !u_select.sel_flip);
    end
  end

endmodule
