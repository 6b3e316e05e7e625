// ============================================================================
// lbp_osd_solve.v : free columns and back substitution of all candidates
// ============================================================================

module lbp_osd_solve (
    clk,
    rst_n,
    sol_start,
    sol_cols,
    sol_order,
    elim_pivots,
    elim_basis,
    sol_busy,
    sol_free_count,
    sol_cand_valid,
    sol_cand_index,
    sol_cand_last,
    sol_cand_x
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer COLS = LBP_OSD_COLS;
  localparam integer COL_W = LBP_OSD_COL_W;
  localparam integer NCOL_W = LBP_OSD_NCOL_W;
  localparam integer ROW_W = LBP_OSD_ROW_W;
  localparam integer ROW_R = LBP_OSD_ROW_R;
  localparam integer ORDER_W = LBP_OSD_ORDER_W;
  localparam integer CANDS = LBP_OSD_CANDS;
  localparam integer CAND_W = LBP_OSD_CAND_W;
  localparam [CAND_W-1:0] CAND_ONE = 1;
  localparam [COLS-1:0] SELECT_FIRST = {1'b1, {(COLS - 1) {1'b0}}};
  localparam [COL_W-1:0] COL_ONE = 1;
  localparam [COL_W-1:0] COL_LAST = {COL_W{1'b1}};

  // States
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_FREE = 2'd1;
  localparam [STATE_W-1:0] ST_SUBST = 2'd2;
  localparam [STATE_W-1:0] ST_OUT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire sol_start;
  input wire [NCOL_W-1:0] sol_cols;
  input wire [ORDER_W-1:0] sol_order;
  input wire [COLS-1:0] elim_pivots;
  input wire [COLS*ROW_W-1:0] elim_basis;
  output wire sol_busy;
  output wire [CAND_W-1:0] sol_free_count;
  output reg sol_cand_valid;
  output reg [CAND_W-1:0] sol_cand_index;
  output reg sol_cand_last;
  output reg [COLS-1:0] sol_cand_x;

  reg  [STATE_W-1:0] state_q;
  reg  [   COLS-1:0] free_q;
  reg  [ CAND_W-1:0] free_count_q;
  reg  [ORDER_W-1:0] order_q;
  reg  [   COLS-1:0] select_q;
  reg  [   COLS-1:0] visit_q;
  reg                visit_pivot_q;
  reg  [  ROW_W-1:0] visit_row_q;
  reg  [  COL_W-1:0] select_col_q;
  reg  [  COL_W-1:0] visit_col_q;
  reg  [ CAND_W-1:0] out_index_q;
  reg  [   COLS-1:0] cand_x_q      [0:CANDS-1];
  reg  [  ROW_W-1:0] select_row;
  reg  [  COL_W-1:0] free_col;

  wire [   COLS-1:0] col_limit;
  wire [   COLS-1:0] free_low;
  wire               free_more;
  wire               free_step;
  wire               visit_valid;
  wire               visit_last;
  wire               out_last;

  // ==========================================================================
  // Free columns
  // ==========================================================================
  // Non-pivot columns below n, the lowest taken first
  assign col_limit = ~({COLS{1'b1}} << sol_cols);
  assign free_low  = free_q & (~free_q + {{(COLS - 1) {1'b0}}, 1'b1});
  assign free_more = (free_count_q != order_q) & (|free_q);
  assign free_step = (state_q == ST_FREE) & free_more;

  // Index of the lowest free column
  integer free_bit;
  integer free_src;

  always @(*) begin
    free_col = {COL_W{1'b0}};
    for (free_bit = 0; free_bit < COL_W; free_bit = free_bit + 1) begin
      for (free_src = 0; free_src < COLS; free_src = free_src + 1) begin
        if (((free_src >> free_bit) & 1) != 0) begin
          free_col[free_bit] = free_col[free_bit] | free_low[free_src];
        end
      end
    end
  end

  // ==========================================================================
  // Back substitution
  // ==========================================================================
  // The stage to visit next is a one-hot word that walks down from stage 63,
  // and its basis row is registered one cycle ahead. The candidates are shift
  // registers that take the solved bit at the top, so at the visit of column
  // j column k > j of a candidate sits at bit 64 + j - k. The select puts
  // column k of the basis row at that bit and leaves out columns up to j,
  // which makes it a triangle rather than a full 64-to-1 select.
  integer select_stage;
  integer select_bit;

  always @(*) begin
    select_row = {ROW_W{1'b0}};
    for (select_bit = 1; select_bit < COLS; select_bit = select_bit + 1) begin
      for (select_stage = 0; select_stage < select_bit; select_stage = select_stage + 1) begin
        select_row[select_bit] = select_row[select_bit] |
            (select_q[select_stage] & elim_basis[select_stage*ROW_W+COLS+select_stage-select_bit]);
      end
    end
    for (select_stage = 0; select_stage < COLS; select_stage = select_stage + 1) begin
      select_row[ROW_R] = select_row[ROW_R] |
          (select_q[select_stage] & elim_basis[select_stage*ROW_W+ROW_R]);
    end
  end

  assign visit_valid = |visit_q;
  assign visit_last  = visit_q[0];

  always @(posedge clk) begin
    visit_row_q   <= select_row;
    visit_pivot_q <= |(select_q & elim_pivots);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  assign out_last = out_index_q == free_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      free_count_q   <= {CAND_W{1'b0}};
      order_q        <= {ORDER_W{1'b0}};
      select_q       <= {COLS{1'b0}};
      visit_q        <= {COLS{1'b0}};
      select_col_q   <= {COL_W{1'b0}};
      visit_col_q    <= {COL_W{1'b0}};
      out_index_q    <= {CAND_W{1'b0}};
      sol_cand_valid <= 1'b0;
      sol_cand_index <= {CAND_W{1'b0}};
      sol_cand_last  <= 1'b0;
    end else begin
      select_q       <= select_q >> 1;
      visit_q        <= select_q;
      select_col_q   <= select_col_q - COL_ONE;
      visit_col_q    <= select_col_q;
      sol_cand_valid <= state_q == ST_OUT;
      sol_cand_index <= out_index_q;
      sol_cand_last  <= (state_q == ST_OUT) & out_last;
      if (sol_start) begin
        state_q        <= ST_FREE;
        free_count_q   <= {CAND_W{1'b0}};
        order_q        <= sol_order;
        select_q       <= {COLS{1'b0}};
        visit_q        <= {COLS{1'b0}};
        sol_cand_valid <= 1'b0;
        sol_cand_last  <= 1'b0;
      end else begin
        case (state_q)
          ST_FREE: begin
            if (free_more) begin
              free_count_q <= free_count_q + CAND_ONE;
            end else begin
              state_q      <= ST_SUBST;
              select_q     <= SELECT_FIRST;
              select_col_q <= COL_LAST;
            end
          end
          ST_SUBST: begin
            if (visit_last) begin
              state_q     <= ST_OUT;
              out_index_q <= {CAND_W{1'b0}};
            end
          end
          ST_OUT: begin
            out_index_q <= out_index_q + CAND_ONE;
            if (out_last) begin
              state_q <= ST_IDLE;
            end
          end
          default: begin
            state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // Free mask, data under ST_FREE
  always @(posedge clk) begin
    if (sol_start) begin
      free_q <= ~elim_pivots & col_limit;
    end else if (free_step) begin
      free_q <= free_q & ~free_low;
    end
  end

  // ==========================================================================
  // Candidate solutions
  // ==========================================================================
  // x_0 has no free column and x_c has t_c. A visit shifts every candidate
  // down by one and puts the solved bit on top when column j is a pivot, or
  // the free bit when it is not. After column 0, column k is at bit 63 - k.
  reg [COL_W-1:0] free_col_q[1:CANDS-1];

  genvar cand;
  generate
    for (cand = 0; cand < CANDS; cand = cand + 1) begin : g_cand
      wire solved_bit;
      wire free_bit_in;
      wire top_bit;

      assign solved_bit = visit_row_q[ROW_R] ^ (^(visit_row_q[COLS-1:0] & cand_x_q[cand]));
      assign top_bit = visit_pivot_q ? solved_bit : free_bit_in;

      if (cand > 0) begin : g_free
        localparam [CAND_W-1:0] FREE_SLOT = cand - 1;

        assign free_bit_in = free_col_q[cand] == visit_col_q;

        always @(posedge clk) begin
          if (free_step & (free_count_q == FREE_SLOT)) begin
            free_col_q[cand] <= free_col;
          end
        end
      end else begin : g_base
        assign free_bit_in = 1'b0;
      end

      always @(posedge clk) begin
        if (sol_start) begin
          cand_x_q[cand] <= {COLS{1'b0}};
        end else if (visit_valid) begin
          cand_x_q[cand] <= {top_bit, cand_x_q[cand][COLS-1:1]};
        end
      end
    end
  endgenerate

  // Stream with the columns back in order
  reg     [COLS-1:0] out_x;
  integer            out_col;

  always @(*) begin
    for (out_col = 0; out_col < COLS; out_col = out_col + 1) begin
      out_x[out_col] = cand_x_q[out_index_q][COLS-1-out_col];
    end
  end

  always @(posedge clk) begin
    sol_cand_x <= out_x;
  end

  assign sol_busy       = state_q != ST_IDLE;
  assign sol_free_count = free_count_q;

endmodule
