// ============================================================================
// lbp_synd_check.v : syndrome lookup, row parity, unsatisfied count, fold
// ============================================================================

module lbp_synd_check (
    clk,
    rst_n,
    sch_stall_iter,
    sch_stall_scan,
    vpu_hazard_hz,
    osd_hold_hz,
    sch_pass_start,
    sch_valid_dec,
    sch_mode_dec,
    sch_valid_rx,
    sch_ctl_rx,
    ctx_seg_dec,
    ing_syndrome,
    emem_slot_valid_rx,
    vpu_bit_rx,
    chk_syn_bit_rx,
    chk_unsat,
    chk_fold,
    chk_iter_fail,
    chk_iter_id,
    chk_row_flag
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = LBP_LANES;
  localparam integer SLOTS = LBP_SLOTS;
  localparam integer SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam integer CHECK_W = LBP_CHECK_W;
  localparam integer CHECKS_W = LANES * CHECK_W;
  localparam integer UNSAT_W = LBP_UNSAT_W;
  localparam integer SUM_W = LBP_LANE_W + 1;
  localparam integer ID_W = LBP_ITER_ID_W;

  localparam [UNSAT_W:0] UNSAT_MAX = LBP_CHECKS[UNSAT_W:0];

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire sch_stall_iter;
  input wire sch_stall_scan;
  input wire [LBP_PLANES-1:0] vpu_hazard_hz;
  input wire osd_hold_hz;
  input wire sch_pass_start;
  input wire sch_valid_dec;
  input wire [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  // The checker needs only the mode and the group bits of the RX control word
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sch_valid_rx;
  input wire [LBP_CTL_W-1:0] sch_ctl_rx;
  input wire [SEGS_W-1:0] ctx_seg_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LBP_CHECKS-1:0] ing_syndrome;
  input wire [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  input wire [LBP_LANE_SLOTS-1:0] vpu_bit_rx;
  output wire [LANES-1:0] chk_syn_bit_rx;
  output wire [UNSAT_W-1:0] chk_unsat;
  output wire [LBP_CHECKS-1:0] chk_fold;
  output wire chk_iter_fail;
  output wire [ID_W-1:0] chk_iter_id;
  output wire [LANES-1:0] chk_row_flag;

  // --------------------------------------------------------------------------
  // Set bits of a lane vector
  // --------------------------------------------------------------------------
  function [SUM_W-1:0] lane_count;
    input [LANES-1:0] bits;
    integer index;
    begin
      lane_count = {SUM_W{1'b0}};
      for (index = 0; index < LANES; index = index + 1) begin
        lane_count = lane_count + {{(SUM_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Modes that clear and count the unsatisfied rows
  // --------------------------------------------------------------------------
  function count_mode;
    input [LBP_CTL_MODE_W-1:0] mode;
    begin
      count_mode = (mode == LBP_MODE_ITER) | (mode == LBP_MODE_EVAL) |
          (mode == LBP_MODE_MARK_NEAR) | (mode == LBP_MODE_SCAN);
    end
  endfunction

  // ==========================================================================
  // DEC: syndrome bit of each lane's row
  // ==========================================================================
  wire [   LANES-1:0] syn_dec;
  wire [   LANES-1:0] row_dec;
  wire [CHECKS_W-1:0] check_dec;

  genvar lane;
  genvar check;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_dec
      assign check_dec[lane*CHECK_W+:CHECK_W] =
          ctx_seg_dec[lane*LBP_SEG_W+LBP_SEG_CHECK_LSB+:CHECK_W];
      assign row_dec[lane] = ctx_seg_dec[lane*LBP_SEG_W+LBP_SEG_ROW_VALID];
      assign syn_dec[lane] = ing_syndrome[check_dec[lane*CHECK_W+:CHECK_W]];
    end
  endgenerate

  // ==========================================================================
  // PC, HZ and RX: carried with the segment, frozen by a stall
  // ==========================================================================
  wire sch_stall;

  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  reg [   LANES-1:0] syn_pc_q;
  reg [   LANES-1:0] row_pc_q;
  reg [CHECKS_W-1:0] check_pc_q;
  reg [   LANES-1:0] syn_hz_q;
  reg [   LANES-1:0] row_hz_q;
  reg [CHECKS_W-1:0] check_hz_q;
  reg [   LANES-1:0] syn_rx_q;
  reg [   LANES-1:0] row_rx_q;
  reg [CHECKS_W-1:0] check_rx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_pc_q <= {LANES{1'b0}};
      row_pc_q <= {LANES{1'b0}};
      syn_hz_q <= {LANES{1'b0}};
      row_hz_q <= {LANES{1'b0}};
      syn_rx_q <= {LANES{1'b0}};
      row_rx_q <= {LANES{1'b0}};
    end else if (!sch_stall) begin
      syn_pc_q <= syn_dec & {LANES{sch_valid_dec}};
      row_pc_q <= row_dec & {LANES{sch_valid_dec}};
      syn_hz_q <= syn_pc_q;
      row_hz_q <= row_pc_q;
      syn_rx_q <= syn_hz_q;
      row_rx_q <= row_hz_q;
    end
  end

  always @(posedge clk) begin
    if (!sch_stall) begin
      check_pc_q <= check_dec;
      check_hz_q <= check_pc_q;
      check_rx_q <= check_hz_q;
    end
  end

  assign chk_syn_bit_rx = syn_rx_q;

  // ==========================================================================
  // RX: row parity over the row's segments
  // ==========================================================================
  wire [LBP_CTL_MODE_W-1:0] rx_mode;
  wire                      rx_iter_mode;
  wire                      rx_first;
  wire                      rx_row_end;
  wire                      rx_count_mode;
  wire                      rx_fold_mode;
  wire                      rx_far_mode;

  wire [         LANES-1:0] seg_parity;
  wire [         LANES-1:0] row_parity;
  wire [         LANES-1:0] seg_any;
  wire [         LANES-1:0] row_any;
  reg  [         LANES-1:0] parity_acc_q;
  reg  [         LANES-1:0] any_acc_q;

  assign rx_mode       = sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];
  assign rx_iter_mode  = rx_mode == LBP_MODE_ITER;
  assign rx_first      = sch_ctl_rx[LBP_CTL_GRP_FIRST];
  assign rx_row_end    = sch_valid_rx & sch_ctl_rx[LBP_CTL_GRP_LAST];
  assign rx_count_mode = count_mode(rx_mode);
  assign rx_fold_mode  = rx_mode == LBP_MODE_OUTPUT;
  assign rx_far_mode   = rx_mode == LBP_MODE_MARK_FAR;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_parity
      assign seg_parity[lane] =
          ^(vpu_bit_rx[lane*SLOTS+:SLOTS] & emem_slot_valid_rx[lane*SLOTS+:SLOTS]);
      assign row_parity[lane] = (parity_acc_q[lane] & ~rx_first) ^ seg_parity[lane];
      assign seg_any[lane] =
          |(vpu_bit_rx[lane*SLOTS+:SLOTS] & emem_slot_valid_rx[lane*SLOTS+:SLOTS]);
      assign row_any[lane] = (any_acc_q[lane] & ~rx_first) | seg_any[lane];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_acc_q <= {LANES{1'b0}};
      any_acc_q    <= {LANES{1'b0}};
    end else if (sch_valid_rx) begin
      parity_acc_q <= row_parity;
      any_acc_q    <= row_any;
    end
  end

  // Iteration bit of the segment at RX, counted over the ITER_START
  // segments of the pass
  reg  rx_parity_q;
  wire rx_parity;

  assign rx_parity = rx_parity_q ^ sch_ctl_rx[LBP_CTL_ITER_START];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_parity_q <= 1'b0;
    end else if (sch_pass_start) begin
      rx_parity_q <= 1'b0;
    end else if (sch_valid_rx && rx_iter_mode) begin
      rx_parity_q <= rx_parity;
    end
  end

  // ==========================================================================
  // Row end, one cycle after RX
  // ==========================================================================
  reg                iter_end_q;
  reg                iter_bit_q;
  reg                count_end_q;
  reg                fold_end_q;
  reg [   LANES-1:0] unsat_rows_q;
  reg [   LANES-1:0] fold_rows_q;
  reg [   LANES-1:0] row_flag_q;
  reg [CHECKS_W-1:0] fold_check_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_end_q   <= 1'b0;
      iter_bit_q   <= 1'b0;
      count_end_q  <= 1'b0;
      fold_end_q   <= 1'b0;
      unsat_rows_q <= {LANES{1'b0}};
      fold_rows_q  <= {LANES{1'b0}};
      row_flag_q   <= {LANES{1'b0}};
    end else begin
      iter_end_q   <= rx_row_end & rx_iter_mode;
      iter_bit_q   <= rx_parity;
      count_end_q  <= rx_row_end & rx_count_mode;
      fold_end_q   <= rx_row_end & rx_fold_mode;
      unsat_rows_q <= row_rx_q & (row_parity ^ syn_rx_q);
      fold_rows_q  <= row_rx_q & row_parity;
      row_flag_q   <= row_rx_q & (rx_far_mode ? row_any : (row_parity ^ syn_rx_q));
    end
  end

  // Row flag of the post-processor passes: r_c of every row, or in MARK_FAR
  // whether the row holds a marked variable
  assign chk_row_flag = row_flag_q;

  always @(posedge clk) begin
    fold_check_q <= check_rx_q;
  end

  // ==========================================================================
  // Results, two cycles after RX
  // ==========================================================================
  // A pass of the counting modes clears the count and an OUTPUT pass clears
  // the fold, each at its first DEC, so results hold across passes of the
  // other kinds. MARK_FAR counts nothing, because its bits are marks.
  reg                       pass_new_q;
  reg  [       UNSAT_W-1:0] unsat_q;
  reg  [    LBP_CHECKS-1:0] fold_q;

  wire                      dec_first;
  wire [LBP_CTL_MODE_W-1:0] dec_mode;
  wire                      dec_count;
  wire                      dec_output;
  wire                      clear_unsat;
  wire                      clear_fold;
  wire [         SUM_W-1:0] unsat_rows;
  wire [         UNSAT_W:0] unsat_sum;
  wire [       UNSAT_W-1:0] unsat_next;
  wire [    LBP_CHECKS-1:0] fold_toggle;

  assign dec_first   = pass_new_q & sch_valid_dec;
  assign dec_mode    = sch_mode_dec;
  assign dec_count   = count_mode(dec_mode);
  assign dec_output  = dec_mode == LBP_MODE_OUTPUT;
  assign clear_unsat = dec_first & dec_count;
  assign clear_fold  = dec_first & dec_output;

  // Count, saturating at the check count
  assign unsat_rows = lane_count(unsat_rows_q);
  assign unsat_sum  = {1'b0, unsat_q} + {{(UNSAT_W + 1 - SUM_W) {1'b0}}, unsat_rows};
  assign unsat_next = (unsat_sum > UNSAT_MAX) ? UNSAT_MAX[UNSAT_W-1:0] : unsat_sum[UNSAT_W-1:0];

  // Fold targets: every lane decodes its CHECK, several may hit one bit
  generate
    for (check = 0; check < LBP_CHECKS; check = check + 1) begin : g_fold
      localparam [CHECK_W-1:0] CHECK_ID = check;
      wire [LANES-1:0] hits;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hit
        assign hits[lane] = fold_rows_q[lane] & (fold_check_q[lane*CHECK_W+:CHECK_W] == CHECK_ID);
      end
      assign fold_toggle[check] = ^hits;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_new_q <= 1'b0;
      unsat_q    <= {UNSAT_W{1'b0}};
      fold_q     <= {LBP_CHECKS{1'b0}};
    end else begin
      if (sch_pass_start) begin
        pass_new_q <= 1'b1;
      end else if (sch_valid_dec) begin
        pass_new_q <= 1'b0;
      end

      if (clear_unsat) begin
        unsat_q <= {UNSAT_W{1'b0}};
      end else if (count_end_q) begin
        unsat_q <= unsat_next;
      end

      if (clear_fold) begin
        fold_q <= {LBP_CHECKS{1'b0}};
      end else if (fold_end_q) begin
        fold_q <= fold_q ^ fold_toggle;
      end
    end
  end

  assign chk_unsat = unsat_q;
  assign chk_fold  = fold_q;

  // ==========================================================================
  // Iteration result, two cycles after RX
  // ==========================================================================
  // A row result of the named iteration adds to the flag, and one of the
  // next iteration replaces flag and name in the same cycle, so a late
  // failure is never charged to the iteration after it
  reg             iter_fail_q;
  reg  [ID_W-1:0] iter_id_q;

  wire [ID_W-1:0] end_id;
  wire            end_fail;

  assign end_id   = {1'b1, iter_bit_q};
  assign end_fail = |unsat_rows_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_fail_q <= 1'b0;
      iter_id_q   <= LBP_ITER_ID_NONE;
    end else if (sch_pass_start) begin
      iter_fail_q <= 1'b0;
      iter_id_q   <= LBP_ITER_ID_NONE;
    end else if (iter_end_q) begin
      iter_id_q <= end_id;
      if (iter_id_q == end_id) begin
        iter_fail_q <= iter_fail_q | end_fail;
      end else begin
        iter_fail_q <= end_fail;
      end
    end
  end

  assign chk_iter_fail = iter_fail_q;
  assign chk_iter_id   = iter_id_q;

endmodule
