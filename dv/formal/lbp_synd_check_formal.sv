// ============================================================================
// lbp_synd_check_formal.sv : formal harness for the syndrome checker
// ============================================================================

module lbp_synd_check_formal (
    clk,
    rst_n,
    sch_stall,
    sch_pass_start,
    sch_valid_dec,
    sch_ctl_dec,
    sch_valid_rx,
    sch_ctl_rx,
    ctx_seg_dec,
    ing_syndrome,
    emem_slot_valid_rx,
    vpu_bit_rx
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int LANES = LBP_LANES;
  localparam int SLOTS = LBP_SLOTS;
  localparam int CHECKS = LBP_CHECKS;
  localparam int CHECK_W = LBP_CHECK_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int UNSAT_W = LBP_UNSAT_W;
  localparam int ID_W = LBP_ITER_ID_W;
  localparam int SEGS_W = LANES * LBP_SEG_W;

  input logic clk;
  input logic rst_n;
  input logic sch_stall;
  input logic sch_pass_start;
  input logic sch_valid_dec;
  input logic [CTL_W-1:0] sch_ctl_dec;
  input logic sch_valid_rx;
  input logic [CTL_W-1:0] sch_ctl_rx;
  input logic [SEGS_W-1:0] ctx_seg_dec;
  input logic [CHECKS-1:0] ing_syndrome;
  input logic [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  input logic [LBP_LANE_SLOTS-1:0] vpu_bit_rx;

  logic [LANES-1:0] chk_syn_bit_rx;
  logic [UNSAT_W-1:0] chk_unsat;
  logic [CHECKS-1:0] chk_fold;
  logic chk_iter_fail;
  logic [ID_W-1:0] chk_iter_id;
  logic [LANES-1:0] chk_row_flag;

  // Modes that clear and count the unsatisfied rows, and modes with a row
  // flag
  function automatic logic count_mode(input logic [LBP_CTL_MODE_W-1:0] mode);
    return mode == LBP_MODE_ITER || mode == LBP_MODE_EVAL || mode == LBP_MODE_MARK_NEAR ||
        mode == LBP_MODE_SCAN;
  endfunction

  function automatic logic flag_mode(input logic [LBP_CTL_MODE_W-1:0] mode);
    return mode == LBP_MODE_MARK_NEAR || mode == LBP_MODE_MARK_FAR || mode == LBP_MODE_SCAN;
  endfunction

  // The checker forms its stall from the scheduler's terms, driven here so
  // that it equals the free stall of the harness
  lbp_synd_check dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .sch_stall_iter    (1'b1),
      .sch_stall_scan    (1'b0),
      .vpu_hazard_hz     (LBP_PLANES'(sch_stall)),
      .osd_hold_hz       (1'b0),
      .sch_pass_start    (sch_pass_start),
      .sch_valid_dec     (sch_valid_dec),
      .sch_mode_dec      (sch_ctl_dec[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]),
      .sch_valid_rx      (sch_valid_rx),
      .sch_ctl_rx        (sch_ctl_rx),
      .ctx_seg_dec       (ctx_seg_dec),
      .ing_syndrome      (ing_syndrome),
      .emem_slot_valid_rx(emem_slot_valid_rx),
      .vpu_bit_rx        (vpu_bit_rx),
      .chk_syn_bit_rx    (chk_syn_bit_rx),
      .chk_unsat         (chk_unsat),
      .chk_fold          (chk_fold),
      .chk_iter_fail     (chk_iter_fail),
      .chk_iter_id       (chk_iter_id),
      .chk_row_flag      (chk_row_flag)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Table rows at DEC
  // ==========================================================================
  // The table is free: every lane of a group holds one row, named by its
  // check and its valid bit, and the row's edges are the valid slots of the
  // group's segments
  logic [CHECK_W-1:0] check_dec[LANES];
  logic [  LANES-1:0] row_dec;

  always @(*) begin
    for (int lane = 0; lane < LANES; lane++) begin
      check_dec[lane] = ctx_seg_dec[lane*LBP_SEG_W+LBP_SEG_CHECK_LSB+:CHECK_W];
      row_dec[lane]   = ctx_seg_dec[lane*LBP_SEG_W+LBP_SEG_ROW_VALID];
    end
  end

  // ==========================================================================
  // Scheduler pipeline from DEC to RX
  // ==========================================================================
  // DEC, PC and HZ advance together while sch_stall is low, and a segment
  // enters RX from HZ in a cycle without a stall
  logic valid_pc;
  logic valid_hz;
  logic valid_rx;
  logic [CTL_W-1:0] ctl_pc;
  logic [CTL_W-1:0] ctl_hz;
  logic [CTL_W-1:0] ctl_rx;
  logic [CHECK_W-1:0] check_pc[LANES];
  logic [CHECK_W-1:0] check_hz[LANES];
  logic [CHECK_W-1:0] check_rx[LANES];
  logic [LANES-1:0] row_pc;
  logic [LANES-1:0] row_hz;
  logic [LANES-1:0] row_rx;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pc <= 1'b0;
      valid_hz <= 1'b0;
      valid_rx <= 1'b0;
    end else begin
      valid_rx <= valid_hz && !sch_stall;
      if (!sch_stall) begin
        valid_pc <= sch_valid_dec;
        valid_hz <= valid_pc;
      end
    end
    if (!sch_stall) begin
      ctl_pc   <= sch_ctl_dec;
      ctl_hz   <= ctl_pc;
      ctl_rx   <= ctl_hz;
      check_pc <= check_dec;
      check_hz <= check_pc;
      check_rx <= check_hz;
      row_pc   <= row_dec;
      row_hz   <= row_pc;
      row_rx   <= row_hz;
    end
  end

  // ==========================================================================
  // Scheduler rules
  // ==========================================================================
  // A stall holds a segment at HZ. A pass starts with the pipeline empty
  // and its row results written, keeps one mode, and the syndrome holds
  // still while it runs. Every lane keeps its row over the segments of a
  // group, and groups do not nest. No stop marks are added at RX, so passes
  // cut short by a stop are outside this harness.
  logic [LBP_CTL_MODE_W-1:0] pass_mode;
  logic pass_new;
  logic group_open;
  logic [CHECK_W-1:0] check_last[LANES];
  logic [LANES-1:0] row_last;
  logic [CHECKS-1:0] syndrome_last;
  logic [2:0] quiet;
  logic rows_equal;

  always @(*) begin
    rows_equal = row_dec == row_last;
    for (int lane = 0; lane < LANES; lane++) begin
      if (check_dec[lane] != check_last[lane]) rows_equal = 1'b0;
    end
  end

  always @(posedge clk) begin
    syndrome_last <= ing_syndrome;
    if (!rst_n) begin
      pass_mode  <= LBP_MODE_ITER;
      pass_new   <= 1'b0;
      group_open <= 1'b0;
      quiet      <= '0;
    end else begin
      if (sch_pass_start) pass_new <= 1'b1;
      else if (sch_valid_dec && !sch_stall) pass_new <= 1'b0;
      if (sch_valid_dec && !sch_stall && pass_new) pass_mode <= sch_ctl_dec[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];
      if (sch_valid_dec && !sch_stall) begin
        group_open <= !sch_ctl_dec[LBP_CTL_GRP_LAST];
        check_last <= check_dec;
        row_last   <= row_dec;
      end
      quiet <= {quiet[1:0], sch_valid_rx};
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (sch_stall) assume (valid_hz);
      assume (sch_valid_rx == valid_rx);
      if (valid_rx) assume (sch_ctl_rx == ctl_rx);
      if (sch_pass_start) begin
        assume (!sch_valid_dec && !valid_pc && !valid_hz && !valid_rx && quiet == '0 &&
                !group_open);
      end
      if (sch_valid_dec && !pass_new) begin
        assume (sch_ctl_dec[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == pass_mode);
      end
      if (sch_valid_dec) begin
        assume (sch_ctl_dec[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] <= LBP_MODE_SCAN);
        assume (sch_ctl_dec[LBP_CTL_GRP_FIRST] == !group_open);
        if (group_open) assume (rows_equal);
      end
      if (!sch_pass_start) assume (ing_syndrome == syndrome_last);
    end
  end

  // ==========================================================================
  // Reference parity
  // ==========================================================================
  // Each lane's row parity is the XOR of the decision bits of its valid
  // slots over the group, and the row's result is that parity XOR the
  // syndrome bit of its check. Results count, fold and fail one cycle
  // after RX. The row flag is that result, or in MARK_FAR the OR of the
  // bits of the valid slots.
  logic [LANES-1:0] seg_parity;
  logic [LANES-1:0] seg_any;
  logic [LANES-1:0] acc;
  logic [LANES-1:0] any_acc;
  logic [LANES-1:0] parity_rx;
  logic [LANES-1:0] any_rx;
  logic [LANES-1:0] syndrome_rx;
  logic row_end;
  logic [LBP_CTL_MODE_W-1:0] mode_rx;

  always @(*) begin
    for (int lane = 0; lane < LANES; lane++) begin
      seg_parity[lane]  = ^(vpu_bit_rx[lane*SLOTS+:SLOTS] & emem_slot_valid_rx[lane*SLOTS+:SLOTS]);
      seg_any[lane]     = |(vpu_bit_rx[lane*SLOTS+:SLOTS] & emem_slot_valid_rx[lane*SLOTS+:SLOTS]);
      syndrome_rx[lane] = ing_syndrome[check_rx[lane]];
    end
  end

  assign parity_rx = (ctl_rx[LBP_CTL_GRP_FIRST] ? '0 : acc) ^ seg_parity;
  assign any_rx    = (ctl_rx[LBP_CTL_GRP_FIRST] ? '0 : any_acc) | seg_any;
  assign row_end   = valid_rx && ctl_rx[LBP_CTL_GRP_LAST];
  assign mode_rx   = ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      acc     <= '0;
      any_acc <= '0;
    end else if (valid_rx) begin
      acc     <= parity_rx;
      any_acc <= any_rx;
    end
  end

  // Iteration of each row result, from the ITER_START segments of the run
  logic iter_bit;
  logic iter_bit_rx;

  assign iter_bit_rx = iter_bit ^ ctl_rx[LBP_CTL_ITER_START];

  always @(posedge clk) begin
    if (!rst_n || sch_pass_start) iter_bit <= 1'b0;
    else if (valid_rx && mode_rx == LBP_MODE_ITER) iter_bit <= iter_bit_rx;
  end

  // Row results one cycle after RX
  logic [LANES-1:0] unsat_end;
  logic [LANES-1:0] fold_end;
  logic [LANES-1:0] flag_end;
  logic [CHECK_W-1:0] check_end[LANES];
  logic flag_check;
  logic count_end;
  logic out_end;
  logic iter_end;
  logic iter_bit_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_end  <= 1'b0;
      out_end    <= 1'b0;
      iter_end   <= 1'b0;
      flag_check <= 1'b0;
      flag_end   <= '0;
    end else begin
      count_end  <= row_end && count_mode(mode_rx);
      flag_check <= row_end && flag_mode(mode_rx);
      flag_end   <= row_rx & (mode_rx == LBP_MODE_MARK_FAR ? any_rx : parity_rx ^ syndrome_rx);
      out_end   <= row_end && mode_rx == LBP_MODE_OUTPUT;
      iter_end  <= row_end && mode_rx == LBP_MODE_ITER;
    end
    unsat_end    <= row_rx & (parity_rx ^ syndrome_rx);
    fold_end     <= row_rx & parity_rx;
    check_end    <= check_rx;
    iter_bit_end <= iter_bit_rx;
  end

  // Unsatisfied count and the any-row flag since the clear, fold of the
  // OUTPUT pass, failure of each iteration of the run
  logic [UNSAT_W:0] unsat_count;
  logic [UNSAT_W:0] unsat_sum;
  logic any_unsat;
  logic [CHECKS-1:0] fold;
  logic [CHECKS-1:0] fold_toggle;
  logic iter_named;
  logic iter_last;
  logic iter_failed;
  logic clear_count;
  logic clear_fold;

  assign clear_count = pass_new && sch_valid_dec && count_mode(sch_ctl_dec[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);
  assign clear_fold = pass_new && sch_valid_dec && sch_ctl_dec[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_OUTPUT;

  always @(*) begin
    unsat_sum   = unsat_count;
    fold_toggle = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      unsat_sum += (UNSAT_W + 1)'(unsat_end[lane]);
      if (fold_end[lane]) fold_toggle[check_end[lane]] = !fold_toggle[check_end[lane]];
    end
    if (unsat_sum > CHECKS) unsat_sum = CHECKS;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unsat_count <= '0;
      any_unsat   <= 1'b0;
      fold        <= '0;
      iter_named  <= 1'b0;
      iter_last   <= 1'b0;
      iter_failed <= 1'b0;
    end else begin
      if (clear_count) begin
        unsat_count <= '0;
        any_unsat   <= 1'b0;
      end else if (count_end) begin
        unsat_count <= unsat_sum;
        any_unsat   <= any_unsat || unsat_end != '0;
      end

      if (clear_fold) fold <= '0;
      else if (out_end) fold <= fold ^ fold_toggle;

      // Rows reach RX in issue order, so the results of an iteration
      // follow those of the one before it
      if (sch_pass_start) begin
        iter_named  <= 1'b0;
        iter_failed <= 1'b0;
      end else if (iter_end) begin
        iter_named <= 1'b1;
        iter_last <= iter_bit_end;
        iter_failed <= ((iter_named && iter_last == iter_bit_end) && iter_failed) ||
            unsat_end != '0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The count, fold and iteration result equal the reference after every
  // row, so after every layer and iteration. A count of zero or an
  // iteration named without failure means every reference row result of
  // that span was zero. The syndrome bit at RX is that of the row's check.
  always @(posedge clk) begin
    if (rst_n) begin
      p_unsat_exact : assert ((UNSAT_W + 1)'(chk_unsat) == unsat_count);
      p_match_zero : assert (chk_unsat != '0 || !any_unsat);
      p_fold_exact : assert (chk_fold == fold);
      p_iter_exact :
      assert (chk_iter_id == (iter_named ? {1'b1, iter_last} : LBP_ITER_ID_NONE) &&
                             chk_iter_fail == (iter_named && iter_failed));
      if (chk_iter_id[1] && !chk_iter_fail) p_stop_zero : assert (iter_named && !iter_failed);
      if (sch_valid_rx) p_syn_bit : assert (chk_syn_bit_rx == syndrome_rx);
      if (flag_check) p_row_flag : assert (chk_row_flag == flag_end);
    end
  end

  // ==========================================================================
  // Invariants that close the induction
  // ==========================================================================
  logic [LANES-1:0] syndrome_pc;
  logic [LANES-1:0] syndrome_hz;
  logic checks_pc;
  logic checks_hz;
  logic checks_rx;
  logic checks_end;

  always @(*) begin
    checks_pc  = 1'b1;
    checks_hz  = 1'b1;
    checks_rx  = 1'b1;
    checks_end = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      syndrome_pc[lane] = ing_syndrome[check_pc[lane]];
      syndrome_hz[lane] = ing_syndrome[check_hz[lane]];
      if (dut.check_pc_q[lane*CHECK_W+:CHECK_W] != check_pc[lane]) checks_pc = 1'b0;
      if (dut.check_hz_q[lane*CHECK_W+:CHECK_W] != check_hz[lane]) checks_hz = 1'b0;
      if (dut.check_rx_q[lane*CHECK_W+:CHECK_W] != check_rx[lane]) checks_rx = 1'b0;
      if (dut.fold_check_q[lane*CHECK_W+:CHECK_W] != check_end[lane]) checks_end = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_pc :
      assert (dut.row_pc_q == (valid_pc ? row_pc : '0) &&
                     dut.syn_pc_q == (valid_pc ? syndrome_pc : '0) && (!valid_pc || checks_pc));
      p_hz :
      assert (dut.row_hz_q == (valid_hz ? row_hz : '0) &&
                     dut.syn_hz_q == (valid_hz ? syndrome_hz : '0) && (!valid_hz || checks_hz));
      if (valid_rx)
        p_rx : assert (dut.row_rx_q == row_rx && dut.syn_rx_q == syndrome_rx && checks_rx);
      p_acc :
      assert (dut.parity_acc_q == acc && dut.any_acc_q == any_acc && dut.rx_parity_q == iter_bit);
      p_ends :
      assert (dut.iter_end_q == iter_end && dut.count_end_q == count_end &&
                       dut.fold_end_q == out_end && dut.pass_new_q == pass_new);
      if (count_end || iter_end) p_unsat_rows : assert (dut.unsat_rows_q == unsat_end);
      if (iter_end) p_iter_bit : assert (dut.iter_bit_q == iter_bit_end);
      if (out_end) p_fold_rows : assert (dut.fold_rows_q == fold_end && checks_end);
      p_any : assert (any_unsat == (unsat_count != '0) && unsat_count <= CHECKS);
      if (pass_new) begin
        p_new_empty :
        assert (!valid_pc && !valid_hz && !valid_rx && !count_end && !out_end &&
                              !iter_end && !group_open);
      end
      if (valid_pc) p_mode_pc : assert (ctl_pc[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == pass_mode);
      if (valid_hz) p_mode_hz : assert (ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == pass_mode);
      if (valid_rx) p_mode_rx : assert (ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == pass_mode);
      if (count_end || out_end || iter_end) p_end_quiet : assert (quiet[0]);
      if (count_end) p_count_mode : assert (count_mode(pass_mode));
      if (flag_check) p_flag_mode : assert (flag_mode(pass_mode));
      if (out_end) p_out_mode : assert (pass_mode == LBP_MODE_OUTPUT);
      if (iter_end) p_iter_mode : assert (pass_mode == LBP_MODE_ITER);
      p_mode_legal : assert (pass_mode <= LBP_MODE_SCAN);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      c_two_rows_fold :
      cover (out_end && fold_toggle != '0 && check_end[0] == check_end[1] &&
                               fold_end[1:0] == 2'b11 && fold != '0);
      c_far_flag : cover (flag_check && pass_mode == LBP_MODE_MARK_FAR && chk_row_flag[1:0] == 2'b11);
      c_count_three : cover (count_end && unsat_count == 2 && unsat_end[2:0] == 3'b111);
      c_iter_stop :
      cover (chk_iter_id == 2'b11 && !chk_iter_fail && iter_end && $past(chk_iter_fail));
      c_match_after_group :
      cover (count_end && chk_unsat == '0 && $past(
          valid_rx && !ctl_rx[LBP_CTL_GRP_FIRST], 2
      ) && sch_stall);
    end
  end

endmodule
