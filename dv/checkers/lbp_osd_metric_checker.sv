// ============================================================================
// lbp_osd_metric_checker.sv : bound assertions for lbp_osd_metric
// ============================================================================

module lbp_osd_metric_checker #(
    parameter int COLS    = 64,
    parameter int PRIOR_W = 8,
    parameter int CAND_W  = 5,
    parameter int DW_W    = 14
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     met_start,
    input logic [COLS*PRIOR_W-1:0]  met_prior,
    input logic [        COLS-1:0]  met_flip,
    input logic                     sol_cand_valid,
    input logic [      CAND_W-1:0]  sol_cand_index,
    input logic                     sol_cand_last,
    input logic [        COLS-1:0]  sol_cand_x,
    input logic                     met_done,
    input logic [      CAND_W-1:0]  met_choice,
    input logic [        DW_W-1:0]  met_dw,
    input logic [        COLS-1:0]  met_d
);

  a_osd_metric_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(met_done) && (!met_done || !$isunknown({met_choice, met_dw, met_d})));

  // Priors and e stay put while candidates are in the pipeline
  a_osd_metric_inputs_stable : assert property (@(posedge clk) disable iff (!rst_n || met_start)
      sol_cand_valid |=> $stable(met_prior) && $stable(met_flip));

  // dw of each candidate, summed here in plain order
  function automatic int weight_change(input logic [COLS-1:0] x);
    int sum = 0;
    for (int col = 0; col < COLS; col++) begin
      if (x[col]) begin
        sum += met_flip[col] ? -int'($signed(met_prior[col*PRIOR_W+:PRIOR_W]))
                             : int'($signed(met_prior[col*PRIOR_W+:PRIOR_W]));
      end
    end
    return sum;
  endfunction

  // The least dw, the first candidate of it, and done after the last
  int       best_dw;
  int       best_index;
  bit       seen;
  int       since_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen       <= 1'b0;
      since_last <= -1;
    end else if (met_start) begin
      seen       <= 1'b0;
      since_last <= -1;
    end else begin
      if (sol_cand_valid && (!seen || weight_change(sol_cand_x) < best_dw)) begin
        best_dw    <= weight_change(sol_cand_x);
        best_index <= int'(sol_cand_index);
        seen       <= 1'b1;
      end
      if (sol_cand_valid && sol_cand_last) since_last <= 0;
      else if (since_last >= 0) since_last <= since_last + 1;
    end
  end

  a_osd_metric_choice : assert property (@(posedge clk) disable iff (!rst_n || met_start)
      met_done |-> seen && int'(met_choice) == best_index && int'($signed(met_dw)) == best_dw &&
          weight_change(met_d) == best_dw);
  a_osd_metric_done_time : assert property (@(posedge clk) disable iff (!rst_n || met_start)
      met_done |-> since_last == 3);
  a_osd_metric_done_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      met_done |=> !met_done);

endmodule
