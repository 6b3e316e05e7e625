// ============================================================================
// lbp_rst_sync_checker.sv : bound assertions for lbp_rst_sync
// ============================================================================

module lbp_rst_sync_checker #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_in_n,
    input logic rst_out_n
);

  int      high_edges;
  realtime last_edge;

  initial begin
    a_stages : assert (STAGES >= 2)
    else $error("lbp_rst_sync needs at least two stages");
  end

  // Clock edges sampled with rst_in_n high since it was last asserted
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      high_edges <= 0;
    end else if (high_edges < STAGES) begin
      high_edges <= high_edges + 1;
    end
  end

  a_assert_async : assert property (@(posedge clk) !rst_in_n |-> !rst_out_n);
  a_release_count : assert property (@(posedge clk) rst_out_n == (high_edges == STAGES));

  // Release only on a clock edge
  always @(posedge clk) last_edge <= $realtime;

  always @(posedge rst_out_n) begin
    a_release_on_edge : assert ($realtime == last_edge && rst_in_n)
    else $error("rst_out_n released between clock edges");
  end

endmodule
