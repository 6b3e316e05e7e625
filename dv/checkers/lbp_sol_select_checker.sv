// ============================================================================
// lbp_sol_select_checker.sv : bound assertions for the solution selector
// ============================================================================

module lbp_sol_select_checker #(
    parameter int LEG_W    = 5,
    parameter int UNSAT_W  = 11,
    parameter int WEIGHT_W = 20,
    parameter int MAX_LEGS = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                leg_win_start,
    input logic                leg_sel_req,
    input logic                sel_done,
    input logic                sel_flip,
    input logic [   LEG_W-1:0] sel_found,
    input logic [ UNSAT_W-1:0] sel_best_unsat,
    input logic [WEIGHT_W-1:0] sel_best_weight
);

  // Selections seen, read by testbenches to confirm the checker is bound
  int unsigned selections_checked;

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
      if (leg_sel_req) begin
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
  assert property (@(posedge clk) disable iff (!rst_n) leg_sel_req |-> !pending)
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
  // Cover points
  // --------------------------------------------------------------------------
  c_unsatisfiable : cover property (@(posedge clk) disable iff (!rst_n) sel_done && sel_found == '0);
  c_satisfied : cover property (@(posedge clk) disable iff (!rst_n) sel_done && sel_found != '0);

endmodule
