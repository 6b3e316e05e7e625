// ============================================================================
// lbp_vpu_out_queue_formal.sv : formal harness for lbp_vpu_out_queue
// ============================================================================

module lbp_vpu_out_queue_formal #(
    parameter int WIDTH  = 3,
    parameter int DEPTH  = 4,
    parameter int ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  logic             head_valid;
  logic [WIDTH-1:0] head_data;

  lbp_vpu_out_queue #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Reference queue
  logic [ WIDTH-1:0] model_data [DEPTH];
  logic [ADDR_W-1:0] model_head;
  logic [  ADDR_W:0] model_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head  <= '0;
      model_count <= '0;
    end else begin
      if (push) model_data[ADDR_W'(model_head + model_count[ADDR_W-1:0])] <= push_data;
      if (pop) model_head <= model_head + 1'b1;
      model_count <= model_count + (ADDR_W + 1)'(push) - (ADDR_W + 1)'(pop);
    end
  end

  // The scheduler pops only a head and keeps the flight within the depth
  always @(*) begin
    if (rst_n) begin
      assume (!pop || head_valid);
      assume (!push || model_count < DEPTH);
    end
  end

  // A stored segment reaches the head within one cycle
  logic head_late = 1'b0;

  always @(posedge clk) head_late <= rst_n && model_count != 0 && !head_valid;

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      p_data : assert (!head_valid || head_data == model_data[model_head]);
      p_empty : assert (model_count != 0 || !head_valid);
      p_head_bound : assert (!head_late || model_count == 0 || head_valid);
    end
  end

endmodule
