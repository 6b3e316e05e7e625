// ============================================================================
// lbp_osd_eliminate.v : GF(2) elimination array of the local system
// ============================================================================

module lbp_osd_eliminate (
    clk,
    rst_n,
    elim_start,
    row_valid_e0,
    row_e0,
    elim_pivots,
    elim_basis,
    elim_inconsistent,
    elim_busy
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer COLS = LBP_OSD_COLS;
  localparam integer ROW_W = LBP_OSD_ROW_W;
  localparam integer LINK_W = COLS * ROW_W - (COLS * (COLS - 1)) / 2;

  input wire clk;
  input wire rst_n;
  input wire elim_start;
  input wire row_valid_e0;
  input wire [ROW_W-1:0] row_e0;
  output wire [COLS-1:0] elim_pivots;
  output wire [COLS*ROW_W-1:0] elim_basis;
  output reg elim_inconsistent;
  output wire elim_busy;

  // Stage j sees columns j .. 63 and r, packed from its own offset in link_row
  wire [LINK_W-1:0] link_row;
  wire [  COLS-1:0] link_valid;
  wire              last_out_valid;
  wire              last_out_r;

  assign link_row[ROW_W-1:0] = row_e0;
  assign link_valid[0]       = row_valid_e0;

  // ==========================================================================
  // Stages
  // ==========================================================================
  genvar stage;
  generate
    for (stage = 0; stage < COLS; stage = stage + 1) begin : g_stage
      localparam integer W = ROW_W - stage;
      localparam integer OFFSET = stage * ROW_W - (stage * (stage - 1)) / 2;

      reg  [W-1:0] basis_q;
      reg          occupied_q;
      wire [W-1:0] row_in;
      wire         row_in_valid;
      wire         lead;
      wire         take;
      wire [W-2:0] row_out;

      assign row_in = link_row[OFFSET+:W];
      assign row_in_valid = link_valid[stage];
      assign lead = row_in[0];

      // Pivot select, local to the stage
      assign take = row_in_valid & lead & ~occupied_q;
      assign row_out = row_in[W-1:1] ^ ({(W - 1) {lead & occupied_q}} & basis_q[W-1:1]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occupied_q <= 1'b0;
        end else if (elim_start) begin
          occupied_q <= 1'b0;
        end else if (take) begin
          occupied_q <= 1'b1;
        end
      end

      // A basis row is written once between starts
      always @(posedge clk) begin
        if (take) begin
          basis_q <= row_in;
        end
      end

      assign elim_pivots[stage] = occupied_q;
      assign elim_basis[stage*ROW_W+stage+:W] = basis_q;
      if (stage > 0) begin : g_low
        assign elim_basis[stage*ROW_W+:stage] = {stage{1'b0}};
      end

      // Pass register of the next stage
      if (stage < COLS - 1) begin : g_pass
        reg [W-2:0] pass_q;
        reg         pass_valid_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pass_valid_q <= 1'b0;
          end else if (elim_start) begin
            pass_valid_q <= 1'b0;
          end else begin
            pass_valid_q <= row_in_valid & ~take;
          end
        end

        always @(posedge clk) begin
          pass_q <= row_out;
        end

        assign link_row[OFFSET+W+:W-1] = pass_q;
        assign link_valid[stage+1]     = pass_valid_q;
      end else begin : g_last
        assign last_out_valid = row_in_valid & ~take;
        assign last_out_r     = row_out[0];
      end
    end
  endgenerate

  // ==========================================================================
  // Inconsistent flag and drain
  // ==========================================================================
  // A row that leaves the last stage carries r only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elim_inconsistent <= 1'b0;
    end else if (elim_start) begin
      elim_inconsistent <= 1'b0;
    end else if (last_out_valid & last_out_r) begin
      elim_inconsistent <= 1'b1;
    end
  end

  // The input register E0 belongs to the collector and is not counted here
  assign elim_busy = |link_valid[COLS-1:1];

endmodule
