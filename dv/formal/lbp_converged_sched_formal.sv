// ============================================================================
// lbp_converged_sched_formal.sv : converged decision of a layered run
// ============================================================================

// The syndrome checker is replaced by a model of its iteration result. A
// row ends at RX with GRP_LAST in mode ITER, and row_fail says freely
// whether it is unsatisfied. The result is on record two cycles after RX,
// where a row of the named iteration adds to the flag and a row of the
// next iteration replaces flag and name. The model names a row's iteration
// by the ITER_END segments before it, where the checker counts ITER_START
// segments, and keeps the whole iteration number. The two names agree
// because every iteration walks address 0 to L_IT - 1, which the read walk
// proof of lbp_sched shows. Descriptors, holds and bank conflicts are free,
// as in that proof.
module lbp_converged_sched_formal (
    clk,
    rst_n,
    host_cfg_flooding,
    ctx_l_it,
    ctx_l_cm,
    leg_pass_req,
    leg_pass_mode,
    leg_pass_first_iter,
    leg_pass_cap,
    leg_osd_active,
    osd_pass_req,
    osd_pass_mode,
    cmt_pass_req,
    ctx_desc_dec,
    emem_conflict,
    vpu_hazard_hz,
    osd_hold_hz,
    row_fail
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int SECT_W = 9;
  localparam int ADDR_W = LBP_SEG_ADDR_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int CODE_W = LBP_ERR_CODE_W;
  localparam int CAP_W = LBP_CAP_W;
  localparam int ID_W = LBP_ITER_ID_W;
  localparam int COUNT_W = LBP_FLIGHT_W + 1;
  localparam int PTR_W = LBP_FLIGHT_W;
  localparam int FLIGHT = LBP_FLIGHT_DEPTH;
  localparam int TOTAL_W = 16;

  // Section lengths and caps. The proof takes every length of the
  // specification, and the cover task the five-address section in which
  // an early go lets two end markers overlap.
`ifdef SHORT_SECTIONS
  localparam int IT_MAX = 5;
  localparam int SEG_MAX = 6;
  localparam int CAP_MAX = 2;
`else
  localparam int IT_MAX = LBP_ITER_ADDRS;
  localparam int SEG_MAX = LBP_SEG_ADDRS;
  localparam int CAP_MAX = (1 << CAP_W) - 1;
`endif

  input logic row_fail;

  logic chk_iter_fail;
  logic [ID_W-1:0] chk_iter_id;

  `include "lbp_sched_harness.svh"

  `include "lbp_sched_reference.svh"

  // ==========================================================================
  // Syndrome checker model
  // ==========================================================================
  // ends_done counts the end markers on record since the pass request, and
  // iter_done with iter_failed is the checker's result, 0 naming no
  // iteration
  logic request;
  logic rx_iter_seg;
  logic row_rx1 = 1'b0;
  logic end_rx1 = 1'b0;
  logic fail_rx1 = 1'b0;
  logic end_rx2 = 1'b0;
  logic [CAP_W-1:0] ends_done = '0;
  logic [CAP_W:0] iter_done = '0;
  logic [CAP_W:0] row_iter;
  logic iter_failed = 1'b0;

  assign request = (leg_req || cmt_pass_req) && !sch_busy;
  assign rx_iter_seg = sch_valid_rx && sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER;
  assign row_iter = (CAP_W + 1)'(ends_done) + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_rx1 <= 1'b0;
      end_rx1 <= 1'b0;
      end_rx2 <= 1'b0;
    end else begin
      row_rx1  <= rx_iter_seg && sch_ctl_rx[LBP_CTL_GRP_LAST];
      end_rx1  <= rx_iter_seg && sch_ctl_rx[LBP_CTL_ITER_END];
      fail_rx1 <= row_fail;
      end_rx2  <= end_rx1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || request) begin
      ends_done <= '0;
    end else if (end_rx1) begin
      ends_done <= ends_done + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || sch_pass_start) begin
      iter_done   <= '0;
      iter_failed <= 1'b0;
    end else if (row_rx1) begin
      iter_done   <= row_iter;
      iter_failed <= (iter_done == row_iter) ? iter_failed || fail_rx1 : fail_rx1;
    end
  end

  assign chk_iter_fail = iter_failed;
  assign chk_iter_id = (iter_done == '0) ? LBP_ITER_ID_NONE : {1'b1, iter_done[0]};

  // ==========================================================================
  // Property
  // ==========================================================================
  // When sch_run_converged rises, the cycle before had the end marker of
  // the last iteration on record and no failed row of that iteration
  logic converged_q = 1'b0;
  logic [CAP_W-1:0] ends_done_q = '0;
  logic [CAP_W:0] iter_done_q = '0;
  logic iter_failed_q = 1'b0;

  always @(posedge clk) begin
    converged_q   <= sch_run_converged;
    ends_done_q   <= ends_done;
    iter_done_q   <= iter_done;
    iter_failed_q <= iter_failed;
  end

  always @(posedge clk) begin
    if (rst_n && started && sch_run_converged && !converged_q) begin
      p_converged_checked : assert (ends_done_q == sch_run_iters &&
                                    iter_done_q == (CAP_W + 1)'(sch_run_iters) && !iter_failed_q);
    end
  end

  // ==========================================================================
  // Invariants that close the induction
  // ==========================================================================
  // End markers on record or on their way there, plus one while the
  // current iteration is still being issued, never pass the iteration
  // count, so neither count wraps in a run that decides. A fatal stop may
  // issue one more segment without counting its iteration, and no run
  // decides after it.
  function automatic logic [9:0] marker(input logic valid, input logic [CTL_W-1:0] ctl);
    return 10'(valid && ctl[LBP_CTL_ITER_END] && ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER);
  endfunction

  logic [9:0] ends_bound;

  assign ends_bound = 10'(ends_done) + marker(sch_valid_dec, dut.ctl_dec_q) +
      marker(sch_valid_pc, sch_ctl_pc) + marker(sch_valid_hz, sch_ctl_hz) +
      marker(sch_valid_rx, sch_ctl_rx) + 10'(end_rx1) + 10'(dut.iss_active_q && !dut.decide_q);

  // The scheduler's end marker count and stages match the model, a row
  // result in the model is a segment at CN1 or CN2, ITER_END always closes
  // a group, and the iteration count never wraps. The invariants of the
  // reference keep CN1 and CN2 empty outside a pass and at its start.
  always @(posedge clk) begin
    if (rst_n) begin
      if (row_rx1 || end_rx1) p_row_cn1 : assert (sch_valid_cn1);
      if (end_rx2) p_end_cn2 : assert (sch_valid_cn2);
      p_end_count : assert (dut.end_iters_q == ends_done);
      p_end_stages : assert (dut.end_rx1_q == end_rx1 && dut.end_rx2_q == end_rx2);
      if (end_rx1) p_end_row : assert (row_rx1);
      if (end_rx2 && !dut.pass_abort_q) begin
        p_end_record : assert (iter_done == (CAP_W + 1)'(ends_done));
      end
      if (iter_done == '0) p_record_empty : assert (!iter_failed);
      p_iters_nonzero : assert (dut.run_iters_q != '0);
      p_end_bound : assert (ends_bound <= 10'(dut.run_iters_q) + 10'(dut.pass_abort_q));
      if (dut.ctl_dec_q[LBP_CTL_ITER_END]) p_end_dec : assert (dut.ctl_dec_q[LBP_CTL_PASS_LAST]);
      if (dut.ctl_pc_q[LBP_CTL_ITER_END]) p_end_pc : assert (dut.ctl_pc_q[LBP_CTL_GRP_LAST]);
      if (dut.ctl_hz_q[LBP_CTL_ITER_END]) p_end_hz : assert (dut.ctl_hz_q[LBP_CTL_GRP_LAST]);
      if (dut.ctl_rx_q[LBP_CTL_ITER_END]) p_end_rx : assert (dut.ctl_rx_q[LBP_CTL_GRP_LAST]);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // An early go after a hold with ITER_END at TF, the end marker of the
  // iteration before arriving while the next one is decided, and a run that
  // then ends converged
  logic tf_end_q = 1'b0;
  logic held_end = 1'b0;
  logic early_go = 1'b0;
  logic foreign_end = 1'b0;
  logic tf_end;

  assign tf_end = sch_ctx_rd_tf && sch_addr_tf == ADDR_W'(l_it_fixed - 1'b1);

  always @(posedge clk) begin
    tf_end_q <= tf_end && dut.pass_run_q;
    if (!rst_n || sch_pass_start) begin
      held_end    <= 1'b0;
      early_go    <= 1'b0;
      foreign_end <= 1'b0;
    end else begin
      if (sch_stall && dut.pass_run_q && dut.iss_active_q && !dut.decide_q &&
          dut.iss_addr_q == ADDR_W'(l_it_fixed - 1'b1)) begin
        held_end <= 1'b1;
      end
      if (tf_end_q && sch_ctx_rd_tf && sch_addr_tf == '0) early_go <= 1'b1;
      if (dut.decide_q && end_rx2 && ends_done != dut.run_iters_q) foreign_end <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_foreign_end : cover (dut.decide_q && end_rx2 && ends_done != dut.run_iters_q &&
                             held_end && early_go);
      c_converged_after_foreign_end : cover (sch_run_converged && !converged_q && foreign_end);
    end
  end

endmodule
