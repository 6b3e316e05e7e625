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

  // The draws task checks the draws of all lanes against the specified
  // LFSRs. Each gamma task checks the strengths of one group of lanes
  // against their draws, because a solver query over all 64 Booth sums
  // at once takes minutes.
`ifdef DRAWS
  localparam int LANE_FIRST = 0;
  localparam int LANE_GROUP = LANES;
`else
`ifndef LANE_FIRST
  `define LANE_FIRST 0
`endif
  localparam int LANE_FIRST = `LANE_FIRST;
  localparam int LANE_GROUP = 16;
`endif
  localparam int GAMMA_W = LBP_GAMMA_W;
  localparam int DIGITS = 5;
  localparam logic [31:0] TAPS = 32'h8020_0003;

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

  // --------------------------------------------------------------------------
  // Steps of the specified LFSR
  // --------------------------------------------------------------------------
  function automatic logic [31:0] step_forward(logic [31:0] state);
    return (state >> 1) ^ (state[0] ? TAPS : 32'd0);
  endfunction

  function automatic logic [31:0] step_back(logic [31:0] state);
    logic [31:0] shifted;
    shifted = state ^ (state[31] ? TAPS : 32'd0);
    return {shifted[30:0], state[31]};
  endfunction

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

  // The shared sequences of the lanes, as states: the stream run from
  // 1 << 8 delayed by 0 to 5 steps, and eight steps ahead
  logic [31:0] delayed[6];
  logic [31:0] ahead;
  logic [ 4:0] history_expected;
  logic [31:0] zero_shared;

  always @(*) begin
    delayed[0] = dut.stream_q;
    for (int delay = 1; delay < 6; delay++) delayed[delay] = step_back(delayed[delay-1]);
    for (int delay = 1; delay < 6; delay++) history_expected[5-delay] = delayed[delay][0];
    zero_shared = dut.base_q;
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      if (dut.zero_lane_q[bit_index]) zero_shared = zero_shared ^ delayed[bit_index];
    end
    ahead = dut.stream_q;
    for (int step = 0; step < 8; step++) ahead = step_forward(ahead);
  end

  genvar lane;

  generate
    for (lane = LANE_FIRST; lane < LANE_FIRST + LANE_GROUP; lane = lane + 1) begin : g_lane
      localparam logic [5:0] INDEX = 6'(lane);

`ifdef DRAWS
      // The specified lane, seeded and stepped on its own
      logic [31:0] state;
      logic [31:0] seeded_state;
      logic [31:0] shared_state;
      logic [31:0] next_state;
      logic [ 7:0] draw;
      logic        zero_lane;

      assign seeded_state = lfsr_seed ^ (32'(lane) << 8);
      assign zero_lane = dut.zero_q && dut.zero_lane_q == INDEX;

      always @(*) begin
        next_state = state;
        for (int step = 0; step < 8; step++) begin
          draw[step] = next_state[0];
          next_state = step_forward(next_state);
        end
        shared_state = dut.base_q;
        for (int bit_index = 0; bit_index < 6; bit_index++) begin
          if (INDEX[bit_index]) shared_state = shared_state ^ delayed[bit_index];
        end
      end

      always @(posedge clk) begin
        if (lfsr_seed_load) begin
          state <= (seeded_state == 32'd0) ? 32'd1 : seeded_state;
        end else if (lfsr_draw) begin
          state <= next_state;
        end
      end

      always @(posedge clk) begin
        if (rst_n && seeded) begin
          p_draw_spec : assert (dut.g_lane[lane].draw == draw);

          // The lane state against the shared sequences, which closes the
          // induction
          h_state : assert (state == (zero_lane ? ahead : shared_state));
        end
      end
`else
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
`endif
    end
  endgenerate

  // The latched range and the stream history match the reference
  always @(posedge clk) begin
    if (rst_n && seeded) begin
      h_digits : assert (digits_legal && digit_sum == 18'(range_span));
      h_bias : assert (dut.bias_q == bias_expected);
      h_history : assert (history_expected == dut.history_q);
      h_zero : assert (!dut.zero_q || zero_shared == 32'd0);
    end
  end

endmodule
