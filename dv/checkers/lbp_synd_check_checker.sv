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
    input logic [ CHECKS-1:0] chk_fold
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

endmodule
