// ============================================================================
// lbp_cnp_queue_checker.sv : bound assertions for the check-node queue pops
// ============================================================================

// Bound into lbp_cnp_array.
module lbp_cnp_queue_checker (
    input logic clk,
    input logic rst_n,
    input logic sch_valid_out,
    input logic segq_valid_out,
    input logic rowq_valid_out
);

  // Copies seen equal to the OUT valid, read by testbenches to confirm the
  // checker is bound
  int unsigned copies_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copies_checked <= 0;
    end else if (sch_valid_out) begin
      copies_checked <= copies_checked + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Pop copies
  // --------------------------------------------------------------------------
  a_segq_copy :
  assert property (@(posedge clk) disable iff (!rst_n) segq_valid_out == sch_valid_out)
  else $error("segment queue pop copy %0b, sch_valid_out %0b", segq_valid_out, sch_valid_out);

  a_rowq_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rowq_valid_out == sch_valid_out)
  else $error("row queue pop copy %0b, sch_valid_out %0b", rowq_valid_out, sch_valid_out);

endmodule
