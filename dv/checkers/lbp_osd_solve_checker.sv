// ============================================================================
// lbp_osd_solve_checker.sv : bound assertions for lbp_osd_solve
// ============================================================================

module lbp_osd_solve_checker #(
    parameter int COLS    = 64,
    parameter int ROW_W   = 65,
    parameter int ORDER_W = 5,
    parameter int CAND_W  = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sol_start,
    input logic [   ORDER_W-1:0] sol_order,
    input logic [     COLS-1:0]  elim_pivots,
    input logic [COLS*ROW_W-1:0] elim_basis,
    input logic                  sol_busy,
    input logic [    CAND_W-1:0] sol_free_count,
    input logic                  sol_cand_valid,
    input logic [    CAND_W-1:0] sol_cand_index,
    input logic                  sol_cand_last,
    input logic [     COLS-1:0]  sol_cand_x
);

  a_osd_solve_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({sol_start, sol_busy, sol_cand_valid, sol_cand_last}));
  a_osd_solve_x_known : assert property (@(posedge clk) disable iff (!rst_n)
      sol_cand_valid |-> !$isunknown({sol_cand_index, sol_cand_x}));

  // The array is held for the whole solve
  a_osd_solve_pivots_stable : assert property (@(posedge clk) disable iff (!rst_n)
      sol_busy && !sol_start |=> $stable(elim_pivots));

  // Candidate stream: index 0 first, one a cycle, the last at the free count
  a_osd_solve_first : assert property (@(posedge clk) disable iff (!rst_n)
      sol_cand_valid && !$past(sol_cand_valid) |-> sol_cand_index == '0);
  a_osd_solve_next : assert property (@(posedge clk) disable iff (!rst_n || sol_start)
      sol_cand_valid && !sol_cand_last |=> sol_cand_valid &&
          sol_cand_index == $past(sol_cand_index) + 1'b1);
  a_osd_solve_last : assert property (@(posedge clk) disable iff (!rst_n)
      sol_cand_valid |-> sol_cand_last == (sol_cand_index == sol_free_count));
  a_osd_solve_end : assert property (@(posedge clk) disable iff (!rst_n || sol_start)
      sol_cand_valid && sol_cand_last |=> !sol_cand_valid);
  a_osd_solve_order : assert property (@(posedge clk) disable iff (!rst_n)
      sol_busy && !sol_start |-> sol_free_count <= sol_order);

  // Every candidate solves each basis row
  function automatic bit solves(input logic [COLS-1:0] x);
    for (int stage = 0; stage < COLS; stage++) begin
      if (elim_pivots[stage] &&
          (^(elim_basis[stage*ROW_W+:COLS] & x)) != elim_basis[stage*ROW_W+COLS]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_osd_solve_solution : assert property (@(posedge clk) disable iff (!rst_n)
      sol_cand_valid |-> solves(sol_cand_x));

  // Order-1 candidates set one free column each, ascending
  a_osd_solve_free_bit : assert property (@(posedge clk) disable iff (!rst_n)
      sol_cand_valid && sol_cand_index != '0 |-> $countones(sol_cand_x & ~elim_pivots) == 1);
  a_osd_solve_base : assert property (@(posedge clk) disable iff (!rst_n)
      sol_cand_valid && sol_cand_index == '0 |-> (sol_cand_x & ~elim_pivots) == '0);
  a_osd_solve_ascending : assert property (@(posedge clk) disable iff (!rst_n || sol_start)
      sol_cand_valid && sol_cand_index > 1 |->
          (sol_cand_x & ~elim_pivots) > ($past(sol_cand_x) & ~elim_pivots));

endmodule
