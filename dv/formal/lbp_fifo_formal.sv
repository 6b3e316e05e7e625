// ============================================================================
// lbp_fifo_formal.sv : formal harness for lbp_fifo
// ============================================================================

module lbp_fifo_formal #(
    parameter int WIDTH   = 3,
    parameter int DEPTH   = 4,
    parameter int USE_RAM = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam int PTR_W = $clog2(DEPTH);

  logic                 in_ready;
  logic                 out_valid;
  logic [    WIDTH-1:0] out_data;
  logic [      PTR_W:0] count;
  logic                 push;
  logic                 pop;

  lbp_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .USE_RAM(USE_RAM)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  logic opened = 1'b0;

  always @(posedge clk) opened <= rst_n;

  // Reference queue
  logic [WIDTH-1:0] model_data [DEPTH];
  logic [PTR_W-1:0] model_head;
  logic [  PTR_W:0] model_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head  <= '0;
      model_count <= '0;
    end else begin
      if (push) model_data[PTR_W'(model_head + model_count[PTR_W-1:0])] <= in_data;
      if (pop) model_head <= model_head + 1'b1;
      model_count <= model_count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  // Source holds an offered word
  logic             held_valid = 1'b0;
  logic [WIDTH-1:0] held_data;

  always @(posedge clk) begin
    held_valid <= rst_n && in_valid && !in_ready;
    held_data  <= in_data;
  end

  always @(*) if (held_valid) assume (in_valid && in_data == held_data);

  // Properties
  logic             out_wait = 1'b0;
  logic [WIDTH-1:0] out_last;

  always @(posedge clk) begin
    out_wait <= rst_n && out_valid && !out_ready;
    out_last <= out_data;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_count : assert (count == model_count);
      p_valid : assert (out_valid == (model_count != 0));
      p_data : assert (!out_valid || out_data == model_data[model_head]);
      p_ready : assert (!opened || in_ready == (model_count < DEPTH || out_ready));
      p_out_hold : assert (!out_wait || (out_valid && out_data == out_last));
      p_drained : assert (!opened || !out_ready || in_ready);
    end
  end

endmodule
