// ============================================================================
// lbp_commit_formal.sv : formal harness for lbp_commit
// ============================================================================

module lbp_commit_formal (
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

  localparam int FAIR_LIMIT = 3;

  input logic clk;
  input logic rst_n;
  input logic [LBP_LEG_W-1:0] sel_found;
  input logic [LBP_UNSAT_W-1:0] sel_best_unsat;
  input logic [LBP_WEIGHT_W-1:0] sel_best_weight;

  `include "lbp_commit_harness.svh"

  // Result sink fairness: TREADY is never low for more than FAIR_LIMIT cycles
  // in a row
  logic [1:0] sink_low = '0;

  always @(posedge clk) sink_low <= m_res_tready ? 2'd0 : sink_low + 2'd1;

  always @(*) assume (sink_low < FAIR_LIMIT || m_res_tready);

  // Result stream one cycle back
  logic out_wait = 1'b0;
  logic [WORD_W:0] out_last;
  logic [2:0] out_late = '0;

  always @(posedge clk) begin
    out_wait <= rst_n && m_res_tvalid && !m_res_tready;
    out_last <= {m_res_tlast, m_res_tdata};
    out_late <= (rst_n && m_res_tvalid && !m_res_tready) ? out_late + 3'd1 : 3'd0;
  end

  // Properties: result stream master, with the FIFO state that closes the
  // induction
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_wait) p_out_hold : assert (m_res_tvalid && {m_res_tlast, m_res_tdata} == out_last);
      p_out_bound : assert (out_late <= FAIR_LIMIT && out_late <= 3'(sink_low));
      if (dut.cmt_valid_pu) p_push_room : assert (dut.cmt_fifo_in_ready);
    end
    if (rst_n) begin
      p_fifo_ptrs : assert (dut.u_out_fifo.fifo_wr_ptr_q ==
                            2'(dut.u_out_fifo.fifo_rd_ptr_q + dut.u_out_fifo.fifo_count_q[1:0]));
      p_fifo_flags : assert (dut.u_out_fifo.fifo_count_q <= 3'd4 &&
                             dut.u_out_fifo.fifo_full_q == (dut.u_out_fifo.fifo_count_q == 3'd4) &&
                             dut.u_out_fifo.fifo_valid_q == (dut.u_out_fifo.fifo_count_q != 3'd0));
    end
    if (!rst_n) p_reset_quiet : assert (!started || !m_res_tvalid);
  end

endmodule
