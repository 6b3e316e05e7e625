// ============================================================================
// lbp_osd_collect.v : SCAN row words, lane FIFOs and arbiter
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
  localparam integer DEPTH = LBP_OSD_FIFO_DEPTH;
  localparam integer COUNT_W = LBP_OSD_FIFO_W;
  localparam integer PTR_W = COUNT_W - 1;
  localparam integer SUM_W = COUNT_W + 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [SUM_W-1:0] SUM_LIMIT = DEPTH[SUM_W-1:0];
  localparam [COLS-1:0] COL_ONE = 1;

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

  reg  [   LANES*COLS-1:0] word_q;
  reg  [        LANES-1:0] flag_q;
  reg                      end_c2_q;
  wire [   LANES*COLS-1:0] word_next;
  wire [        LANES-1:0] push;
  wire [        LANES-1:0] pop;
  wire [        LANES-1:0] fifo_full;
  wire [        LANES-1:0] fifo_any;
  wire [LANES*COUNT_W-1:0] fifo_count;
  wire [  LANES*ROW_W-1:0] lane_row;
  wire [  LANES*ROW_W-1:0] fifo_head;
  wire [        LANES-1:0] hold_lane;

  // ==========================================================================
  // C1: row words
  // ==========================================================================
  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_word
      wire [SLOTS*COLS-1:0] slot_word;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        wire [FIELD_W-1:0] field;

        assign field = vpu_scan_cn1[(lane*SLOTS+slot)*FIELD_W+:FIELD_W];
        assign slot_word[slot*COLS+:COLS] =
            {COLS{field[LBP_OSD_FIELD_LOC]}} & (COL_ONE << field[COL_W-1:0]);
      end

      // OR of the slot words, and the running word unless the group starts
      reg     [COLS-1:0] lane_or;
      integer            index;

      always @(*) begin
        lane_or = seg_first_c1 ? {COLS{1'b0}} : word_q[lane*COLS+:COLS];
        for (index = 0; index < SLOTS; index = index + 1) begin
          lane_or = lane_or | slot_word[index*COLS+:COLS];
        end
      end

      assign word_next[lane*COLS+:COLS] = lane_or;
    end
  endgenerate

  // The words are data, read only under end_c2_q
  always @(posedge clk) begin
    if (seg_valid_c1) begin
      word_q <= word_next;
    end
    if (seg_valid_c1 & seg_last_c1) begin
      flag_q <= chk_row_flag;
    end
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
  // Lane FIFOs
  // ==========================================================================
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_fifo
      reg [  ROW_W-1:0] entry_q    [0:DEPTH-1];
      reg [  PTR_W-1:0] wr_ptr_q;
      reg [  PTR_W-1:0] rd_ptr_q;
      reg [COUNT_W-1:0] count_q;
      reg [COUNT_W-1:0] count_next;
      reg               full_q;
      reg               any_q;

      always @(*) begin
        case ({
          push[lane], pop[lane]
        })
          2'b10:   count_next = count_q + COUNT_ONE;
          2'b01:   count_next = count_q - COUNT_ONE;
          default: count_next = count_q;
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {PTR_W{1'b0}};
          rd_ptr_q <= {PTR_W{1'b0}};
          count_q  <= {COUNT_W{1'b0}};
          full_q   <= 1'b0;
          any_q    <= 1'b0;
        end else if (col_start) begin
          wr_ptr_q <= {PTR_W{1'b0}};
          rd_ptr_q <= {PTR_W{1'b0}};
          count_q  <= {COUNT_W{1'b0}};
          full_q   <= 1'b0;
          any_q    <= 1'b0;
        end else begin
          count_q <= count_next;
          full_q  <= count_next == COUNT_FULL;
          any_q   <= count_next != {COUNT_W{1'b0}};
          if (push[lane]) begin
            wr_ptr_q <= wr_ptr_q + PTR_ONE;
          end
          if (pop[lane]) begin
            rd_ptr_q <= rd_ptr_q + PTR_ONE;
          end
        end
      end

      always @(posedge clk) begin
        if (push[lane]) begin
          entry_q[wr_ptr_q] <= lane_row[lane*ROW_W+:ROW_W];
        end
      end

      assign fifo_full[lane] = full_q;
      assign fifo_any[lane] = any_q;
      assign fifo_count[lane*COUNT_W+:COUNT_W] = count_q;
      assign fifo_head[lane*ROW_W+:ROW_W] = entry_q[rd_ptr_q];
    end
  endgenerate

  // ==========================================================================
  // E0: arbiter
  // ==========================================================================
  // The lowest full lane goes first, then the lowest lane with a row
  wire    [LANES-1:0] arb_request;
  wire    [LANES-1:0] arb_grant;
  reg     [ROW_W-1:0] arb_row;
  integer             arb_lane;

  assign arb_request = (|fifo_full) ? fifo_full : fifo_any;
  assign arb_grant   = arb_request & (~arb_request + {{(LANES - 1) {1'b0}}, 1'b1});
  assign pop         = arb_grant;

  always @(*) begin
    arb_row = {ROW_W{1'b0}};
    for (arb_lane = 0; arb_lane < LANES; arb_lane = arb_lane + 1) begin
      arb_row = arb_row | ({ROW_W{arb_grant[arb_lane]}} & fifo_head[arb_lane*ROW_W+:ROW_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_row_valid_e0 <= 1'b0;
    end else if (col_start) begin
      col_row_valid_e0 <= 1'b0;
    end else begin
      col_row_valid_e0 <= |fifo_any;
    end
  end

  always @(posedge clk) begin
    col_row_e0 <= arb_row;
  end

  // ==========================================================================
  // PC: hold term
  // ==========================================================================
  // The term is for the segment that is at HZ next cycle, which is the HZ
  // segment itself while HZ is stalled. Pops are not counted, so a group
  // end is let in only when every lane has room for it and for every group
  // end ahead of it.
  wire             end_next;
  wire [SUM_W-1:0] ends_ahead;

  assign end_next = sch_stall ? (seg_valid_hz & seg_last_hz) : (seg_valid_pc & seg_last_pc);
  assign ends_ahead = {{(SUM_W - 1) {1'b0}}, ~sch_stall & seg_valid_hz & seg_last_hz} +
      {{(SUM_W - 1) {1'b0}}, seg_valid_rx & seg_last_rx} +
      {{(SUM_W - 1) {1'b0}}, seg_valid_c1 & seg_last_c1} + {{(SUM_W - 1) {1'b0}}, 1'b1};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hold
      wire [SUM_W-1:0] lane_sum;

      assign lane_sum = {1'b0, fifo_count[lane*COUNT_W+:COUNT_W]} +
          {{(SUM_W - 1) {1'b0}}, push[lane]} + ends_ahead;
      assign hold_lane[lane] = lane_sum > SUM_LIMIT;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_hold_hz <= 1'b0;
    end else if (col_start) begin
      col_hold_hz <= 1'b0;
    end else begin
      col_hold_hz <= end_next & (|hold_lane);
    end
  end

  // ==========================================================================
  // Drain
  // ==========================================================================
  // Rows in C1, C2, a FIFO or E0 keep the collector busy
  assign col_empty = ~seg_valid_c1 & ~end_c2_q & ~(|fifo_any) & ~col_row_valid_e0;

endmodule
