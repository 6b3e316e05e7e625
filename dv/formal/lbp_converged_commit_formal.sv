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

  input logic clk;
  input logic rst_n;
  input logic [LBP_LEG_W-1:0] sel_found;
  input logic [LBP_UNSAT_W-1:0] sel_best_unsat;
  input logic [LBP_WEIGHT_W-1:0] sel_best_weight;

  `include "lbp_commit_harness.svh"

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
                          front.sat == (!front.error && front.unsat == '0));
      end
      if (record_loaded) begin
        p_record_error :
        assert (dut.cmt_rec_error_q == beat0_error &&
                                 (!record.error || beat0_error) &&
                                 record.sat == (!record.error && record.unsat == '0));
      end
    end
  end

endmodule
