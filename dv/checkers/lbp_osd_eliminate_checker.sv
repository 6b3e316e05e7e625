// ============================================================================
// lbp_osd_eliminate_checker.sv : bound assertions for lbp_osd_eliminate
// ============================================================================

module lbp_osd_eliminate_checker #(
    parameter int COLS  = 64,
    parameter int ROW_W = 65
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  elim_start,
    input logic                  row_valid_e0,
    input logic [     COLS-1:0]  link_valid,
    input logic                  last_out_valid,
    input logic                  last_out_r,
    input logic [     COLS-1:0]  elim_pivots,
    input logic [COLS*ROW_W-1:0] elim_basis,
    input logic                  elim_inconsistent,
    input logic                  elim_busy
);

  logic clear;

  assign clear = !rst_n || elim_start;

  a_osd_elim_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({row_valid_e0, link_valid, last_out_valid, elim_pivots, elim_inconsistent,
                   elim_busy}));

  // Start empties every stage and clears the flag
  a_osd_elim_start_clear : assert property (@(posedge clk) disable iff (!rst_n)
      elim_start |=> elim_pivots == '0 && link_valid[COLS-1:1] == '0 && !elim_inconsistent);

  // Basis rows: leading 1 in their own column, written once
  for (genvar stage = 0; stage < COLS; stage++) begin : g_stage
    a_osd_basis_lead : assert property (@(posedge clk) disable iff (!rst_n)
        elim_pivots[stage] |-> elim_basis[stage*ROW_W+stage] &&
            (elim_basis[stage*ROW_W+:COLS] & ((COLS'(1) << stage) - COLS'(1))) == '0);
    a_osd_basis_stable : assert property (@(posedge clk) disable iff (!rst_n)
        elim_pivots[stage] && !elim_start |=> elim_pivots[stage] &&
            $stable(elim_basis[stage*ROW_W+:ROW_W]));
  end

  // Rows into stage 0 = rows taken + rows out of stage 63 + rows in flight
  int rows_in;
  int rows_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_in  <= 0;
      rows_out <= 0;
    end else if (elim_start) begin
      rows_in  <= 0;
      rows_out <= 0;
    end else begin
      rows_in  <= rows_in + int'(row_valid_e0);
      rows_out <= rows_out + int'(last_out_valid);
    end
  end

  a_osd_rows_balance : assert property (@(posedge clk) disable iff (clear)
      rows_in == $countones(elim_pivots) + rows_out + $countones(link_valid[COLS-1:1]));

  // The flag is sticky and set only by a row with r = 1 leaving the array
  a_osd_elim_flag_sticky : assert property (@(posedge clk) disable iff (clear)
      elim_inconsistent |=> elim_inconsistent || elim_start);
  a_osd_elim_flag_cause : assert property (@(posedge clk) disable iff (!rst_n)
      !elim_inconsistent && !elim_start ##1 elim_inconsistent |-> $past(last_out_valid && last_out_r));

  a_osd_elim_busy : assert property (@(posedge clk) disable iff (!rst_n)
      elim_busy == (link_valid[COLS-1:1] != '0));

endmodule
