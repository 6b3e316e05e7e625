// ============================================================================
// lbp_lfsr_lanes_formal.sv : formal harness for lbp_lfsr_lanes
// ============================================================================

module lbp_lfsr_lanes_formal (
    clk,
    rst_n,
    lfsr_seed_load,
    lfsr_seed,
    lfsr_gamma_min,
    lfsr_gamma_max,
    lfsr_draw
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int LANES = LBP_SWEEP_VARS;

  // Strengths of a group of lanes against their draws. The range latches
  // change only at a seed load, so the first draw after one load, from a
  // free seed, reaches every state of the Booth rows and every draw.
`ifndef LANE_FIRST
  `define LANE_FIRST 0
`endif
`ifndef LANE_GROUP
  `define LANE_GROUP 1
`endif
  localparam int LANE_FIRST = `LANE_FIRST;
  localparam int LANE_GROUP = `LANE_GROUP;
  localparam int GAMMA_W = LBP_GAMMA_W;
  localparam int DIGITS = 5;

  input logic clk;
  input logic rst_n;
  input logic lfsr_seed_load;
  input logic [31:0] lfsr_seed;
  input logic [GAMMA_W-1:0] lfsr_gamma_min;
  input logic [GAMMA_W-1:0] lfsr_gamma_max;
  input logic lfsr_draw;

  logic [LANES*GAMMA_W-1:0] lfsr_gamma;

  lbp_lfsr_lanes dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lfsr_seed_load(lfsr_seed_load),
      .lfsr_seed     (lfsr_seed),
      .lfsr_gamma_min(lfsr_gamma_min),
      .lfsr_gamma_max(lfsr_gamma_max),
      .lfsr_draw     (lfsr_draw),
      .lfsr_gamma    (lfsr_gamma)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Reference: the draws and strengths of the Interface Specification
  // ==========================================================================
  logic                      seeded = 1'b0;
  logic                      drawn = 1'b0;
  logic signed [GAMMA_W-1:0] range_min;
  logic signed [GAMMA_W-1:0] range_max;
  logic                      range_empty;
  logic        [        8:0] range_span;

  always @(posedge clk) begin
    if (!rst_n) begin
      seeded <= 1'b0;
    end else if (lfsr_seed_load) begin
      seeded    <= 1'b1;
      range_min <= lfsr_gamma_min;
      range_max <= lfsr_gamma_max;
    end
    drawn <= rst_n && seeded && lfsr_draw && !lfsr_seed_load;
  end

  assign range_empty = range_max < range_min;
  assign range_span = range_empty ? 9'd0 : 9'($signed(
      {range_max[GAMMA_W-1], range_max}
  ) - $signed(
      {range_min[GAMMA_W-1], range_min}
  ) + 1);

  // Booth digits and bias of the lanes, as values
  logic signed [17:0] digit_sum;
  logic        [15:0] bias_expected;
  logic               digits_legal;

  always @(*) begin
    digit_sum     = '0;
    bias_expected = {range_min, 8'd0};
    digits_legal  = 1'b1;
    for (int digit = 0; digit < DIGITS; digit++) begin
      int magnitude;
      magnitude = dut.digit_one_q[digit] ? 1 : dut.digit_two_q[digit] ? 2 : 0;
      if (dut.digit_one_q[digit] && dut.digit_two_q[digit]) digits_legal = 1'b0;
      if (dut.digit_neg_q[digit]) begin
        digit_sum     = digit_sum - 18'(magnitude << (2 * digit));
        bias_expected = bias_expected + 16'((1 - 512) << (2 * digit));
      end else begin
        digit_sum = digit_sum + 18'(magnitude << (2 * digit));
      end
    end
  end

  genvar lane;

  generate
    for (lane = LANE_FIRST; lane < LANE_FIRST + LANE_GROUP; lane = lane + 1) begin : g_lane
      localparam logic [5:0] INDEX = 6'(lane);

      // The strength of the lane's draw, as specified
      logic        [        7:0] draw;
      logic        [       16:0] product;
      logic        [GAMMA_W-1:0] gamma_expected;
      logic signed [GAMMA_W-1:0] gamma;

      assign draw = dut.g_lane[lane].draw;
      assign product = 17'(draw) * 17'(range_span);
      assign gamma_expected = range_min + product[15:8];
      assign gamma = lfsr_gamma[lane*GAMMA_W+:GAMMA_W];

      always @(posedge clk) begin
        if (rst_n && seeded) begin
          p_gamma_spec : assert (dut.g_lane[lane].scaled[15:8] == gamma_expected);
        end
        if (rst_n && drawn) begin
          p_gamma_range :
          assert (range_empty ? gamma == range_min : gamma >= range_min && gamma <= range_max);
        end
      end
    end
  endgenerate

  // The latched range and the stream history match the reference
  always @(posedge clk) begin
    if (rst_n && seeded) begin
      h_digits : assert (digits_legal && digit_sum == 18'(range_span));
      h_bias : assert (dut.bias_q == bias_expected);
    end
  end

endmodule
