// ============================================================================
// lbp_vpu_out_queue_checker.sv : bound assertions for lbp_vpu_out_queue
// ============================================================================

module lbp_vpu_out_queue_checker #(
    parameter int WIDTH = 64,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             head_valid,
    input logic [WIDTH-1:0] head_data,
    input logic [ ADDR_W:0] stored
);

  // Segments in the queue, in push order
  logic [WIDTH-1:0] order_model[$];
  logic [WIDTH-1:0] order_head;
  int unsigned      order_count;

  assign order_count = order_model.size();
  assign order_head  = order_count == 0 ? '0 : order_model[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_model.delete();
    end else begin
      if (pop && order_count != 0) void'(order_model.pop_front());
      if (push) order_model.push_back(push_data);
    end
  end

  // Pops only of a head, pushes only with room, never past the depth
  a_pop_head : assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  a_pop_nonempty : assert property (@(posedge clk) disable iff (!rst_n) pop |-> order_count != 0);
  a_push_room : assert property (@(posedge clk) disable iff (!rst_n)
      push && !pop |-> order_count < DEPTH);
  a_depth : assert property (@(posedge clk) disable iff (!rst_n) order_count <= DEPTH);

  // The RAM count and the head hold exactly the queued segments
  a_held : assert property (@(posedge clk) disable iff (!rst_n)
      order_count == int'(stored) + int'(head_valid));

  // Segments leave in push order, none lost or repeated
  a_head_order : assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> order_count != 0 && head_data == order_head);

  // A stored segment reaches the head in the next cycle
  a_head_next : assert property (@(posedge clk) disable iff (!rst_n)
      order_count != 0 && !head_valid |=> head_valid || order_count == 0);

endmodule
