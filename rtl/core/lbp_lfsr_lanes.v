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
  localparam integer SCALED_W = DRAW_W + GAMMA_W;
  localparam integer DIGITS = (SPAN_W + 2) / 2;
  localparam integer ROW_W = DRAW_W + 1;
  localparam integer MIX_LSB = 8;
  localparam integer MIX_W = 6;
  localparam integer HISTORY_W = MIX_W - 1;
  localparam integer STREAM_W = HISTORY_W + 2 * DRAW_W;
  localparam integer AHEAD_LSB = HISTORY_W + DRAW_W;

  // x^32 + x^22 + x^2 + x + 1, shifted right with the output at bit 0
  localparam [STATE_W-1:0] TAPS = 32'h8020_0003;
  localparam [STATE_W-1:0] MIX_MASK = {
    {(STATE_W - MIX_LSB - MIX_W) {1'b0}}, {MIX_W{1'b1}}, {MIX_LSB{1'b0}}
  };
  localparam [STATE_W-1:0] STREAM_SEED = {{(STATE_W - MIX_LSB - 1) {1'b0}}, 1'b1, {MIX_LSB{1'b0}}};
  localparam [SPAN_W-1:0] SPAN_ONE = 1;
  localparam [SCALED_W-1:0] SCALED_ONE = 1;
  localparam [SCALED_W-1:0] ROW_CARRY = 1 << ROW_W;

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
  // Sixteen steps: the outputs in the low bits from the first, then the
  // state after eight steps
  // --------------------------------------------------------------------------
  function [2*DRAW_W+STATE_W-1:0] advance;
    input [STATE_W-1:0] state;
    reg     [ STATE_W-1:0] next;
    reg     [ STATE_W-1:0] drawn;
    reg     [2*DRAW_W-1:0] outputs;
    integer                step;
    begin
      next  = state;
      drawn = state;
      for (step = 0; step < 2 * DRAW_W; step = step + 1) begin
        outputs[step] = next[0];
        next          = (next >> 1) ^ (next[0] ? TAPS : {STATE_W{1'b0}});
        if (step == DRAW_W - 1) begin
          drawn = next;
        end
      end
      advance = {drawn, outputs};
    end
  endfunction

  // Highest set bit of a lane index
  function integer top_bit;
    input integer value;
    integer bit_index;
    begin
      top_bit = 0;
      for (bit_index = 0; bit_index < MIX_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          top_bit = bit_index;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Range, latched with the seed
  // ==========================================================================
  // span is G_MAX - G_MIN + 1 (1 to 256), or 0 when G_MAX < G_MIN so that
  // every draw gives G_MIN. It is kept as radix-4 Booth digits, each a
  // select of the draw, twice the draw or neither, and a negation. The
  // negated rows are inverted, and their +1 and sign terms go into the
  // bias with G_MIN x 256, so every lane adds five rows and the bias.
  reg     [  DIGITS-1:0] digit_one_q;
  reg     [  DIGITS-1:0] digit_two_q;
  reg     [  DIGITS-1:0] digit_neg_q;
  reg     [SCALED_W-1:0] bias_q;

  reg     [  DIGITS-1:0] digit_one;
  reg     [  DIGITS-1:0] digit_two;
  reg     [  DIGITS-1:0] digit_neg;
  reg     [SCALED_W-1:0] bias;

  wire    [  SPAN_W-1:0] min_wide;
  wire    [  SPAN_W-1:0] max_wide;
  wire                   range_empty;
  wire    [  SPAN_W-1:0] span;
  wire    [  SPAN_W+1:0] span_digits;

  integer                digit;

  assign min_wide    = {lfsr_gamma_min[GAMMA_W-1], lfsr_gamma_min};
  assign max_wide    = {lfsr_gamma_max[GAMMA_W-1], lfsr_gamma_max};
  assign range_empty = $signed(max_wide) < $signed(min_wide);
  assign span        = range_empty ? {SPAN_W{1'b0}} : max_wide - min_wide + SPAN_ONE;
  assign span_digits = {1'b0, span, 1'b0};

  // Digit d covers span bits 2d + 1, 2d and 2d - 1
  always @(*) begin
    bias = {lfsr_gamma_min, {DRAW_W{1'b0}}};
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      digit_one[digit] = span_digits[2*digit+1] ^ span_digits[2*digit];
      digit_two[digit] = (span_digits[2*digit+2] & ~span_digits[2*digit+1] &
                          ~span_digits[2*digit]) |
          (~span_digits[2*digit+2] & span_digits[2*digit+1] & span_digits[2*digit]);
      digit_neg[digit] = span_digits[2*digit+2] & ~(span_digits[2*digit+1] & span_digits[2*digit]);
      if (digit_neg[digit]) begin
        bias = bias + ((SCALED_ONE - ROW_CARRY) << (2 * digit));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digit_one_q <= {DIGITS{1'b0}};
      digit_two_q <= {DIGITS{1'b0}};
      digit_neg_q <= {DIGITS{1'b0}};
      bias_q      <= {SCALED_W{1'b0}};
    end else if (lfsr_seed_load) begin
      digit_one_q <= digit_one;
      digit_two_q <= digit_two;
      digit_neg_q <= digit_neg;
      bias_q      <= bias;
    end
  end

  // Bias plus the Booth rows of one draw, with the strength in the high byte
  function [SCALED_W-1:0] scale;
    input [DRAW_W-1:0] draw;
    reg     [SCALED_W-1:0] sum;
    reg     [   ROW_W-1:0] row;
    integer                index;
    begin
      sum = bias_q;
      for (index = 0; index < DIGITS; index = index + 1) begin
        row = ({ROW_W{digit_one_q[index]}} & {1'b0, draw}) |
            ({ROW_W{digit_two_q[index]}} & {draw, 1'b0});
        row = row ^ {ROW_W{digit_neg_q[index]}};
        sum = sum + ({{(SCALED_W - ROW_W) {1'b0}}, row} << (2 * index));
      end
      scale = sum;
    end
  endfunction

  // ==========================================================================
  // Shared sequences
  // ==========================================================================
  // The step is linear, so lane k runs the sequence of the seed XOR that of
  // k << 8. Bit 8 + j moves down to bit 8 in j steps without feedback, so
  // the sequence of k << 8 is the XOR, over the set bits j of k, of the
  // output stream of 1 << 8 delayed by j steps. One base state, one stream
  // state and the last five stream bits stand in for the 64 lane states.
  reg  [         STATE_W-1:0] base_q;
  reg  [         STATE_W-1:0] stream_q;
  reg  [       HISTORY_W-1:0] history_q;
  reg                         zero_q;
  reg  [           MIX_W-1:0] zero_lane_q;

  // The base LFSR uses only the first eight of its outputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DRAW_W+STATE_W-1:0] base_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*DRAW_W+STATE_W-1:0] stream_next;
  wire [        STREAM_W-1:0] stream;

  assign base_next   = advance(base_q);
  assign stream_next = advance(stream_q);
  assign stream      = {stream_next[2*DRAW_W-1:0], history_q};

  // A lane whose seed is zero runs from 1 instead, and its linear sequence
  // is zero. State 1 is 1 << 8 eight steps on, so that lane draws the
  // stream eight steps ahead.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q      <= {STATE_W{1'b0}};
      stream_q    <= STREAM_SEED;
      history_q   <= {HISTORY_W{1'b0}};
      zero_q      <= 1'b0;
      zero_lane_q <= {MIX_W{1'b0}};
    end else if (lfsr_seed_load) begin
      base_q      <= lfsr_seed;
      stream_q    <= STREAM_SEED;
      history_q   <= {HISTORY_W{1'b0}};
      zero_q      <= (lfsr_seed & ~MIX_MASK) == {STATE_W{1'b0}};
      zero_lane_q <= lfsr_seed[MIX_LSB+:MIX_W];
    end else if (lfsr_draw) begin
      base_q    <= base_next[2*DRAW_W+:STATE_W];
      stream_q  <= stream_next[2*DRAW_W+:STATE_W];
      history_q <= stream_next[DRAW_W-HISTORY_W+:HISTORY_W];
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire [LANES*DRAW_W-1:0] mix;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer TOP = top_bit(lane);
      localparam integer LOWER = lane - (1 << TOP);
      localparam [MIX_W-1:0] INDEX = lane;

      reg  [ GAMMA_W-1:0] gamma_q;

      wire [  DRAW_W-1:0] draw;
      wire                zero_lane;

      // The low byte is the fraction that the shift drops
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SCALED_W-1:0] scaled;
      /* verilator lint_on UNUSEDSIGNAL */

      // Each lane adds the stream of its top index bit to a lower lane
      if (lane == 0) begin : g_base
        assign mix[0+:DRAW_W] = base_next[DRAW_W-1:0];
      end else begin : g_mix
        assign mix[lane*DRAW_W+:DRAW_W] = mix[LOWER*DRAW_W+:DRAW_W] ^ stream[HISTORY_W-TOP+:DRAW_W];
      end

      assign zero_lane = zero_q & (zero_lane_q == INDEX);
      assign draw      = mix[lane*DRAW_W+:DRAW_W] |
          (zero_lane ? stream[AHEAD_LSB+:DRAW_W] : {DRAW_W{1'b0}});
      assign scaled = scale(draw);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gamma_q <= {GAMMA_W{1'b0}};
        end else if (lfsr_draw && !lfsr_seed_load) begin
          gamma_q <= scaled[DRAW_W+:GAMMA_W];
        end
      end

      assign lfsr_gamma[lane*GAMMA_W+:GAMMA_W] = gamma_q;
    end
  endgenerate

endmodule
