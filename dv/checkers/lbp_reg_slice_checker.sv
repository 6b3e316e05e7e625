// ============================================================================
// lbp_reg_slice_checker.sv : bound assertions for lbp_reg_slice
// ============================================================================

module lbp_reg_slice_checker #(
    parameter int WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  logic       push;
  logic       pop;
  logic [1:0] held;
  realtime    last_edge;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Words inside the slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 2'd0;
    end else begin
      held <= held + 2'(push) - 2'(pop);
    end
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
  a_reset_quiet : assert property (@(posedge clk) reset_seen && !rst_n |-> !s_ready && !m_valid);

  // No unknown handshake bits
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_valid, s_ready, m_valid, m_ready}));

  // Input side, held by the source
  a_s_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready |=> s_valid);
  a_s_stable : assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready |=> $stable(s_data));

  // Output side, held by the slice
  a_m_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> m_valid);
  a_m_stable : assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> $stable(m_data));

  // Words leave in order, none lost or repeated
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
      if (push) order_model.push_back(s_data);
    end
  end

  a_m_order : assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> !order_empty && m_data == order_head);

  // Occupancy and full throughput
  a_held_range : assert property (@(posedge clk) disable iff (!rst_n) held <= 2);
  a_m_valid_held : assert property (@(posedge clk) disable iff (!rst_n) m_valid == (held != 0));
  a_ready_room : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> s_ready == (held < 2));

  // A taken word frees the input in the next cycle
  a_ready_returns : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && m_ready |=> s_ready);

  // s_ready is a flop output. Outside reset it may change only at a clock
  // edge, which catches any combinational path from m_ready.
  always @(posedge clk) last_edge <= $realtime;

  always @(s_ready) begin
    if (rst_n) begin
      a_ready_registered : assert ($realtime == last_edge)
      else $error("s_ready changed between clock edges");
    end
  end

endmodule
