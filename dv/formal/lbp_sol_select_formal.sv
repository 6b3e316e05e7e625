// ============================================================================
// lbp_sol_select_formal.sv : formal harness for the solution selector
// ============================================================================

module lbp_sol_select_formal (
    clk,
    rst_n,
    leg_win_start,
    leg_sweep_valid_sw0,
    leg_sweep_op_sw0,
    leg_sweep_last_sw0,
    ctx_prior_sw1,
    vpu_cand_sw1,
    leg_sel_req,
    leg_sel_unsat
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int POSITIONS = LBP_SWEEP_VARS;
  localparam int PRIOR_W = LBP_MSG_W;
  localparam int UNSAT_W = LBP_UNSAT_W;
  localparam int LEG_W = LBP_LEG_W;
  localparam int STEPS = LBP_SWEEP_STEPS;
  localparam int SUM_W = 24;
  localparam int COUNT_W = 6;
  localparam int DONE_LIMIT = 5;
  localparam int STEP_MAX = POSITIONS * (LBP_MSG_MAX + 1);

  input logic clk;
  input logic rst_n;

  `define SELECT_INSTANCE dut
  `include "lbp_sol_select_harness.svh"

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Leg controller rules
  // ==========================================================================
  // One request at a time, each after a whole leg-end sweep of at most
  // STEPS steps, no step while a request waits, and a window starts only
  // with no request and no sweep open
  logic step_sw0;
  logic pending;
  logic sweep_open;
  logic swept;
  logic swept_now;
  logic [COUNT_W-1:0] sweep_steps;
  logic [COUNT_W-1:0] sweep_steps_now;
  logic [3:0] pending_age;

  assign step_sw0 = leg_sweep_valid_sw0 && leg_sweep_op_sw0 == LBP_SWEEP_LEG_END;
  assign swept_now = step_sw0 ? leg_sweep_last_sw0 : swept;
  assign sweep_steps_now = (sweep_open ? sweep_steps : '0) + COUNT_W'(step_sw0);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      sweep_open  <= 1'b0;
      swept       <= 1'b0;
      sweep_steps <= '0;
      pending_age <= '0;
    end else begin
      if (leg_sel_req) pending <= 1'b1;
      else if (sel_done) pending <= 1'b0;
      pending_age <= (leg_sel_req || (pending && !sel_done)) ? pending_age + 4'd1 : 4'd0;

      if (step_sw0) begin
        sweep_open  <= !leg_sweep_last_sw0;
        sweep_steps <= sweep_steps_now;
      end

      if (leg_win_start || leg_sel_req) swept <= 1'b0;
      else if (step_sw0) swept <= leg_sweep_last_sw0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (leg_sel_req) assume (!pending && swept_now && !leg_win_start);
      if (step_sw0) assume (!pending && (sweep_steps_now < STEPS || leg_sweep_last_sw0));
      if (leg_win_start) assume (!pending && !sweep_open && !step_sw0);
    end
  end

  // ==========================================================================
  // Weight model
  // ==========================================================================
  // Priors of the set candidate bits summed in groups of eight positions,
  // in position order, carried to SW3 and added over the sweep in a wider
  // accumulator
  localparam int GROUPS = 8;
  localparam int GROUP_SIZE = POSITIONS / GROUPS;
  localparam int PART_W = PRIOR_W + 3;

  logic signed [SUM_W-1:0] group_sum_sw1[GROUPS];
  logic signed [SUM_W-1:0] step_sum_sw1;

  always @(*) begin
    step_sum_sw1 = '0;
    for (int group = 0; group < GROUPS; group++) begin
      group_sum_sw1[group] = '0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        if (vpu_cand_sw1[group*GROUP_SIZE+member]) begin
          group_sum_sw1[group] += SUM_W'(signed'(
              ctx_prior_sw1[(group*GROUP_SIZE+member)*PRIOR_W+:PRIOR_W]));
        end
      end
      step_sum_sw1 += group_sum_sw1[group];
    end
  end

  logic valid_sw1;
  logic valid_sw2;
  logic valid_sw3;
  logic first_sw1;
  logic first_sw2;
  logic first_sw3;
  logic signed [SUM_W-1:0] step_sum_sw2;
  logic signed [SUM_W-1:0] step_sum_sw3;
  logic [COUNT_W-1:0] steps_sw1;
  logic [COUNT_W-1:0] steps_sw2;
  logic [COUNT_W-1:0] steps_sw3;
  logic [COUNT_W-1:0] acc_steps;
  logic signed [SUM_W-1:0] acc;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_sw1 <= 1'b0;
      valid_sw2 <= 1'b0;
      valid_sw3 <= 1'b0;
      first_sw1 <= 1'b0;
      first_sw2 <= 1'b0;
      first_sw3 <= 1'b0;
      acc       <= '0;
      acc_steps <= '0;
    end else begin
      valid_sw1 <= step_sw0;
      valid_sw2 <= valid_sw1;
      valid_sw3 <= valid_sw2;
      if (step_sw0) begin
        first_sw1 <= !sweep_open;
        steps_sw1 <= sweep_steps_now;
      end
      first_sw2 <= first_sw1;
      first_sw3 <= first_sw2;
      steps_sw2 <= steps_sw1;
      steps_sw3 <= steps_sw2;
      step_sum_sw2 <= step_sum_sw1;
      step_sum_sw3 <= step_sum_sw2;
      if (valid_sw3) begin
        acc       <= (first_sw3 ? SUM_W'(0) : acc) + step_sum_sw3;
        acc_steps <= steps_sw3;
      end
    end
  end

  // ==========================================================================
  // Selection model
  // ==========================================================================
  // req_*: the request waiting. best_*: rank order of section 4.5 of the
  // Interface Specification. sat_*: the lightest satisfying leg, the first
  // one on a tie, kept on its own.
  logic [UNSAT_W-1:0] req_unsat;
  logic have_q;
  logic [UNSAT_W-1:0] best_unsat_q;
  logic signed [SUM_W-1:0] best_weight_q;
  logic sat_have_q;
  logic signed [SUM_W-1:0] sat_min_q;
  logic [COUNT_W-1:0] found_q;

  logic req_sat;
  logic req_better;
  logic have_next;
  logic [UNSAT_W-1:0] best_unsat_next;
  logic signed [SUM_W-1:0] best_weight_next;
  logic sat_have_next;
  logic signed [SUM_W-1:0] sat_min_next;
  logic [COUNT_W-1:0] found_next;
  logic [LEG_W-1:0] found_expected;

  assign req_sat = req_unsat == '0;
  assign req_better = !have_q || req_unsat < best_unsat_q ||
      (req_unsat == best_unsat_q && acc < best_weight_q);

  always @(*) begin
    have_next        = have_q;
    best_unsat_next  = best_unsat_q;
    best_weight_next = best_weight_q;
    sat_have_next    = sat_have_q;
    sat_min_next     = sat_min_q;
    found_next       = found_q;
    if (sel_done) begin
      have_next = 1'b1;
      if (req_better) begin
        best_unsat_next  = req_unsat;
        best_weight_next = acc;
      end
      if (req_sat) begin
        found_next = found_q + COUNT_W'(found_q != '1);
        if (!sat_have_q || acc < sat_min_q) begin
          sat_min_next = acc;
        end
        sat_have_next = 1'b1;
      end
    end
  end

  assign found_expected = (found_next > COUNT_W'(LBP_MAX_LEGS)) ? LEG_W'(LBP_MAX_LEGS) :
      LEG_W'(found_next);

  always @(posedge clk) begin
    if (!rst_n || leg_win_start) begin
      have_q        <= 1'b0;
      best_unsat_q  <= '0;
      best_weight_q <= '0;
      sat_have_q    <= 1'b0;
      sat_min_q     <= '0;
      found_q       <= '0;
    end else begin
      have_q        <= have_next;
      best_unsat_q  <= best_unsat_next;
      best_weight_q <= best_weight_next;
      sat_have_q    <= sat_have_next;
      sat_min_q     <= sat_min_next;
      found_q       <= found_next;
    end
    if (leg_sel_req) req_unsat <= leg_sel_unsat;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The weight is the exact sum of the flipped priors, the best is first
  // in rank order with the earlier leg kept on a tie, a satisfying best is
  // the lightest satisfying leg, the found count saturates at the leg limit,
  // and a request is answered within DONE_LIMIT cycles
  always @(posedge clk) begin
    if (rst_n) begin
      if (sel_done) p_done_after_req : assert (pending);
      p_done_bound : assert (pending_age <= DONE_LIMIT);
      if (sel_done) p_flip_better : assert (sel_flip == req_better);
      if (!sel_done) p_flip_with_done : assert (!sel_flip);
      if (sel_done) p_weight_sum : assert (signed'(sel_best_weight) == best_weight_next);
      p_best_ranked :
      assert (sel_best_unsat == best_unsat_next && signed'(sel_best_weight) == best_weight_next);
      if (sat_have_next) begin
        p_best_lightest : assert (sel_best_unsat == '0 && signed'(sel_best_weight) == sat_min_next);
      end
      p_found_count : assert (sel_found == found_expected);
      if (have_next && sel_best_unsat == '0) p_converged_select : assert (sat_have_next);
    end
  end

  // Invariants that close the induction
  logic signed [SUM_W-1:0] part_total_sw2;
  logic [COUNT_W-1:0] latest_steps;
  logic signed [SUM_W-1:0] acc_bound;

  logic signed [SUM_W-1:0] step_max;
  logic signed [SUM_W-1:0] weight_max;

  assign step_max = SUM_W'(STEP_MAX);
  assign weight_max = SUM_W'(STEPS * STEP_MAX);
  assign acc_bound = signed'(SUM_W'(acc_steps)) * SUM_W'(STEP_MAX);

  assign latest_steps = valid_sw1 ? steps_sw1 : valid_sw2 ? steps_sw2 : valid_sw3 ? steps_sw3 :
      acc_steps;

  logic signed [SUM_W-1:0] group_sum_sw2[GROUPS];

  always @(posedge clk) group_sum_sw2 <= group_sum_sw1;

  logic parts_match_sw2;

  always @(*) begin
    parts_match_sw2 = 1'b1;
    for (int group = 0; group < GROUPS; group++) begin
      if (SUM_W'(signed'(dut.part_sw2_q[group*PART_W+:PART_W])) != group_sum_sw2[group]) begin
        parts_match_sw2 = 1'b0;
      end
    end
  end

  always @(*) begin
    part_total_sw2 = '0;
    for (int group = 0; group < GROUPS; group++) begin
      part_total_sw2 += SUM_W'(signed'(dut.part_sw2_q[group*PART_W+:PART_W]));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_pipe_valid :
      assert (dut.valid_sw1_q == valid_sw1 && dut.valid_sw2_q == valid_sw2 &&
                             dut.valid_sw3_q == valid_sw3 && dut.sweep_open_q == sweep_open);
      if (valid_sw1) p_pipe_first1 : assert (dut.first_sw1_q == first_sw1);
      if (valid_sw2) p_pipe_first2 : assert (dut.first_sw2_q == first_sw2);
      if (valid_sw3) p_pipe_first3 : assert (dut.first_sw3_q == first_sw3);
      if (valid_sw2) p_part_sum : assert (parts_match_sw2);
      if (valid_sw2) p_part_total : assert (part_total_sw2 == step_sum_sw2);
      if (valid_sw3) p_step_sum : assert (SUM_W'(signed'(dut.step_sw3_q)) == step_sum_sw3);
      if (valid_sw2) p_step_range2 : assert (step_sum_sw2 <= step_max && step_sum_sw2 >= -step_max);
      if (valid_sw3) p_step_range3 : assert (step_sum_sw3 <= step_max && step_sum_sw3 >= -step_max);
      if (valid_sw1) p_steps1 : assert (steps_sw1 <= STEPS && steps_sw1 != '0);
      if (valid_sw2) p_steps2 : assert (steps_sw2 <= STEPS && steps_sw2 != '0);
      if (valid_sw3) p_steps3 : assert (steps_sw3 <= STEPS && steps_sw3 != '0);
      if (valid_sw2 && !first_sw2)
        p_steps_chain2 :
        assert (valid_sw3 ? steps_sw2 == steps_sw3 + 1'b1 : steps_sw2 == acc_steps + 1'b1);
      if (valid_sw1 && !first_sw1)
        p_steps_chain1 :
        assert (valid_sw2 ?
          steps_sw1 == steps_sw2 + 1'b1 : valid_sw3 ? steps_sw1 == steps_sw3 + 1'b1 :
          steps_sw1 == acc_steps + 1'b1);
      if (valid_sw3 && !first_sw3) p_steps_chain3 : assert (steps_sw3 == acc_steps + 1'b1);
      if (valid_sw1 && first_sw1) p_steps_first1 : assert (steps_sw1 == 1);
      if (valid_sw2 && first_sw2) p_steps_first2 : assert (steps_sw2 == 1);
      if (valid_sw3 && first_sw3) p_steps_first3 : assert (steps_sw3 == 1);
      if (sweep_open)
        p_open_steps :
        assert (sweep_steps < STEPS && sweep_steps != '0 && sweep_steps == latest_steps);
      p_acc_range : assert (acc_steps <= STEPS && acc <= acc_bound && acc >= -acc_bound);
      p_weight_acc : assert (SUM_W'(signed'(dut.weight_q)) == acc);
      p_pending :
      assert (dut.req_pending_q == (pending && !sel_done) &&
                          (!pending || dut.req_unsat_q == req_unsat));
      if (!pending) p_age_idle : assert (pending_age == '0);
      if (dut.req_pending_q) begin
        p_age_drain :
        assert (pending_age <= DONE_LIMIT - 1 && (pending_age < 2 || !valid_sw1) &&
                              (pending_age < 3 || !valid_sw2) && (pending_age < 4 || !valid_sw3));
      end
      if (pending) p_pending_quiet : assert (!step_sw0 && !sweep_open && !swept);
      if (swept) p_swept_closed : assert (!sweep_open);
      p_best_state :
      assert (dut.have_best_q == have_next && dut.best_unsat_q == best_unsat_next &&
                             SUM_W'(signed'(dut.best_weight_q)) == best_weight_next);
      p_best_range : assert (best_weight_q <= weight_max && best_weight_q >= -weight_max);
      p_sat_state :
      assert (sat_have_q == (have_q && best_unsat_q == '0) &&
                            (!sat_have_q || sat_min_q == best_weight_q));
      p_found_state : assert ((found_q == '0) == !sat_have_q);
      p_done_state : assert (sel_done == dut.done_q);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      c_tie_kept :
      cover (sel_done && !sel_flip && req_unsat == best_unsat_q && acc == best_weight_q);
      c_sat_after_unsat : cover (sel_done && sel_flip && req_sat && have_q && best_unsat_q != '0);
      c_done_late : cover (sel_done && pending_age == DONE_LIMIT);
      c_two_found : cover (sel_done && found_q == 2'd1 && req_sat && !sel_flip);
    end
  end

endmodule
