// ============================================================================
// lbp_synd_check_checker.sv : bound assertions for the syndrome checker
// ============================================================================

module lbp_synd_check_checker #(
    parameter int LANES     = 8,
    parameter int CHECKS    = 256,
    parameter int UNSAT_W   = 11,
    parameter int SLOTS     = 8,
    parameter int CHECK_W   = 8,
    parameter int SEG_W     = 73,
    parameter int CHECK_LSB = 64,
    parameter int ROW_BIT   = 72,
    parameter int CTL_W     = 11
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sch_stall,
    input logic                   sch_pass_start,
    input logic                   sch_valid_dec,
    input logic [            2:0] sch_mode_dec,
    input logic                   sch_valid_rx,
    input logic [      CTL_W-1:0] sch_ctl_rx,
    input logic [LANES*SEG_W-1:0] ctx_seg_dec,
    input logic [     CHECKS-1:0] ing_syndrome,
    input logic [LANES*SLOTS-1:0] emem_slot_valid_rx,
    input logic [LANES*SLOTS-1:0] vpu_bit_rx,
    input logic [      LANES-1:0] chk_syn_bit_rx,
    input logic [    UNSAT_W-1:0] chk_unsat,
    input logic [     CHECKS-1:0] chk_fold,
    input logic                   chk_iter_fail,
    input logic [            1:0] chk_iter_id,
    input logic [      LANES-1:0] chk_row_flag
);

  // Cycles seen, read by testbenches to confirm the checker is bound
  int unsigned cycles_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_checked <= 0;
    end else begin
      cycles_checked <= cycles_checked + 1;
    end
  end

  a_unsat_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(chk_unsat) <= CHECKS)
  else $error("unsatisfied count %0d above %0d", chk_unsat, CHECKS);

  // Within a pass the count only grows, and it returns to zero only when a
  // new pass clears it
  a_unsat_grows :
  assert property (@(posedge clk) disable iff (!rst_n) chk_unsat != $past(
      chk_unsat
  ) |-> chk_unsat > $past(
      chk_unsat
  ) || chk_unsat == '0)
  else $error("unsatisfied count fell from %0d to %0d", $past(chk_unsat), chk_unsat);

  a_results_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({chk_unsat, chk_fold}))
  else $error("unknown checker result");

  a_syn_known :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_rx |-> !$isunknown(chk_syn_bit_rx))
  else $error("unknown syndrome bit at RX");

  // No count change in the cycle a pass starts, since nothing of the new
  // pass has reached RX
  a_quiet_start :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pass_start |=> $stable(
      chk_unsat
  ) && $stable(
      chk_fold
  ))
  else $error("result changed one cycle after a pass start");

  // --------------------------------------------------------------------------
  // Iteration result
  // --------------------------------------------------------------------------
  a_iter_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_start |=> chk_iter_id == 2'b00 && !chk_iter_fail)
  else $error("iteration result not cleared by a pass start");

  a_iter_fail_named :
  assert property (@(posedge clk) disable iff (!rst_n) chk_iter_fail |-> chk_iter_id[1])
  else $error("iteration failure without an iteration");

  // Within an iteration the flag only rises. A pass start aside, the name
  // moves only to the next iteration.
  a_iter_fail_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_iter_fail && !sch_pass_start |=> chk_iter_fail || chk_iter_id != $past(
      chk_iter_id
  ))
  else $error("iteration failure dropped within its iteration");

  a_iter_name_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_iter_id[1] && !sch_pass_start |=>
      chk_iter_id == $past(
      chk_iter_id
  ) || chk_iter_id == {1'b1, !$past(
      chk_iter_id[0]
  )})
  else $error("iteration name jumped from %0d to %0d", $past(chk_iter_id), chk_iter_id);

  // --------------------------------------------------------------------------
  // Reference parity
  // --------------------------------------------------------------------------
  // Each row's check and syndrome bit are carried from DEC to RX as the
  // scheduler moves the segment. The row's parity is the XOR of the
  // decision bits of its valid slots over the group, and its result that
  // parity XOR the syndrome bit. The results count, fold and fail one cycle
  // after RX, the count and the any-row flag from the first DEC of a
  // counting pass, the fold from the first DEC of an OUTPUT pass, and the
  // iteration result from the pass start.
  localparam int MODE_LSB = 0;
  localparam int FIRST_BIT = 4;
  localparam int LAST_BIT = 5;
  localparam int ITER_START_BIT = 9;
  localparam logic [2:0] MODE_ITER = 3'd0;
  localparam logic [2:0] MODE_EVAL = 3'd1;
  localparam logic [2:0] MODE_OUTPUT = 3'd2;
  localparam logic [2:0] MODE_MARK_NEAR = 3'd3;
  localparam logic [2:0] MODE_MARK_FAR = 3'd4;
  localparam logic [2:0] MODE_SCAN = 3'd5;

  // Modes that clear and count the unsatisfied rows
  function automatic logic count_mode(logic [2:0] mode);
    return mode == MODE_ITER || mode == MODE_EVAL || mode == MODE_MARK_NEAR || mode == MODE_SCAN;
  endfunction

  function automatic logic flag_mode(logic [2:0] mode);
    return mode == MODE_MARK_NEAR || mode == MODE_MARK_FAR || mode == MODE_SCAN;
  endfunction

  logic [LANES-1:0][CHECK_W-1:0] check_dec;
  logic [LANES-1:0][CHECK_W-1:0] check_pc;
  logic [LANES-1:0][CHECK_W-1:0] check_hz;
  logic [LANES-1:0][CHECK_W-1:0] check_rx;
  logic [LANES-1:0][CHECK_W-1:0] check_end;
  logic [LANES-1:0] row_dec;
  logic [LANES-1:0] syn_dec;
  logic [LANES-1:0] row_pc;
  logic [LANES-1:0] row_hz;
  logic [LANES-1:0] row_rx;
  logic [LANES-1:0] syn_pc;
  logic [LANES-1:0] syn_hz;
  logic [LANES-1:0] syn_rx;
  logic [LANES-1:0] seg_parity;
  logic [LANES-1:0] parity_acc;
  logic [LANES-1:0] parity_rx;
  logic [LANES-1:0] seg_any;
  logic [LANES-1:0] any_acc;
  logic [LANES-1:0] any_rx;
  logic [LANES-1:0] flag_end;
  logic flag_check;
  logic far_open;
  logic [LANES-1:0] unsat_end;
  logic [LANES-1:0] fold_end;
  logic [2:0] mode_rx;
  logic row_end;
  logic count_end;
  logic out_end;
  logic iter_end;
  logic iter_bit;
  logic iter_bit_rx;
  logic iter_bit_end;
  logic pass_new;
  logic first_dec;
  int unsigned unsat_count;
  int unsigned unsat_sum;
  logic any_unsat;
  logic [CHECKS-1:0] fold;
  logic [CHECKS-1:0] fold_toggle;
  logic iter_named;
  logic iter_last;
  logic iter_failed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      check_dec[lane]  = ctx_seg_dec[lane*SEG_W+CHECK_LSB+:CHECK_W];
      row_dec[lane]    = ctx_seg_dec[lane*SEG_W+ROW_BIT];
      syn_dec[lane]    = ing_syndrome[check_dec[lane]];
      seg_parity[lane] = ^(vpu_bit_rx[lane*SLOTS+:SLOTS] & emem_slot_valid_rx[lane*SLOTS+:SLOTS]);
      seg_any[lane]    = |(vpu_bit_rx[lane*SLOTS+:SLOTS] & emem_slot_valid_rx[lane*SLOTS+:SLOTS]);
    end
  end

  assign mode_rx     = sch_ctl_rx[MODE_LSB+:3];
  assign parity_rx   = (sch_ctl_rx[FIRST_BIT] ? '0 : parity_acc) ^ seg_parity;
  assign any_rx      = (sch_ctl_rx[FIRST_BIT] ? '0 : any_acc) | seg_any;
  assign row_end     = sch_valid_rx && sch_ctl_rx[LAST_BIT];
  assign iter_bit_rx = iter_bit ^ sch_ctl_rx[ITER_START_BIT];
  assign first_dec   = pass_new && sch_valid_dec;

  always_comb begin
    unsat_sum   = unsat_count;
    fold_toggle = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      unsat_sum += int'(unsat_end[lane]);
      if (fold_end[lane]) fold_toggle[check_end[lane]] = !fold_toggle[check_end[lane]];
    end
    if (unsat_sum > CHECKS) unsat_sum = CHECKS;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pc       <= '0;
      row_hz       <= '0;
      row_rx       <= '0;
      syn_pc       <= '0;
      syn_hz       <= '0;
      syn_rx       <= '0;
      check_pc     <= '0;
      check_hz     <= '0;
      check_rx     <= '0;
      check_end    <= '0;
      parity_acc   <= '0;
      any_acc      <= '0;
      flag_end     <= '0;
      flag_check   <= 1'b0;
      far_open     <= 1'b0;
      unsat_end    <= '0;
      fold_end     <= '0;
      count_end    <= 1'b0;
      out_end      <= 1'b0;
      iter_end     <= 1'b0;
      iter_bit     <= 1'b0;
      iter_bit_end <= 1'b0;
      pass_new     <= 1'b0;
      unsat_count  <= 0;
      any_unsat    <= 1'b0;
      fold         <= '0;
      iter_named   <= 1'b0;
      iter_last    <= 1'b0;
      iter_failed  <= 1'b0;
    end else begin
      if (!sch_stall) begin
        row_pc   <= sch_valid_dec ? row_dec : '0;
        syn_pc   <= sch_valid_dec ? syn_dec : '0;
        check_pc <= check_dec;
        row_hz   <= row_pc;
        syn_hz   <= syn_pc;
        check_hz <= check_pc;
        row_rx   <= row_hz;
        syn_rx   <= syn_hz;
        check_rx <= check_hz;
      end
      if (sch_valid_rx) begin
        parity_acc <= parity_rx;
        any_acc    <= any_rx;
      end
      if (sch_pass_start) iter_bit <= 1'b0;
      else if (sch_valid_rx && mode_rx == MODE_ITER) iter_bit <= iter_bit_rx;

      unsat_end    <= row_rx & (parity_rx ^ syn_rx);
      fold_end     <= row_rx & parity_rx;
      check_end    <= check_rx;
      iter_bit_end <= iter_bit_rx;
      count_end    <= row_end && count_mode(mode_rx);
      flag_check   <= row_end && flag_mode(mode_rx);
      flag_end     <= row_rx & (mode_rx == MODE_MARK_FAR ? any_rx : parity_rx ^ syn_rx);
      out_end      <= row_end && mode_rx == MODE_OUTPUT;
      iter_end     <= row_end && mode_rx == MODE_ITER;

      if (sch_pass_start) pass_new <= 1'b1;
      else if (sch_valid_dec) pass_new <= 1'b0;

      if (sch_pass_start) far_open <= 1'b0;
      else if (first_dec) far_open <= sch_mode_dec == MODE_MARK_FAR;

      if (first_dec && count_mode(sch_mode_dec)) begin
        unsat_count <= 0;
        any_unsat   <= 1'b0;
      end else if (count_end) begin
        unsat_count <= unsat_sum;
        any_unsat   <= any_unsat || unsat_end != '0;
      end

      if (first_dec && sch_mode_dec == MODE_OUTPUT) fold <= '0;
      else if (out_end) fold <= fold ^ fold_toggle;

      if (sch_pass_start) begin
        iter_named  <= 1'b0;
        iter_failed <= 1'b0;
      end else if (iter_end) begin
        iter_named  <= 1'b1;
        iter_last   <= iter_bit_end;
        iter_failed <= (iter_named && iter_last == iter_bit_end && iter_failed) || unsat_end != '0;
      end
    end
  end

  a_unsat_exact :
  assert property (@(posedge clk) disable iff (!rst_n) int'(chk_unsat) == unsat_count)
  else $error("unsatisfied count %0d, reference rows %0d", chk_unsat, unsat_count);

  a_match_zero :
  assert property (@(posedge clk) disable iff (!rst_n) chk_unsat == '0 |-> !any_unsat)
  else $error("count of zero with an unsatisfied reference row");

  a_fold_exact :
  assert property (@(posedge clk) disable iff (!rst_n) chk_fold == fold)
  else $error("fold differs from the reference row parities");

  a_iter_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_iter_id == (iter_named ? {1'b1, iter_last} : 2'b00) &&
      chk_iter_fail == (iter_named && iter_failed))
  else
    $error(
        "iteration result %0d/%0b, reference %0b/%0b",
        chk_iter_id,
        chk_iter_fail,
        iter_named,
        iter_failed
    );

  a_stop_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_iter_id[1] && !chk_iter_fail |-> iter_named && !iter_failed)
  else $error("iteration named without failure, but a reference row failed");

  // --------------------------------------------------------------------------
  // Row flag of the post-processor passes
  // --------------------------------------------------------------------------
  // One cycle after RX of a group's last segment the flag is r_c of each
  // lane's row, or in MARK_FAR the OR of the bits over its valid slots.
  // Lanes without a row give 0.
  a_row_flag_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(chk_row_flag))
  else $error("unknown row flag");

  a_row_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n) flag_check |-> chk_row_flag == flag_end)
  else $error("row flag %h, reference %h", chk_row_flag, flag_end);

  // A MARK_FAR pass neither clears nor counts the unsatisfied rows
  a_far_keeps_unsat :
  assert property (@(posedge clk) disable iff (!rst_n) far_open |-> $stable(chk_unsat))
  else $error("unsatisfied count moved in a MARK_FAR pass");

  a_syn_bit :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_rx |-> chk_syn_bit_rx == syn_rx)
  else $error("syndrome bit at RX differs from that of the row's check");

endmodule
