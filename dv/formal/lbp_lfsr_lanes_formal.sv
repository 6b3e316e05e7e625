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

  // Each task checks one group of lanes, because a solver query over all
  // 64 multipliers at once takes minutes
`ifndef LANE_FIRST
  `define LANE_FIRST 0
`endif
  localparam int LANE_FIRST = `LANE_FIRST;
  localparam int LANE_GROUP = 16;
  localparam int GAMMA_W = LBP_GAMMA_W;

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

  // Range programmed at the last seed load, and a draw made since it
  logic                      seeded = 1'b0;
  logic                      drawn = 1'b0;
  logic signed [GAMMA_W-1:0] range_min;
  logic signed [GAMMA_W-1:0] range_max;
  logic                      range_empty;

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

  genvar lane;

  generate
    for (lane = LANE_FIRST; lane < LANE_FIRST + LANE_GROUP; lane = lane + 1) begin : g_lane
      logic signed [GAMMA_W-1:0] gamma;

      assign gamma = lfsr_gamma[lane*GAMMA_W+:GAMMA_W];

      // The draw scaled by the span stays below the span
      always @(posedge clk) begin
        if (rst_n) begin
          p_offset :
          assert (dut.span_q == '0 ? dut.g_lane[lane].offset == '0 :
                             9'(dut.g_lane[lane].offset) < dut.span_q);
        end
        if (rst_n && drawn) begin
          p_gamma_range :
          assert (range_empty ? gamma == range_min : gamma >= range_min && gamma <= range_max);
        end
      end
    end
  endgenerate

  // The latched range matches the harness, which closes the induction
  always @(posedge clk) begin
    if (rst_n && seeded) begin
      p_range_min : assert (dut.gamma_min_q == range_min);
      p_range_span :
      assert (dut.span_q == (range_empty ? 9'd0 : 9'($signed(
          {range_max[GAMMA_W-1], range_max}
      ) - $signed(
          {range_min[GAMMA_W-1], range_min}
      ) + 1)));
    end
  end

endmodule
