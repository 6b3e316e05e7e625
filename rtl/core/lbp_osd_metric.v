// ============================================================================
// lbp_osd_metric.v : weight change of each candidate and the choice
// ============================================================================

module lbp_osd_metric (
    clk,
    rst_n,
    met_start,
    met_prior,
    met_flip,
    sol_cand_valid,
    sol_cand_index,
    sol_cand_last,
    sol_cand_x,
    met_done,
    met_choice,
    met_dw,
    met_d
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer COLS = LBP_OSD_COLS;
  localparam integer PRIOR_W = LBP_OSD_PRIOR_W;
  localparam integer CAND_W = LBP_OSD_CAND_W;
  localparam integer DW_W = LBP_OSD_DW_W;

  // Adder tree: 64 terms, four to a sum at each of M1, M2 and M3
  localparam integer FAN = 4;
  localparam integer SUMS_M1 = COLS / FAN;
  localparam integer SUMS_M2 = SUMS_M1 / FAN;
  localparam integer SUM_M1_W = PRIOR_W + 2;
  localparam integer SUM_M2_W = SUM_M1_W + 2;

  input wire clk;
  input wire rst_n;
  input wire met_start;
  input wire [COLS*PRIOR_W-1:0] met_prior;
  input wire [COLS-1:0] met_flip;
  input wire sol_cand_valid;
  input wire [CAND_W-1:0] sol_cand_index;
  input wire sol_cand_last;
  input wire [COLS-1:0] sol_cand_x;
  output reg met_done;
  output reg [CAND_W-1:0] met_choice;
  output reg [DW_W-1:0] met_dw;
  output reg [COLS-1:0] met_d;

  // Candidate beside the sums
  reg                         valid_m1_q;
  reg                         valid_m2_q;
  reg                         valid_m3_q;
  reg                         last_m1_q;
  reg                         last_m2_q;
  reg                         last_m3_q;
  reg  [          CAND_W-1:0] index_m1_q;
  reg  [          CAND_W-1:0] index_m2_q;
  reg  [          CAND_W-1:0] index_m3_q;
  reg  [            COLS-1:0] x_m1_q;
  reg  [            COLS-1:0] x_m2_q;
  reg  [            COLS-1:0] x_m3_q;
  reg  [SUMS_M1*SUM_M1_W-1:0] sum_m1_q;
  reg  [SUMS_M2*SUM_M2_W-1:0] sum_m2_q;
  reg  [            DW_W-1:0] dw_m3_q;
  reg                         kept_q;

  wire [SUMS_M1*SUM_M1_W-1:0] sum_m1;
  wire [SUMS_M2*SUM_M2_W-1:0] sum_m2;
  wire [            DW_W-1:0] dw_m3;
  wire                        keep;

  // ==========================================================================
  // M1: signed weights of the set bits, first two levels
  // ==========================================================================
  // A prior is never -128, so its negation fits the same width
  genvar group;
  generate
    for (group = 0; group < SUMS_M1; group = group + 1) begin : g_m1
      wire signed [SUM_M1_W-1:0] term[0:FAN-1];
      genvar part;

      for (part = 0; part < FAN; part = part + 1) begin : g_term
        localparam integer COL = group * FAN + part;
        wire signed [PRIOR_W-1:0] prior;
        wire signed [PRIOR_W-1:0] weight;

        assign prior = met_prior[COL*PRIOR_W+:PRIOR_W];
        assign weight = met_flip[COL] ? -prior : prior;
        assign term[part] = sol_cand_x[COL] ? {{2{weight[PRIOR_W-1]}}, weight} : {SUM_M1_W{1'b0}};
      end

      assign sum_m1[group*SUM_M1_W+:SUM_M1_W] = (term[0] + term[1]) + (term[2] + term[3]);
    end
  endgenerate

  // ==========================================================================
  // M2 and M3: two levels each
  // ==========================================================================
  generate
    for (group = 0; group < SUMS_M2; group = group + 1) begin : g_m2
      wire signed [SUM_M2_W-1:0] part_sum[0:FAN-1];
      genvar part;

      for (part = 0; part < FAN; part = part + 1) begin : g_part
        wire [SUM_M1_W-1:0] sum;

        assign sum = sum_m1_q[(group*FAN+part)*SUM_M1_W+:SUM_M1_W];
        assign part_sum[part] = {{2{sum[SUM_M1_W-1]}}, sum};
      end

      assign sum_m2[group*SUM_M2_W+:SUM_M2_W] =
          (part_sum[0] + part_sum[1]) + (part_sum[2] + part_sum[3]);
    end
  endgenerate

  wire signed [DW_W-1:0] part_m3[0:FAN-1];
  genvar part_index;

  generate
    for (part_index = 0; part_index < FAN; part_index = part_index + 1) begin : g_m3
      wire [SUM_M2_W-1:0] sum;

      assign sum = sum_m2_q[part_index*SUM_M2_W+:SUM_M2_W];
      assign part_m3[part_index] = {{(DW_W - SUM_M2_W) {sum[SUM_M2_W-1]}}, sum};
    end
  endgenerate

  assign dw_m3 = (part_m3[0] + part_m3[1]) + (part_m3[2] + part_m3[3]);

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1_q <= 1'b0;
      valid_m2_q <= 1'b0;
      valid_m3_q <= 1'b0;
    end else if (met_start) begin
      valid_m1_q <= 1'b0;
      valid_m2_q <= 1'b0;
      valid_m3_q <= 1'b0;
    end else begin
      valid_m1_q <= sol_cand_valid;
      valid_m2_q <= valid_m1_q;
      valid_m3_q <= valid_m2_q;
    end
  end

  always @(posedge clk) begin
    last_m1_q  <= sol_cand_last;
    last_m2_q  <= last_m1_q;
    last_m3_q  <= last_m2_q;
    index_m1_q <= sol_cand_index;
    index_m2_q <= index_m1_q;
    index_m3_q <= index_m2_q;
    x_m1_q     <= sol_cand_x;
    x_m2_q     <= x_m1_q;
    x_m3_q     <= x_m2_q;
    sum_m1_q   <= sum_m1;
    sum_m2_q   <= sum_m2;
    dw_m3_q    <= dw_m3;
  end

  // ==========================================================================
  // M4: choice
  // ==========================================================================
  // Candidates arrive in index order, so a strict compare keeps OSD-0 and
  // then the lower free column on a tie
  assign keep = valid_m3_q & (~kept_q | ($signed(dw_m3_q) < $signed(met_dw)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q     <= 1'b0;
      met_done   <= 1'b0;
      met_choice <= {CAND_W{1'b0}};
      met_dw     <= {DW_W{1'b0}};
    end else if (met_start) begin
      kept_q   <= 1'b0;
      met_done <= 1'b0;
    end else begin
      met_done <= valid_m3_q & last_m3_q;
      if (keep) begin
        kept_q     <= 1'b1;
        met_choice <= index_m3_q;
        met_dw     <= dw_m3_q;
      end
    end
  end

  always @(posedge clk) begin
    if (keep) begin
      met_d <= x_m3_q;
    end
  end

endmodule
