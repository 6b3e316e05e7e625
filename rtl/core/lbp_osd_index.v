// ============================================================================
// lbp_osd_index.v : index writes of the local columns by ID
// ============================================================================

module lbp_osd_index (
    clk,
    rst_n,
    idx_start,
    csel_count,
    csel_index,
    osd_index_wr,
    osd_index_wr_id,
    osd_index_wr_col,
    idx_busy,
    idx_done
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer COLS = LBP_OSD_COLS;
  localparam integer COL_W = LBP_OSD_COL_W;
  localparam integer COUNT_W = LBP_OSD_NCOL_W;
  localparam integer VAR_W = LBP_VAR_W;
  localparam integer STEP_W = LBP_SWEEP_W;
  localparam integer POS_W = 6;
  localparam integer WIDE_W = VAR_W + 4;
  localparam [WIDE_W-1:0] BANKS = LBP_BANKS[WIDE_W-1:0];
  localparam [WIDE_W-1:0] LANE_BANKS = 8;
  localparam [WIDE_W-1:0] ENTRIES = LBP_ENTRIES[WIDE_W-1:0];
  localparam integer LAND = LBP_OSD_INDEX_LAND;

  input wire clk;
  input wire rst_n;
  input wire idx_start;
  input wire [COUNT_W-1:0] csel_count;
  input wire [COLS*VAR_W-1:0] csel_index;
  output reg osd_index_wr;
  output reg [VAR_W-1:0] osd_index_wr_id;
  output reg [COL_W-1:0] osd_index_wr_col;
  output wire idx_busy;
  output wire idx_done;

  // Position k of step s is plane k / 8, bank (s / 16) x 8 + k mod 8 and
  // entry s mod 16
  function [VAR_W-1:0] variable_id;
    input [VAR_W-1:0] sweep_index;
    reg [WIDE_W-1:0] step;
    reg [WIDE_W-1:0] plane;
    reg [WIDE_W-1:0] lane_bank;
    // Formed four bits wider so that builds of fewer than 16 steps fit, and
    // only the low bits are the ID
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WIDE_W-1:0] wide_id;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      step = {{(WIDE_W - STEP_W) {1'b0}}, sweep_index[VAR_W-1:POS_W]};
      plane = {{(WIDE_W - 3) {1'b0}}, sweep_index[POS_W-1:3]};
      lane_bank = {{(WIDE_W - 3) {1'b0}}, sweep_index[2:0]};
      wide_id = (plane * BANKS + (step >> 4) * LANE_BANKS + lane_bank) * ENTRIES +
          {{(WIDE_W - 4) {1'b0}}, step[3:0]};
      variable_id = wide_id[VAR_W-1:0];
    end
  endfunction

  reg                active_q;
  reg  [COUNT_W-1:0] column_q;
  reg  [   LAND-1:0] landing_q;

  wire [COUNT_W-1:0] column;
  wire [  VAR_W-1:0] column_id;
  wire               issue;
  wire               finish;

  // ==========================================================================
  // One write a cycle, column 0 first
  // ==========================================================================
  assign column = idx_start ? {COUNT_W{1'b0}} : column_q;
  assign column_id = variable_id(csel_index[column*VAR_W+:VAR_W]);
  assign issue = (idx_start | active_q) & (column < csel_count);
  assign finish = (idx_start | active_q) & ~issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      column_q     <= {COUNT_W{1'b0}};
      osd_index_wr <= 1'b0;
    end else begin
      osd_index_wr <= issue;
      if (issue) begin
        active_q <= 1'b1;
        column_q <= column + 1'b1;
      end else begin
        active_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      osd_index_wr_id  <= column_id;
      osd_index_wr_col <= column[COL_W-1:0];
    end
  end

  // ==========================================================================
  // Done once the last write has passed W1 and W2 of the posterior unit
  // ==========================================================================
  // With no local column the finish comes in the start cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landing_q <= {LAND{1'b0}};
    end else begin
      landing_q <= {landing_q[LAND-2:0], finish};
    end
  end

  assign idx_busy = active_q | (|landing_q[LAND-2:0]);
  assign idx_done = landing_q[LAND-1];

endmodule
