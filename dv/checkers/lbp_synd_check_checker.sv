// ============================================================================
// lbp_synd_check_checker.sv : bound assertions for the syndrome checker
// ============================================================================

module lbp_synd_check_checker #(
    parameter int LANES   = 8,
    parameter int CHECKS  = 256,
    parameter int UNSAT_W = 11
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sch_pass_start,
    input logic               sch_valid_rx,
    input logic [  LANES-1:0] chk_syn_bit_rx,
    input logic [UNSAT_W-1:0] chk_unsat,
    input logic [ CHECKS-1:0] chk_fold,
    input logic               chk_iter_fail,
    input logic [        1:0] chk_iter_id
);

  // Cycles seen, read by testbenches to confirm the checker is bound
  int unsigned cycles_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_checked <= 0;
    end else begin
      cycles_checked <= cycles_checked + 1;
    end
  end

  a_unsat_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(chk_unsat) <= CHECKS)
  else $error("unsatisfied count %0d above %0d", chk_unsat, CHECKS);

  // Within a pass the count only grows, and it returns to zero only when a
  // new pass clears it
  a_unsat_grows :
  assert property (@(posedge clk) disable iff (!rst_n) chk_unsat != $past(
      chk_unsat
  ) |-> chk_unsat > $past(
      chk_unsat
  ) || chk_unsat == '0)
  else $error("unsatisfied count fell from %0d to %0d", $past(chk_unsat), chk_unsat);

  a_results_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({chk_unsat, chk_fold}))
  else $error("unknown checker result");

  a_syn_known :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_rx |-> !$isunknown(chk_syn_bit_rx))
  else $error("unknown syndrome bit at RX");

  // No count change in the cycle a pass starts, since nothing of the new
  // pass has reached RX
  a_quiet_start :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pass_start |=> $stable(
      chk_unsat
  ) && $stable(
      chk_fold
  ))
  else $error("result changed one cycle after a pass start");

  // --------------------------------------------------------------------------
  // Iteration result
  // --------------------------------------------------------------------------
  a_iter_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_start |=> chk_iter_id == 2'b00 && !chk_iter_fail)
  else $error("iteration result not cleared by a pass start");

  a_iter_fail_named :
  assert property (@(posedge clk) disable iff (!rst_n) chk_iter_fail |-> chk_iter_id[1])
  else $error("iteration failure without an iteration");

  // Within an iteration the flag only rises. A pass start aside, the name
  // moves only to the next iteration.
  a_iter_fail_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_iter_fail && !sch_pass_start |=> chk_iter_fail || chk_iter_id != $past(chk_iter_id))
  else $error("iteration failure dropped within its iteration");

  a_iter_name_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_iter_id[1] && !sch_pass_start |=>
      chk_iter_id == $past(chk_iter_id) || chk_iter_id == {1'b1, !$past(chk_iter_id[0])})
  else $error("iteration name jumped from %0d to %0d", $past(chk_iter_id), chk_iter_id);

endmodule
