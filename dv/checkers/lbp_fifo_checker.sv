// ============================================================================
// lbp_fifo_checker.sv : bound assertions for lbp_fifo
// ============================================================================

module lbp_fifo_checker #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH):0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Parameters
  initial begin
    a_depth_pow2 : assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("lbp_fifo DEPTH must be a power of two, at least 2");
  end

  // The internal reset can start low at power-on without a falling edge,
  // and then the flops reset only at the first clock edge, so that edge is
  // not checked
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Reset
  a_reset_quiet : assert property (@(posedge clk) reset_seen && !rst_n |-> !in_ready && !out_valid && count == 0);

  // No unknown handshake bits
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({in_valid, in_ready, out_valid, out_ready}));

  // Input side, held by the source
  a_in_hold : assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid);
  a_in_stable : assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> $stable(in_data));

  // Output side, held by the FIFO
  a_out_hold : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid);
  a_out_stable : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> $stable(out_data));
  a_out_known : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !$isunknown(out_data));

  // Words leave in push order, none lost or repeated
  logic [WIDTH-1:0] order_model[$];
  logic [WIDTH-1:0] order_head;
  logic             order_empty;

  assign order_empty = order_model.size() == 0;
  assign order_head  = order_empty ? '0 : order_model[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_model.delete();
    end else begin
      if (pop && !order_empty) void'(order_model.pop_front());
      if (push) order_model.push_back(in_data);
    end
  end

  a_out_order : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !order_empty && out_data == order_head);

  // Occupancy
  a_count_range : assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);
  a_no_pop_empty : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (count != 0));
  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> int'(count) == int'($past(count)) + int'($past(push)) - int'($past(pop)));

  // A push into a full FIFO is legal only together with a pop
  a_full_push_pops : assert property (@(posedge clk) disable iff (!rst_n)
      push && int'(count) == DEPTH |-> pop);
  a_ready_rule : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> in_ready == (int'(count) < DEPTH || out_ready));

  // A sink that takes a word frees the input in the same cycle
  a_ready_drained : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && out_ready |-> in_ready);

endmodule
