// ============================================================================
// lbp_ingest_window.v : two window syndrome buffers with fold merge
// ============================================================================

module lbp_ingest_window (
    clk,
    win_clear,
    win_wr_valid,
    win_wr_buf,
    win_wr_word,
    win_wr_shift,
    win_wr_mask,
    win_wr_data,
    win_fold_valid,
    win_fold_buf,
    win_fold_data,
    win_out_buf,
    win_out_syndrome
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer WORD_W = 64;
  localparam integer SHIFT_W = 6;
  localparam integer WORDS = LBP_CHECKS / WORD_W;
  localparam integer WORD_IDX_W = LBP_CHECK_W - SHIFT_W + 1;
  localparam integer BUFFERS = 2;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire [BUFFERS-1:0] win_clear;
  input wire win_wr_valid;
  input wire win_wr_buf;
  input wire [WORD_IDX_W-1:0] win_wr_word;
  input wire [SHIFT_W-1:0] win_wr_shift;
  input wire [WORD_W-1:0] win_wr_mask;
  input wire [WORD_W-1:0] win_wr_data;
  input wire win_fold_valid;
  input wire win_fold_buf;
  input wire [LBP_CHECKS-1:0] win_fold_data;
  input wire win_out_buf;
  output wire [LBP_CHECKS-1:0] win_out_syndrome;

  // ==========================================================================
  // Beat alignment
  // ==========================================================================
  // The beat lands at bit win_wr_shift of word win_wr_word and spills into
  // the next word. Bits above the round are masked before the rotate, so
  // the spill never reaches detectors of the following round.
  wire [WORD_W-1:0] win_beat;
  wire [WORD_W-1:0] win_rotated;
  wire [WORD_W-1:0] win_low_mask;
  wire [WORD_W-1:0] win_low_bits;
  wire [WORD_W-1:0] win_high_bits;

  assign win_beat      = win_wr_data & win_wr_mask;
  assign win_rotated   = (win_beat << win_wr_shift) | (win_beat >> ~win_wr_shift >> 1);
  assign win_low_mask  = {WORD_W{1'b1}} << win_wr_shift;
  assign win_low_bits  = win_rotated & win_low_mask;
  assign win_high_bits = win_rotated & ~win_low_mask;

  // ==========================================================================
  // Buffers
  // ==========================================================================
  // Every update is an XOR into a buffer cleared when it was assigned to
  // its window. Beat writes and the fold therefore commute, and a fold
  // that arrives while the window is still assembling is kept.
  wire [BUFFERS*LBP_CHECKS-1:0] win_buf_value;

  genvar buf_index;
  genvar word_index;

  generate
    for (buf_index = 0; buf_index < BUFFERS; buf_index = buf_index + 1) begin : g_buf
      localparam [0:0] BUF_ID = buf_index;

      wire buf_wr_hit;
      wire buf_fold_hit;

      assign buf_wr_hit   = win_wr_valid & (win_wr_buf == BUF_ID);
      assign buf_fold_hit = win_fold_valid & (win_fold_buf == BUF_ID);

      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_word
        localparam [WORD_IDX_W-1:0] WORD_ID = word_index;
        localparam [WORD_IDX_W-1:0] WORD_BELOW = word_index - 1;

        reg  [WORD_W-1:0] word_q;
        wire              low_hit;
        wire              high_hit;
        wire [WORD_W-1:0] word_old;
        wire [WORD_W-1:0] word_beat;
        wire [WORD_W-1:0] word_fold;

        assign low_hit = buf_wr_hit & (win_wr_word == WORD_ID);
        if (word_index > 0) begin : g_spill
          assign high_hit = buf_wr_hit & (win_wr_word == WORD_BELOW);
        end else begin : g_first
          assign high_hit = 1'b0;
        end

        assign word_old = win_clear[buf_index] ? {WORD_W{1'b0}} : word_q;
        assign word_beat = ({WORD_W{low_hit}} & win_low_bits) |
            ({WORD_W{high_hit}} & win_high_bits);
        assign word_fold = {WORD_W{buf_fold_hit}} & win_fold_data[word_index*WORD_W+:WORD_W];

        always @(posedge clk) begin
          if (win_clear[buf_index] || low_hit || high_hit || buf_fold_hit) begin
            word_q <= word_old ^ word_beat ^ word_fold;
          end
        end

        assign win_buf_value[(buf_index*WORDS+word_index)*WORD_W+:WORD_W] = word_q;
      end
    end
  endgenerate

  // ==========================================================================
  // Output
  // ==========================================================================
  assign win_out_syndrome = win_buf_value[win_out_buf*LBP_CHECKS+:LBP_CHECKS];

endmodule
