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
  reg  [  COL_W-1:0] select_q;
  reg                select_active_q;
  reg  [  COL_W-1:0] visit_q;
  reg                visit_valid_q;
  reg                visit_pivot_q;
  reg  [  ROW_W-1:0] visit_row_q;
  reg  [ CAND_W-1:0] out_index_q;
  reg  [   COLS-1:0] cand_x_q        [0:CANDS-1];

  wire [   COLS-1:0] col_limit;
  wire [   COLS-1:0] free_low;
  wire               free_more;
  wire               free_step;
  wire               visit_last;
  wire [   COLS-1:0] visit_onehot;
  wire [  ROW_W-1:0] select_row;
  wire               out_last;

  // ==========================================================================
  // Free columns
  // ==========================================================================
  // Non-pivot columns below n, the lowest taken first
  assign col_limit = ~({COLS{1'b1}} << sol_cols);
  assign free_low = free_q & (~free_q + {{(COLS - 1) {1'b0}}, 1'b1});
  assign free_more = (free_count_q != order_q) & (|free_q);
  assign free_step = (state_q == ST_FREE) & free_more;

  // ==========================================================================
  // Back substitution
  // ==========================================================================
  // The basis row of the next column is registered one cycle ahead
  assign select_row = elim_basis[select_q*ROW_W+:ROW_W];
  assign visit_last = visit_valid_q & (visit_q == {COL_W{1'b0}});
  assign visit_onehot = {{(COLS - 1) {1'b0}}, visit_valid_q & visit_pivot_q} << visit_q;

  always @(posedge clk) begin
    visit_row_q   <= select_row;
    visit_pivot_q <= elim_pivots[select_q];
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  assign out_last = out_index_q == free_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      free_count_q    <= {CAND_W{1'b0}};
      order_q         <= {ORDER_W{1'b0}};
      select_q        <= {COL_W{1'b0}};
      select_active_q <= 1'b0;
      visit_q         <= {COL_W{1'b0}};
      visit_valid_q   <= 1'b0;
      out_index_q     <= {CAND_W{1'b0}};
      sol_cand_valid  <= 1'b0;
      sol_cand_index  <= {CAND_W{1'b0}};
      sol_cand_last   <= 1'b0;
    end else begin
      visit_q        <= select_q;
      visit_valid_q  <= select_active_q;
      sol_cand_valid <= state_q == ST_OUT;
      sol_cand_index <= out_index_q;
      sol_cand_last  <= (state_q == ST_OUT) & out_last;
      if (sol_start) begin
        state_q         <= ST_FREE;
        free_count_q    <= {CAND_W{1'b0}};
        order_q         <= sol_order;
        select_active_q <= 1'b0;
        visit_valid_q   <= 1'b0;
        sol_cand_valid  <= 1'b0;
        sol_cand_last   <= 1'b0;
      end else begin
        case (state_q)
          ST_FREE: begin
            if (free_more) begin
              free_count_q <= free_count_q + CAND_ONE;
            end else begin
              state_q         <= ST_SUBST;
              select_q        <= COL_LAST;
              select_active_q <= 1'b1;
            end
          end
          ST_SUBST: begin
            if (select_active_q) begin
              select_q <= select_q - COL_ONE;
              if (select_q == {COL_W{1'b0}}) begin
                select_active_q <= 1'b0;
              end
            end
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
  // x_0 starts at zero and x_c with its free column set. A visit writes
  // bit j of every candidate when column j is a pivot.
  genvar cand;
  generate
    for (cand = 0; cand < CANDS; cand = cand + 1) begin : g_cand
      wire solved_bit;

      assign solved_bit = visit_row_q[ROW_R] ^ (^(visit_row_q[COLS-1:0] & cand_x_q[cand]));

      wire free_load;

      if (cand > 0) begin : g_free
        localparam [CAND_W-1:0] FREE_SLOT = cand - 1;

        assign free_load = free_step & (free_count_q == FREE_SLOT);
      end else begin : g_base
        assign free_load = 1'b0;
      end

      always @(posedge clk) begin
        if (sol_start) begin
          cand_x_q[cand] <= {COLS{1'b0}};
        end else if (free_load) begin
          cand_x_q[cand] <= free_low;
        end else begin
          cand_x_q[cand] <= (cand_x_q[cand] & ~visit_onehot) | ({COLS{solved_bit}} & visit_onehot);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    sol_cand_x <= cand_x_q[out_index_q];
  end

  assign sol_busy       = state_q != ST_IDLE;
  assign sol_free_count = free_count_q;

endmodule
