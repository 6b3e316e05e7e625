// ============================================================================
// lbp_osd_collect_checker.sv : bound assertions for lbp_osd_collect
// ============================================================================

module lbp_osd_collect_checker #(
    parameter int LANES  = 8,
    parameter int ROW_W  = 65,
    parameter int PEND_W = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   col_start,
    input logic                   seg_valid_c1,
    input logic                   end_c2,
    input logic [      LANES-1:0] push,
    input logic [      LANES-1:0] pop,
    input logic [      LANES-1:0] row_valid,
    input logic [     PEND_W-1:0] pending,
    input logic [LANES*ROW_W-1:0] push_row,
    input logic                   col_hold_hz,
    input logic                   col_row_valid_e0,
    input logic [      ROW_W-1:0] col_row_e0,
    input logic                   col_empty
);

  // Reset and start both clear the collector
  logic clear;

  assign clear = !rst_n || col_start;

  // No unknown control bits
  a_osd_collect_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({col_hold_hz, col_row_valid_e0, col_empty, push, pop, end_c2}));
  a_osd_collect_e0_known : assert property (@(posedge clk) disable iff (!rst_n)
      col_row_valid_e0 |-> !$isunknown(col_row_e0));

  // Cleared at every start, not only at reset
  a_osd_collect_start_clear : assert property (@(posedge clk) disable iff (!rst_n)
      col_start |=> row_valid == '0 && pending == '0 && !col_row_valid_e0 && !end_c2 &&
          !col_hold_hz);

  // One row a cycle to E0, and none waits while the arbiter idles
  a_osd_collect_one_pop : assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));
  a_osd_collect_pops_any : assert property (@(posedge clk) disable iff (!rst_n)
      (pop != '0) == (row_valid != '0));
  a_osd_collect_e0_follows : assert property (@(posedge clk) disable iff (!rst_n)
      !col_start |=> col_row_valid_e0 == ($past(pop) != '0));

  // Rows waiting
  a_osd_collect_count : assert property (@(posedge clk) disable iff (!rst_n)
      1 |-> int'(pending) == $countones(row_valid));

  // A group end pushes only after every earlier row has left or is leaving
  a_osd_collect_batch : assert property (@(posedge clk) disable iff (!rst_n)
      end_c2 |-> (row_valid & ~pop) == '0);

  // Each offered row is pushed into a lane with room, and each push leaves
  // for E0 once, in push order within its lane
  logic [ROW_W-1:0] lane_model [LANES][$];
  logic [ROW_W-1:0] popped_row;
  logic             popped_valid;
  bit               order_error;
  bit               push_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) lane_model[lane].delete();
      popped_valid <= 1'b0;
      order_error  <= 1'b0;
      push_full    <= 1'b0;
    end else if (col_start) begin
      for (int lane = 0; lane < LANES; lane++) lane_model[lane].delete();
      popped_valid <= 1'b0;
      order_error  <= 1'b0;
      push_full    <= 1'b0;
    end else begin
      popped_valid <= 1'b0;
      order_error  <= 1'b0;
      push_full    <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (pop[lane]) begin
          if (lane_model[lane].size() == 0) begin
            order_error <= 1'b1;
          end else begin
            popped_row   <= lane_model[lane].pop_front();
            popped_valid <= 1'b1;
          end
        end
        if (push[lane]) begin
          if (row_valid[lane] && !pop[lane]) push_full <= 1'b1;
          lane_model[lane].push_back(push_row[lane*ROW_W+:ROW_W]);
        end
      end
    end
  end

  a_osd_collect_no_drop : assert property (@(posedge clk) disable iff (clear)
      !order_error && !push_full && (!popped_valid || (col_row_valid_e0 && col_row_e0 == popped_row)));

  // A collector hold is bounded
  int hold_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_run <= 0;
    end else begin
      hold_run <= col_hold_hz ? hold_run + 1 : 0;
    end
  end

  a_osd_hold_bound : assert property (@(posedge clk) disable iff (clear) hold_run <= LANES - 1);

  // The drain sees a row at C1, C2, in a lane register and at E0
  a_osd_collect_empty : assert property (@(posedge clk) disable iff (!rst_n)
      col_empty |-> !seg_valid_c1 && !end_c2 && row_valid == '0 && !col_row_valid_e0);

endmodule
