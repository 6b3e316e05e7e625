// ============================================================================
// lbp_osd_collect.v : SCAN row words, lane row registers and arbiter
// ============================================================================

module lbp_osd_collect (
    clk,
    rst_n,
    col_start,
    sch_stall,
    seg_valid_pc,
    seg_last_pc,
    seg_valid_hz,
    seg_last_hz,
    seg_valid_rx,
    seg_last_rx,
    seg_valid_c1,
    seg_first_c1,
    seg_last_c1,
    vpu_scan_cn1,
    chk_row_flag,
    col_hold_hz,
    col_row_valid_e0,
    col_row_e0,
    col_empty
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer LANES = LBP_LANES;
  localparam integer SLOTS = LBP_SLOTS;
  localparam integer COLS = LBP_OSD_COLS;
  localparam integer COL_W = LBP_OSD_COL_W;
  localparam integer ROW_W = LBP_OSD_ROW_W;
  localparam integer FIELD_W = LBP_OSD_FIELD_W;
  localparam integer PEND_W = LBP_OSD_PEND_W;
  localparam integer HIGH_W = COL_W - COL_W / 2;
  localparam integer LOW_W = COL_W / 2;
  localparam integer HIGHS = 1 << HIGH_W;
  localparam integer LOWS = 1 << LOW_W;
  localparam [PEND_W-1:0] PUSH_AHEAD = LBP_OSD_PUSH_AHEAD[PEND_W-1:0];
  localparam [HIGHS-1:0] HIGH_ONE = 1;
  localparam [LOWS-1:0] LOW_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire col_start;
  input wire sch_stall;
  input wire seg_valid_pc;
  input wire seg_last_pc;
  input wire seg_valid_hz;
  input wire seg_last_hz;
  input wire seg_valid_rx;
  input wire seg_last_rx;
  input wire seg_valid_c1;
  input wire seg_first_c1;
  input wire seg_last_c1;
  input wire [LANES*SLOTS*FIELD_W-1:0] vpu_scan_cn1;
  input wire [LANES-1:0] chk_row_flag;
  output reg col_hold_hz;
  output reg col_row_valid_e0;
  output reg [ROW_W-1:0] col_row_e0;
  output wire col_empty;

  reg  [ LANES*COLS-1:0] word_q;
  reg  [      LANES-1:0] flag_q;
  reg                    end_c2_q;
  reg  [LANES*ROW_W-1:0] row_q;
  reg  [      LANES-1:0] row_valid_q;
  reg  [     PEND_W-1:0] pending_q;
  reg  [     PEND_W-1:0] push_count;
  wire [ LANES*COLS-1:0] word_next;
  wire [      LANES-1:0] push;
  wire [      LANES-1:0] pop;
  wire [LANES*ROW_W-1:0] lane_row;
  wire                   keep_c1;
  wire [     PEND_W-1:0] pending_next;

  // ==========================================================================
  // C1: row words
  // ==========================================================================
  // Each slot gives a one-hot high and low part of INDEX, gated by LOCAL and
  // the segment valid, and column c of the lane word is the OR over the
  // slots of high[c / LOWS] AND low[c % LOWS]. The word register has no load
  // enable. It clears on GRP_FIRST and keeps its value under a bubble.
  assign keep_c1 = ~(seg_valid_c1 & seg_first_c1);

  genvar lane;
  genvar slot;
  genvar high;
  genvar low;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_word
      wire [SLOTS*HIGHS-1:0] slot_high;
      wire [ SLOTS*LOWS-1:0] slot_low;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        wire [FIELD_W-1:0] field;
        wire               local_valid;

        assign field = vpu_scan_cn1[(lane*SLOTS+slot)*FIELD_W+:FIELD_W];
        assign local_valid = field[LBP_OSD_FIELD_LOC] & seg_valid_c1;
        assign slot_high[slot*HIGHS+:HIGHS] =
            {HIGHS{local_valid}} & (HIGH_ONE << field[COL_W-1:LOW_W]);
        assign slot_low[slot*LOWS+:LOWS] = LOW_ONE << field[LOW_W-1:0];
      end

      for (high = 0; high < HIGHS; high = high + 1) begin : g_high
        for (low = 0; low < LOWS; low = low + 1) begin : g_low
          localparam integer COL = high * LOWS + low;
          reg     column;
          integer index;

          always @(*) begin
            column = keep_c1 & word_q[lane*COLS+COL];
            for (index = 0; index < SLOTS; index = index + 1) begin
              column = column | (slot_high[index*HIGHS+high] & slot_low[index*LOWS+low]);
            end
          end

          assign word_next[lane*COLS+COL] = column;
        end
      end
    end
  endgenerate

  // Words and flags are data, read only under end_c2_q
  always @(posedge clk) begin
    word_q <= word_next;
    flag_q <= chk_row_flag;
  end

  // ==========================================================================
  // C2: row end, offer and push
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_c2_q <= 1'b0;
    end else if (col_start) begin
      end_c2_q <= 1'b0;
    end else begin
      end_c2_q <= seg_valid_c1 & seg_last_c1;
    end
  end

  // A row is offered when it touches a local column or is unsatisfied
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_push
      assign lane_row[lane*ROW_W+:ROW_W] = {flag_q[lane], word_q[lane*COLS+:COLS]};
      assign push[lane] = end_c2_q & ((|word_q[lane*COLS+:COLS]) | flag_q[lane]);
    end
  endgenerate

  // ==========================================================================
  // Lane row registers
  // ==========================================================================
  // The hold term lets a group end push only when every earlier row has
  // left by then, so a push never finds its lane's register still taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= {LANES{1'b0}};
    end else if (col_start) begin
      row_valid_q <= {LANES{1'b0}};
    end else begin
      row_valid_q <= push | (row_valid_q & ~pop);
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_row
      always @(posedge clk) begin
        if (push[lane]) begin
          row_q[lane*ROW_W+:ROW_W] <= lane_row[lane*ROW_W+:ROW_W];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // E0: arbiter
  // ==========================================================================
  // The lowest lane with a row goes first
  reg     [ROW_W-1:0] arb_row;
  integer             arb_lane;

  assign pop = row_valid_q & (~row_valid_q + {{(LANES - 1) {1'b0}}, 1'b1});

  always @(*) begin
    arb_row = {ROW_W{1'b0}};
    for (arb_lane = 0; arb_lane < LANES; arb_lane = arb_lane + 1) begin
      arb_row = arb_row | ({ROW_W{pop[arb_lane]}} & row_q[arb_lane*ROW_W+:ROW_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_row_valid_e0 <= 1'b0;
    end else if (col_start) begin
      col_row_valid_e0 <= 1'b0;
    end else begin
      col_row_valid_e0 <= |row_valid_q;
    end
  end

  always @(posedge clk) begin
    col_row_e0 <= arb_row;
  end

  // ==========================================================================
  // Rows waiting
  // ==========================================================================
  integer push_lane;

  always @(*) begin
    push_count = {PEND_W{1'b0}};
    for (push_lane = 0; push_lane < LANES; push_lane = push_lane + 1) begin
      push_count = push_count + {{(PEND_W - 1) {1'b0}}, push[push_lane]};
    end
  end

  assign pending_next = pending_q + push_count - {{(PEND_W - 1) {1'b0}}, |row_valid_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {PEND_W{1'b0}};
    end else if (col_start) begin
      pending_q <= {PEND_W{1'b0}};
    end else begin
      pending_q <= pending_next;
    end
  end

  // ==========================================================================
  // PC: hold term
  // ==========================================================================
  // The term is for the group end G that is at HZ next cycle, which is the
  // HZ segment itself while HZ is stalled. G pushes PUSH_AHEAD cycles after
  // it leaves HZ, and a row leaves in each of those cycles, so G may go once
  // the rows waiting next cycle are no more than that. Any other group end
  // between HZ and C1 holds G, because its row count is not yet known.
  wire end_next;
  wire end_ahead;

  assign end_next = sch_stall ? (seg_valid_hz & seg_last_hz) : (seg_valid_pc & seg_last_pc);
  assign end_ahead = (~sch_stall & seg_valid_hz & seg_last_hz) | (seg_valid_rx & seg_last_rx) |
      (seg_valid_c1 & seg_last_c1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_hold_hz <= 1'b0;
    end else if (col_start) begin
      col_hold_hz <= 1'b0;
    end else begin
      col_hold_hz <= end_next & (end_ahead | (pending_next > PUSH_AHEAD));
    end
  end

  // ==========================================================================
  // Drain
  // ==========================================================================
  // Rows in C1, C2, a lane register or E0 keep the collector busy
  assign col_empty = ~seg_valid_c1 & ~end_c2_q & ~(|row_valid_q) & ~col_row_valid_e0;

endmodule
