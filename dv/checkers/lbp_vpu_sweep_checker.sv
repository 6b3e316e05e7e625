// ============================================================================
// lbp_vpu_sweep_checker.sv : bound assertions for lbp_vpu_sweep
// ============================================================================

module lbp_vpu_sweep_checker #(
    parameter int OP_W = 3
) (
    input logic            clk,
    input logic            rst_n,
    input logic            valid_sw1_q,
    input logic [OP_W-1:0] op_sw1_q
);

`include "lbp_build.vh"
`include "lbp_defs.vh"

  // The flops take their reset values at the first clock edge when the
  // reset starts low without a falling edge, so that edge is not checked
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // A step is valid exactly when it carries an operation. The mix bit is
  // left unchecked because it has a meaning only with a LEG_END step.
  a_valid_has_op :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_sw1_q == (op_sw1_q != LBP_SWEEP_NONE));

endmodule
