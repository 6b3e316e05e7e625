// ============================================================================
// lbp_sol_select_checker.sv : bound assertions for the solution selector
// ============================================================================

module lbp_sol_select_checker #(
    parameter int              LEG_W     = 5,
    parameter int              UNSAT_W   = 11,
    parameter int              WEIGHT_W  = 20,
    parameter int              MAX_LEGS  = 16,
    parameter int              POSITIONS = 64,
    parameter int              PRIOR_W   = 8,
    parameter int              OP_W      = 3,
    parameter logic [OP_W-1:0] LEG_END   = OP_W'(4),
    parameter logic [OP_W-1:0] APPLY     = OP_W'(6)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         leg_win_start,
    input logic                         leg_sweep_valid_sw0,
    input logic [             OP_W-1:0] leg_sweep_op_sw0,
    input logic                         leg_sweep_last_sw0,
    input logic [POSITIONS*PRIOR_W-1:0] ctx_prior_sw1,
    input logic [        POSITIONS-1:0] vpu_cand_sw1,
    input logic [        POSITIONS-1:0] vpu_apply_sw3,
    input logic                         leg_sel_req,
    input logic [          UNSAT_W-1:0] leg_sel_unsat,
    input logic                         leg_osd_active,
    input logic                         osd_sel_req,
    input logic [          UNSAT_W-1:0] osd_sel_unsat,
    input logic                         osd_sweep_valid_sw0,
    input logic [             OP_W-1:0] osd_sweep_op_sw0,
    input logic                         osd_sweep_last_sw0,
    input logic                         sel_done,
    input logic                         sel_flip,
    input logic [            LEG_W-1:0] sel_found,
    input logic [          UNSAT_W-1:0] sel_best_unsat,
    input logic [         WEIGHT_W-1:0] sel_best_weight
);

  // Selections seen, read by testbenches to confirm the checker is bound
  int unsigned selections_checked;

  // Requests and sweeps of the leg controller, or of lbp_osd while it holds
  // the window
  logic               sel_req;
  logic [UNSAT_W-1:0] sel_unsat;
  logic               sel_osd;
  logic               sweep_valid;
  logic [   OP_W-1:0] sweep_op;
  logic               sweep_last;

  assign sel_req     = leg_sel_req || (leg_osd_active && osd_sel_req);
  assign sel_unsat   = leg_osd_active ? osd_sel_unsat : leg_sel_unsat;
  assign sel_osd     = leg_osd_active && osd_sel_req;
  assign sweep_valid = leg_sweep_valid_sw0 || (leg_osd_active && osd_sweep_valid_sw0);
  assign sweep_op    = leg_osd_active ? (osd_sweep_valid_sw0 ? osd_sweep_op_sw0 : '0) :
      leg_sweep_op_sw0;
  assign sweep_last  = leg_sweep_last_sw0 ||
      (leg_osd_active && osd_sweep_valid_sw0 && osd_sweep_last_sw0);

  logic pending;
  logic first_leg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending            <= 1'b0;
      first_leg          <= 1'b1;
      selections_checked <= 0;
    end else if (leg_win_start) begin
      pending   <= 1'b0;
      first_leg <= 1'b1;
    end else begin
      if (sel_req) begin
        pending <= 1'b1;
      end else if (sel_done) begin
        pending <= 1'b0;
      end
      if (sel_done) begin
        first_leg          <= 1'b0;
        selections_checked <= selections_checked + 1;
      end
    end
  end

  // A satisfying solution once found stays the best kind
  a_found_best_sat :
  assert property (@(posedge clk) disable iff (!rst_n) sel_found != '0 |-> sel_best_unsat == '0)
  else
    $error("%0d satisfying legs found but the best has %0d unsatisfied", sel_found, sel_best_unsat);

  a_found_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sel_found) <= MAX_LEGS)
  else $error("found count %0d above %0d", sel_found, MAX_LEGS);

  a_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) sel_req |-> !pending)
  else $error("selection requested while one is pending");

  a_done_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) sel_done |-> pending)
  else $error("sel_done without a request");

  a_flip_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) sel_flip |-> sel_done)
  else $error("sel_flip outside sel_done");

  a_first_leg_best :
  assert property (@(posedge clk) disable iff (!rst_n) sel_done && first_leg |-> sel_flip)
  else $error("first leg of a window did not become best");

  a_best_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !sel_done && !$past(
      leg_win_start
  ) |-> $stable(
      sel_best_unsat
  ) && $stable(
      sel_best_weight
  ) && $stable(
      sel_found
  ))
  else $error("best changed outside sel_done");

  // --------------------------------------------------------------------------
  // Selection model
  // --------------------------------------------------------------------------
  // The weight of the last leg-end or apply sweep as the flat sum of the
  // priors of the set candidate bits (apply: the written bits, three cycles
  // after the request, with the priors of the step), and the rank order of
  // the Interface Specification (section 4.5) kept beside the lightest
  // satisfying candidate. A post-processed candidate is ranked but never
  // counted as a satisfying leg.
  localparam int DONE_LIMIT = 5;

  logic                      step_sw0;
  logic                      step_sw1;
  logic                      open_sw1;
  logic signed [       31:0] step_sum_sw1;
  logic                      apply_sw0;
  logic        [        2:0] apply_pipe;
  logic        [        2:0] apply_open_pipe;
  logic [POSITIONS*PRIOR_W-1:0] apply_prior_sw2;
  logic [POSITIONS*PRIOR_W-1:0] apply_prior_sw3;
  logic signed [       31:0] apply_sum_sw3;
  logic                      req_osd;
  logic signed [       31:0] weight;
  logic                      sweep_open;
  logic        [UNSAT_W-1:0] req_unsat;
  logic                      have_best;
  logic        [UNSAT_W-1:0] best_unsat;
  logic signed [       31:0] best_weight;
  logic                      sat_have;
  logic signed [       31:0] sat_min;
  int unsigned               found;
  logic                      better;
  logic                      req_sat;
  logic                      sat_have_next;
  logic signed [       31:0] sat_min_next;
  int unsigned               found_next;

  assign step_sw0  = sweep_valid && sweep_op == LEG_END;
  assign apply_sw0 = sweep_valid && sweep_op == APPLY;

  always_comb begin
    step_sum_sw1  = 0;
    apply_sum_sw3 = 0;
    for (int pos = 0; pos < POSITIONS; pos++) begin
      if (vpu_cand_sw1[pos]) step_sum_sw1 += 32'(signed'(ctx_prior_sw1[pos*PRIOR_W+:PRIOR_W]));
      if (vpu_apply_sw3[pos]) begin
        apply_sum_sw3 += 32'(signed'(apply_prior_sw3[pos*PRIOR_W+:PRIOR_W]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apply_pipe[0]) apply_prior_sw2 <= ctx_prior_sw1;
    if (apply_pipe[1]) apply_prior_sw3 <= apply_prior_sw2;
  end

  assign req_sat = req_unsat == '0;
  assign better = !have_best || req_unsat < best_unsat ||
      (req_unsat == best_unsat && weight < best_weight);
  assign sat_have_next = sat_have || req_sat;
  assign sat_min_next = (req_sat && (!sat_have || weight < sat_min)) ? weight : sat_min;
  assign found_next = found + ((req_sat && !req_osd) ? 1 : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_sw1    <= 1'b0;
      open_sw1    <= 1'b0;
      apply_pipe  <= '0;
      apply_open_pipe <= '0;
      req_osd     <= 1'b0;
      sweep_open  <= 1'b0;
      weight      <= 0;
      req_unsat   <= '0;
      have_best   <= 1'b0;
      best_unsat  <= '0;
      best_weight <= 0;
      sat_have    <= 1'b0;
      sat_min     <= 0;
      found       <= 0;
    end else begin
      step_sw1 <= step_sw0;
      apply_pipe <= {apply_pipe[1:0], apply_sw0};
      apply_open_pipe <= {apply_open_pipe[1:0], sweep_open};
      if (step_sw0 || apply_sw0) begin
        open_sw1   <= sweep_open;
        sweep_open <= !sweep_last;
      end
      if (step_sw1) weight <= (open_sw1 ? weight : 0) + step_sum_sw1;
      if (apply_pipe[2]) weight <= (apply_open_pipe[2] ? weight : 0) + apply_sum_sw3;
      if (sel_req) begin
        req_unsat <= sel_unsat;
        req_osd   <= sel_osd;
      end
      if (leg_win_start) begin
        have_best <= 1'b0;
        sat_have  <= 1'b0;
        found     <= 0;
      end else if (sel_done) begin
        have_best <= 1'b1;
        if (better) begin
          best_unsat  <= req_unsat;
          best_weight <= weight;
        end
        sat_have <= sat_have_next;
        sat_min  <= sat_min_next;
        found    <= found_next;
      end
    end
  end

  a_flip_better :
  assert property (@(posedge clk) disable iff (!rst_n) sel_done |-> sel_flip == better)
  else $error("sel_flip %0b against rank order %0b", sel_flip, better);

  a_weight_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_done && sel_flip |-> 32'(signed'(sel_best_weight)) == weight)
  else $error("best weight %0d, flipped priors sum to %0d", signed'(sel_best_weight), weight);

  a_best_ranked :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_done && !better |-> sel_best_unsat == best_unsat &&
      32'(signed'(sel_best_weight)) == best_weight)
  else $error("best changed by a leg that ranks no better");

  a_best_lightest :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_done && sat_have_next |-> sel_best_unsat == '0 &&
      32'(signed'(sel_best_weight)) == sat_min_next)
  else
    $error(
        "best (%0d, %0d) is not the lightest satisfying leg (%0d)",
        sel_best_unsat,
        signed'(sel_best_weight),
        sat_min_next
    );

  a_found_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_done |-> int'(sel_found) == ((found_next > MAX_LEGS) ? MAX_LEGS : found_next))
  else $error("found count %0d, satisfying legs %0d", sel_found, found_next);

  // A satisfying best comes only from a satisfying leg of this window
  a_converged_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_done && sel_best_unsat == '0 |-> sat_have_next)
  else $error("best with no unsatisfied check but no satisfying leg");

  // The apply steps of a sweep never meet the leg-end steps of another
  a_apply_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(step_sw1 && apply_pipe[2]))
  else $error("apply step summed beside a leg-end step");

  a_osd_no_solution_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_done && req_osd |-> sel_found == $past(sel_found))
  else $error("post-processed candidate counted as a satisfying leg");

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sel_req |-> ##[1:DONE_LIMIT] sel_done)
  else $error("selection not done within %0d cycles", DONE_LIMIT);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_unsatisfiable :
  cover property (@(posedge clk) disable iff (!rst_n) sel_done && sel_found == '0);
  c_satisfied :
  cover property (@(posedge clk) disable iff (!rst_n) sel_done && sel_found != '0);
  c_osd_taken :
  cover property (@(posedge clk) disable iff (!rst_n) sel_done && req_osd && sel_flip);
  c_apply_step :
  cover property (@(posedge clk) disable iff (!rst_n) apply_pipe[2]);

endmodule
