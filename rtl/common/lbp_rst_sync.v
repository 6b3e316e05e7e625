// ============================================================================
// lbp_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

module lbp_rst_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // The last stage drives asynchronous resets downstream by design
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Synchronizer chain
  // These flops form one synchronizer. The layout flow must keep them
  // adjacent and must not duplicate or retime them.
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = sync_q[STAGES-1];

endmodule
