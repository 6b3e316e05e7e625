// ============================================================================
// lbp_cnp.v : check-node processor for one lane
// ============================================================================

module lbp_cnp (
    clk,
    rst_n,
    host_cfg_norm_a,
    host_cfg_norm_b,
    sch_valid_rx,
    sch_valid_cn1,
    sch_grp_first_cn1,
    sch_valid_cn2,
    sch_grp_first_cn2,
    sch_valid_fn,
    sch_valid_out,
    sch_grp_last_out,
    emem_slot_valid_rx,
    chk_syn_bit_rx,
    vpu_q8_cn1,
    cnp_segq_in_ready,
    cnp_segq_out_valid,
    cnp_segq_count,
    cnp_segq_head_out,
    cnp_rowq_in_ready,
    cnp_rowq_out_valid,
    cnp_rowq_count,
    cnp_rowq_head_out,
    cnp_segq_entry_cn2,
    cnp_rowq_entry_fn,
    cnp_r_out
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Widths and fields
  // ==========================================================================
  // verilog_format: off
  localparam integer MAG_W             = LBP_MSG_W - 1;
  localparam integer LANE_MSG_W        = LBP_SLOTS * LBP_MSG_W;
  localparam integer PAIRS             = LBP_SLOTS / 2;
  localparam integer QUADS             = LBP_SLOTS / 4;
  localparam integer PAIR_IDX_W        = 1;
  localparam integer QUAD_IDX_W        = 2;
  localparam integer SLOT_IDX_W        = 3;
  localparam integer ORD_W             = 5;
  localparam integer EDGE_IDX_W        = ORD_W + SLOT_IDX_W;
  localparam integer MERGE_W           = 2 * MAG_W + 1;

  // Normalization: rnd(A x m / 16) - B, clamped to 0..127
  localparam integer NORM_SHIFT        = 4;
  localparam integer PROD_W            = MAG_W + LBP_NORM_A_W + 1;

  localparam [MAG_W-1:0] MAG_MAX       = {MAG_W{1'b1}};
  localparam [ORD_W-1:0] ORD_ONE       = 1;
  localparam [PROD_W-1:0] NORM_HALF    = 1 << (NORM_SHIFT - 1);
  localparam [PROD_W-1:0] PROD_MAG_MAX = {{(PROD_W - MAG_W) {1'b0}}, MAG_MAX};

  // Segment queue entry
  localparam integer SEGQ_SIGN_LSB     = 0;
  localparam integer SEGQ_VALID_LSB    = LBP_SLOTS;
  localparam integer SEGQ_ORD_LSB      = 2 * LBP_SLOTS;
  localparam integer SEGQ_W            = 2 * LBP_SLOTS + ORD_W;

  // Row queue entry
  localparam integer ROWQ_EDGE_LSB     = 0;
  localparam integer ROWQ_NORM2_LSB    = EDGE_IDX_W;
  localparam integer ROWQ_NORM1_LSB    = EDGE_IDX_W + MAG_W;
  localparam integer ROWQ_PARITY       = EDGE_IDX_W + 2 * MAG_W;
  localparam integer ROWQ_W            = EDGE_IDX_W + 2 * MAG_W + 1;

  localparam integer COUNT_W           = LBP_FLIGHT_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  // verilog_format: off
  input  wire                    clk;
  input  wire                    rst_n;
  input  wire [LBP_NORM_A_W-1:0] host_cfg_norm_a;
  input  wire [LBP_NORM_B_W-1:0] host_cfg_norm_b;
  input  wire                    sch_valid_rx;
  input  wire                    sch_valid_cn1;
  input  wire                    sch_grp_first_cn1;
  input  wire                    sch_valid_cn2;
  input  wire                    sch_grp_first_cn2;
  // The queue controls act in the array and are read here only by the
  // bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                    sch_valid_fn;
  input  wire                    sch_valid_out;
  input  wire                    sch_grp_last_out;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [LBP_SLOTS-1:0]    emem_slot_valid_rx;
  input  wire                    chk_syn_bit_rx;
  input  wire [LANE_MSG_W-1:0]   vpu_q8_cn1;
  // The array keeps the queues of every lane. Ready and occupancy are read
  // only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                    cnp_segq_in_ready;
  input  wire [COUNT_W-1:0]      cnp_segq_count;
  input  wire                    cnp_rowq_in_ready;
  input  wire [COUNT_W-1:0]      cnp_rowq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                    cnp_segq_out_valid;
  input  wire [SEGQ_W-1:0]       cnp_segq_head_out;
  input  wire                    cnp_rowq_out_valid;
  input  wire [ROWQ_W-1:0]       cnp_rowq_head_out;
  output wire [SEGQ_W-1:0]       cnp_segq_entry_cn2;
  output wire [ROWQ_W-1:0]       cnp_rowq_entry_fn;
  output wire [LANE_MSG_W-1:0]   cnp_r_out;
  // verilog_format: on

  // ==========================================================================
  // Functions
  // ==========================================================================
  // Merge of two sorted pairs, a holding the earlier edges. Returns
  // {b_wins, min1, min2}. b takes min1 only when strictly smaller, so the
  // earlier edge keeps min1 on a tie.
  function [MERGE_W-1:0] merge_mins(input [MAG_W-1:0] a_min1, input [MAG_W-1:0] a_min2,
                                    input [MAG_W-1:0] b_min1, input [MAG_W-1:0] b_min2);
    reg             b_wins;
    reg [MAG_W-1:0] min1;
    reg [MAG_W-1:0] min2;
    begin
      b_wins = b_min1 < a_min1;
      if (b_wins) begin
        min1 = b_min1;
        min2 = (a_min1 < b_min2) ? a_min1 : b_min2;
      end else begin
        min1 = a_min1;
        min2 = (a_min2 < b_min1) ? a_min2 : b_min1;
      end
      merge_mins = {b_wins, min1, min2};
    end
  endfunction

  function [MAG_W-1:0] normalize(input [MAG_W-1:0] magnitude, input [LBP_NORM_A_W-1:0] factor,
                                 input [LBP_NORM_B_W-1:0] offset);
    reg [PROD_W-1:0] product;
    reg [PROD_W-1:0] rounded;
    reg [PROD_W-1:0] offset_ext;
    reg [PROD_W-1:0] reduced;
    begin
      product = {{(PROD_W - LBP_NORM_A_W) {1'b0}}, factor} * {{(PROD_W - MAG_W) {1'b0}}, magnitude};
      rounded = (product + NORM_HALF) >> NORM_SHIFT;
      offset_ext = {{(PROD_W - LBP_NORM_B_W) {1'b0}}, offset};
      reduced = rounded - offset_ext;
      if (rounded <= offset_ext) begin
        normalize = {MAG_W{1'b0}};
      end else if (reduced > PROD_MAG_MAX) begin
        normalize = MAG_MAX;
      end else begin
        normalize = reduced[MAG_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // RX to CN1
  // ==========================================================================
  reg [LBP_SLOTS-1:0] cnp_slot_valid_cn1;
  reg                 cnp_syn_bit_cn1;

  always @(posedge clk) begin
    if (sch_valid_rx) begin
      cnp_slot_valid_cn1 <= emem_slot_valid_rx;
      cnp_syn_bit_cn1    <= chk_syn_bit_rx;
    end
  end

  // ==========================================================================
  // CN1: magnitudes, signs, first two tree levels
  // ==========================================================================
  wire [ LBP_SLOTS*MAG_W-1:0] cnp_mag_cn1;
  wire [       LBP_SLOTS-1:0] cnp_sign_cn1;
  wire [     PAIRS*MAG_W-1:0] cnp_pair_min1_cn1;
  wire [     PAIRS*MAG_W-1:0] cnp_pair_min2_cn1;
  wire [PAIRS*PAIR_IDX_W-1:0] cnp_pair_idx_cn1;
  wire [     QUADS*MAG_W-1:0] cnp_quad_min1_cn1;
  wire [     QUADS*MAG_W-1:0] cnp_quad_min2_cn1;
  wire [QUADS*QUAD_IDX_W-1:0] cnp_quad_idx_cn1;
  wire                        cnp_seg_parity_cn1;
  reg  [           ORD_W-1:0] cnp_seg_ord_next;
  wire [           ORD_W-1:0] cnp_seg_ord_cn1;

  genvar slot;
  genvar pair;
  genvar quad;

  // Slot magnitudes
  // An invalid slot counts as 127 with a clear sign, so it never takes min1
  // from a valid edge and leaves the parity alone.
  generate
    for (slot = 0; slot < LBP_SLOTS; slot = slot + 1) begin : g_slot_cn1
      wire [LBP_MSG_W-1:0] q8;
      wire [    MAG_W-1:0] q8_abs;

      assign q8 = vpu_q8_cn1[slot*LBP_MSG_W+:LBP_MSG_W];
      assign q8_abs = q8[LBP_MSG_W-1] ? (~q8[MAG_W-1:0] + 1'b1) : q8[MAG_W-1:0];
      assign cnp_mag_cn1[slot*MAG_W+:MAG_W] = cnp_slot_valid_cn1[slot] ? q8_abs : MAG_MAX;
      assign cnp_sign_cn1[slot] = cnp_slot_valid_cn1[slot] & q8[LBP_MSG_W-1];
    end
  endgenerate

  assign cnp_seg_parity_cn1 = ^cnp_sign_cn1;

  // Tree level 1
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair_cn1
      wire [MAG_W-1:0] even_mag;
      wire [MAG_W-1:0] odd_mag;
      wire             odd_wins;

      assign even_mag = cnp_mag_cn1[(2*pair)*MAG_W+:MAG_W];
      assign odd_mag = cnp_mag_cn1[(2*pair+1)*MAG_W+:MAG_W];
      assign odd_wins = odd_mag < even_mag;
      assign cnp_pair_min1_cn1[pair*MAG_W+:MAG_W] = odd_wins ? odd_mag : even_mag;
      assign cnp_pair_min2_cn1[pair*MAG_W+:MAG_W] = odd_wins ? even_mag : odd_mag;
      assign cnp_pair_idx_cn1[pair] = odd_wins;
    end
  endgenerate

  // Tree level 2
  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad_cn1
      wire [MERGE_W-1:0] merged;
      wire               high_wins;

      assign merged = merge_mins(
          cnp_pair_min1_cn1[(2*quad)*MAG_W+:MAG_W],
          cnp_pair_min2_cn1[(2*quad)*MAG_W+:MAG_W],
          cnp_pair_min1_cn1[(2*quad+1)*MAG_W+:MAG_W],
          cnp_pair_min2_cn1[(2*quad+1)*MAG_W+:MAG_W]
      );
      assign high_wins = merged[MERGE_W-1];
      assign cnp_quad_min1_cn1[quad*MAG_W+:MAG_W] = merged[2*MAG_W-1:MAG_W];
      assign cnp_quad_min2_cn1[quad*MAG_W+:MAG_W] = merged[MAG_W-1:0];
      assign cnp_quad_idx_cn1[quad*QUAD_IDX_W+:QUAD_IDX_W] = high_wins ?
          {1'b1, cnp_pair_idx_cn1[2*quad+1]} : {1'b0, cnp_pair_idx_cn1[2*quad]};
    end
  endgenerate

  // Segment ordinal within the row
  assign cnp_seg_ord_cn1 = sch_grp_first_cn1 ? {ORD_W{1'b0}} : cnp_seg_ord_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnp_seg_ord_next <= {ORD_W{1'b0}};
    end else if (sch_valid_cn1) begin
      cnp_seg_ord_next <= cnp_seg_ord_cn1 + ORD_ONE;
    end
  end

  // ==========================================================================
  // CN1 to CN2
  // ==========================================================================
  reg [     QUADS*MAG_W-1:0] cnp_quad_min1_cn2;
  reg [     QUADS*MAG_W-1:0] cnp_quad_min2_cn2;
  reg [QUADS*QUAD_IDX_W-1:0] cnp_quad_idx_cn2;
  reg [       LBP_SLOTS-1:0] cnp_sign_cn2;
  reg [       LBP_SLOTS-1:0] cnp_slot_valid_cn2;
  reg                        cnp_seg_parity_cn2;
  reg                        cnp_syn_bit_cn2;
  reg [           ORD_W-1:0] cnp_seg_ord_cn2;

  always @(posedge clk) begin
    if (sch_valid_cn1) begin
      cnp_quad_min1_cn2  <= cnp_quad_min1_cn1;
      cnp_quad_min2_cn2  <= cnp_quad_min2_cn1;
      cnp_quad_idx_cn2   <= cnp_quad_idx_cn1;
      cnp_sign_cn2       <= cnp_sign_cn1;
      cnp_slot_valid_cn2 <= cnp_slot_valid_cn1;
      cnp_seg_parity_cn2 <= cnp_seg_parity_cn1;
      cnp_syn_bit_cn2    <= cnp_syn_bit_cn1;
      cnp_seg_ord_cn2    <= cnp_seg_ord_cn1;
    end
  end

  // ==========================================================================
  // CN2: last tree level and row merge
  // ==========================================================================
  wire [   MERGE_W-1:0] cnp_seg_merge_cn2;
  wire [     MAG_W-1:0] cnp_seg_min1_cn2;
  wire [     MAG_W-1:0] cnp_seg_min2_cn2;
  wire [SLOT_IDX_W-1:0] cnp_seg_slot_cn2;
  wire [EDGE_IDX_W-1:0] cnp_seg_edge_cn2;
  wire [   MERGE_W-1:0] cnp_row_merge_cn2;
  wire [EDGE_IDX_W-1:0] cnp_row_edge_cn2;

  reg  [     MAG_W-1:0] cnp_row_min1;
  reg  [     MAG_W-1:0] cnp_row_min2;
  reg  [EDGE_IDX_W-1:0] cnp_row_edge;
  reg                   cnp_row_parity;

  // Tree level 3
  assign cnp_seg_merge_cn2 = merge_mins(
      cnp_quad_min1_cn2[0+:MAG_W],
      cnp_quad_min2_cn2[0+:MAG_W],
      cnp_quad_min1_cn2[MAG_W+:MAG_W],
      cnp_quad_min2_cn2[MAG_W+:MAG_W]
  );
  assign cnp_seg_min1_cn2 = cnp_seg_merge_cn2[2*MAG_W-1:MAG_W];
  assign cnp_seg_min2_cn2 = cnp_seg_merge_cn2[MAG_W-1:0];
  assign cnp_seg_slot_cn2 = cnp_seg_merge_cn2[MERGE_W-1] ?
      {1'b1, cnp_quad_idx_cn2[QUAD_IDX_W+:QUAD_IDX_W]} : {1'b0, cnp_quad_idx_cn2[0+:QUAD_IDX_W]};
  assign cnp_seg_edge_cn2 = {cnp_seg_ord_cn2, cnp_seg_slot_cn2};

  // Merge into the running row state
  assign cnp_row_merge_cn2 = merge_mins(
      cnp_row_min1, cnp_row_min2, cnp_seg_min1_cn2, cnp_seg_min2_cn2
  );
  assign cnp_row_edge_cn2 = cnp_row_merge_cn2[MERGE_W-1] ? cnp_seg_edge_cn2 : cnp_row_edge;

  // Row state
  // FN reads this state in the cycle in which the first segment of the next
  // group may already be merging, which is safe because the merge only lands
  // at the end of that cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnp_row_min1   <= MAG_MAX;
      cnp_row_min2   <= MAG_MAX;
      cnp_row_edge   <= {EDGE_IDX_W{1'b0}};
      cnp_row_parity <= 1'b0;
    end else if (sch_valid_cn2) begin
      if (sch_grp_first_cn2) begin
        cnp_row_min1   <= cnp_seg_min1_cn2;
        cnp_row_min2   <= cnp_seg_min2_cn2;
        cnp_row_edge   <= cnp_seg_edge_cn2;
        cnp_row_parity <= cnp_seg_parity_cn2 ^ cnp_syn_bit_cn2;
      end else begin
        cnp_row_min1   <= cnp_row_merge_cn2[2*MAG_W-1:MAG_W];
        cnp_row_min2   <= cnp_row_merge_cn2[MAG_W-1:0];
        cnp_row_edge   <= cnp_row_edge_cn2;
        cnp_row_parity <= cnp_row_parity ^ cnp_seg_parity_cn2;
      end
    end
  end

  // ==========================================================================
  // Segment queue entry, pushed at CN2
  // ==========================================================================
  assign cnp_segq_entry_cn2 = {cnp_seg_ord_cn2, cnp_slot_valid_cn2, cnp_sign_cn2};

  // ==========================================================================
  // FN: normalization into the row queue entry
  // ==========================================================================
  assign cnp_rowq_entry_fn = {
    cnp_row_parity,
    normalize(cnp_row_min1, host_cfg_norm_a, host_cfg_norm_b),
    normalize(cnp_row_min2, host_cfg_norm_a, host_cfg_norm_b),
    cnp_row_edge
  };

  // ==========================================================================
  // OUT: R' of the oldest segment
  // ==========================================================================
  wire [ LBP_SLOTS-1:0] cnp_sign_out;
  wire [ LBP_SLOTS-1:0] cnp_slot_valid_out;
  wire [     ORD_W-1:0] cnp_seg_ord_out;
  wire                  cnp_row_parity_out;
  wire [     MAG_W-1:0] cnp_norm1_out;
  wire [     MAG_W-1:0] cnp_norm2_out;
  wire [EDGE_IDX_W-1:0] cnp_row_edge_out;
  wire                  cnp_heads_valid_out;

  assign cnp_sign_out        = cnp_segq_head_out[SEGQ_SIGN_LSB+:LBP_SLOTS];
  assign cnp_slot_valid_out  = cnp_segq_head_out[SEGQ_VALID_LSB+:LBP_SLOTS];
  assign cnp_seg_ord_out     = cnp_segq_head_out[SEGQ_ORD_LSB+:ORD_W];
  assign cnp_row_parity_out  = cnp_rowq_head_out[ROWQ_PARITY];
  assign cnp_norm1_out       = cnp_rowq_head_out[ROWQ_NORM1_LSB+:MAG_W];
  assign cnp_norm2_out       = cnp_rowq_head_out[ROWQ_NORM2_LSB+:MAG_W];
  assign cnp_row_edge_out    = cnp_rowq_head_out[ROWQ_EDGE_LSB+:EDGE_IDX_W];
  assign cnp_heads_valid_out = cnp_segq_out_valid & cnp_rowq_out_valid;

  generate
    for (slot = 0; slot < LBP_SLOTS; slot = slot + 1) begin : g_slot_out
      localparam [SLOT_IDX_W-1:0] SLOT_INDEX = slot;

      wire                 is_min1_edge;
      wire [    MAG_W-1:0] magnitude;
      wire                 negative;
      wire [LBP_MSG_W-1:0] message;

      assign is_min1_edge = cnp_row_edge_out == {cnp_seg_ord_out, SLOT_INDEX};
      assign magnitude = is_min1_edge ? cnp_norm2_out : cnp_norm1_out;
      assign negative = cnp_row_parity_out ^ cnp_sign_out[slot];
      assign message = negative ? (~{1'b0, magnitude} + 1'b1) : {1'b0, magnitude};
      assign cnp_r_out[slot*LBP_MSG_W+:LBP_MSG_W] =
          (cnp_heads_valid_out & cnp_slot_valid_out[slot]) ? message : {LBP_MSG_W{1'b0}};
    end
  endgenerate

endmodule
