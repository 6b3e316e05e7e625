// ============================================================================
// lbp_lfsr_lanes.v : memory-strength LFSR lanes, one per sweep position
// ============================================================================

module lbp_lfsr_lanes (
    clk,
    rst_n,
    lfsr_seed_load,
    lfsr_seed,
    lfsr_gamma_min,
    lfsr_gamma_max,
    lfsr_draw,
    lfsr_gamma
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = LBP_SWEEP_VARS;
  localparam integer STATE_W = 32;
  localparam integer DRAW_W = 8;
  localparam integer GAMMA_W = LBP_GAMMA_W;
  localparam integer SPAN_W = GAMMA_W + 1;
  localparam integer PRODUCT_W = DRAW_W + GAMMA_W;

  // x^32 + x^22 + x^2 + x + 1, shifted right with the output at bit 0
  localparam [STATE_W-1:0] TAPS = 32'h8020_0003;
  localparam [STATE_W-1:0] STATE_ONE = 1;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire lfsr_seed_load;
  input wire [STATE_W-1:0] lfsr_seed;
  input wire [GAMMA_W-1:0] lfsr_gamma_min;
  input wire [GAMMA_W-1:0] lfsr_gamma_max;
  input wire lfsr_draw;
  output wire [LANES*GAMMA_W-1:0] lfsr_gamma;

  // --------------------------------------------------------------------------
  // Eight steps: the draw in the low byte, the new state above it
  // --------------------------------------------------------------------------
  function [DRAW_W+STATE_W-1:0] advance;
    input [STATE_W-1:0] state;
    reg     [STATE_W-1:0] next;
    reg     [ DRAW_W-1:0] draw;
    integer               step;
    begin
      next = state;
      for (step = 0; step < DRAW_W; step = step + 1) begin
        draw[step] = next[0];
        next       = (next >> 1) ^ (next[0] ? TAPS : {STATE_W{1'b0}});
      end
      advance = {next, draw};
    end
  endfunction

  // ==========================================================================
  // Range, latched with the seed
  // ==========================================================================
  // span is G_MAX - G_MIN + 1 (1 to 256), or 0 when G_MAX < G_MIN so that
  // every draw gives G_MIN
  reg  [GAMMA_W-1:0] gamma_min_q;
  reg  [ SPAN_W-1:0] span_q;

  wire [ SPAN_W-1:0] min_wide;
  wire [ SPAN_W-1:0] max_wide;
  wire               range_empty;

  assign min_wide    = {lfsr_gamma_min[GAMMA_W-1], lfsr_gamma_min};
  assign max_wide    = {lfsr_gamma_max[GAMMA_W-1], lfsr_gamma_max};
  assign range_empty = $signed(max_wide) < $signed(min_wide);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gamma_min_q <= {GAMMA_W{1'b0}};
      span_q      <= {SPAN_W{1'b0}};
    end else if (lfsr_seed_load) begin
      gamma_min_q <= lfsr_gamma_min;
      span_q      <= range_empty ? {SPAN_W{1'b0}} : max_wide - min_wide + SPAN_ONE;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [STATE_W-1:0] LANE_MIX = lane << 8;

      reg  [       STATE_W-1:0] state_q;
      reg  [       GAMMA_W-1:0] gamma_q;

      wire [       STATE_W-1:0] seeded;
      wire [DRAW_W+STATE_W-1:0] stepped;
      wire [       GAMMA_W-1:0] offset;

      // The draw times the span is below 2^16, and its low byte is the
      // fraction that the shift drops
      /* verilator lint_off UNUSEDSIGNAL */
      wire [     PRODUCT_W-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */

      // A zero seed would lock the lane, so it becomes 1
      assign seeded = lfsr_seed ^ LANE_MIX;
      assign stepped = advance(state_q);
      assign product = {{GAMMA_W{1'b0}}, stepped[DRAW_W-1:0]} * {{(PRODUCT_W - SPAN_W) {1'b0}}, span_q};
      assign offset = product[DRAW_W+:GAMMA_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= STATE_ONE;
          gamma_q <= {GAMMA_W{1'b0}};
        end else if (lfsr_seed_load) begin
          state_q <= (seeded == {STATE_W{1'b0}}) ? STATE_ONE : seeded;
        end else if (lfsr_draw) begin
          state_q <= stepped[DRAW_W+:STATE_W];
          gamma_q <= gamma_min_q + offset;
        end
      end

      assign lfsr_gamma[lane*GAMMA_W+:GAMMA_W] = gamma_q;
    end
  endgenerate

endmodule
