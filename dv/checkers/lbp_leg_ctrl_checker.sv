// ============================================================================
// lbp_leg_ctrl_checker.sv : bound assertions for the leg controller
// ============================================================================

module lbp_leg_ctrl_checker #(
    parameter int OP_W       = 3,
    parameter int STEP_W     = 4,
    parameter int SWEEP_LAT  = 4,
    parameter int LAST_STEP  = 15,
    parameter int LAST_ENTRY = 15
) (
    input logic              clk,
    input logic              rst_n,
    input logic              host_job_start,
    input logic              host_swap_req,
    input logic              host_cfg_flooding,
    input logic              ing_win_ready,
    input logic              leg_win_take,
    input logic              leg_ctx_busy,
    input logic              leg_pass_req,
    input logic [       1:0] leg_pass_mode,
    input logic [       7:0] leg_pass_cap,
    input logic              sch_busy,
    input logic              leg_sweep_valid_sw0,
    input logic [  OP_W-1:0] leg_sweep_op_sw0,
    input logic [STEP_W-1:0] leg_sweep_step_sw0,
    input logic              leg_sweep_mix_sw0,
    input logic              leg_sweep_last_sw0,
    input logic              leg_capture_snap,
    input logic              leg_win_start,
    input logic              leg_sel_req,
    input logic              cmt_dump_busy,
    input logic              leg_win_done
);

  // Sweep operations, as in the shared definitions
  localparam logic [OP_W-1:0] OP_INIT = 3'd1;
  localparam logic [OP_W-1:0] OP_UPDATE = 3'd2;
  localparam logic [OP_W-1:0] OP_CAPTURE = 3'd3;
  localparam logic [OP_W-1:0] OP_LEG_END = 3'd4;

  // Windows seen, read by testbenches to confirm the checker is bound
  int unsigned windows_checked;

  // --------------------------------------------------------------------------
  // Window take and report
  // --------------------------------------------------------------------------
  logic window_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open     <= 1'b0;
      windows_checked <= 0;
    end else if (host_job_start) begin
      window_open <= 1'b0;
    end else if (leg_win_done) begin
      window_open     <= 1'b0;
      windows_checked <= windows_checked + 1;
    end else if (leg_win_take) begin
      window_open <= 1'b1;
    end
  end

  a_take_no_swap :
  assert property (@(posedge clk) disable iff (!rst_n) leg_win_take |-> !host_swap_req)
  else $error("window taken while a swap is requested");

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_win_take |-> ing_win_ready && !window_open)
  else $error("window taken while not ready or while one is open");

  a_start_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) leg_win_start |-> $past(leg_win_take))
  else $error("leg_win_start without a take");

  a_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) leg_win_done |-> window_open || $past(
      leg_win_take
  ))
  else $error("window report without a window");

  // --------------------------------------------------------------------------
  // Sweeps
  // --------------------------------------------------------------------------
  a_sweep_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 |-> leg_sweep_op_sw0 inside {OP_INIT, OP_UPDATE, OP_CAPTURE, OP_LEG_END})
  else $error("sweep step with operation %0d", leg_sweep_op_sw0);

  a_sweep_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) leg_sweep_valid_sw0 && !$past(
      leg_sweep_valid_sw0
  ) |-> leg_sweep_step_sw0 == '0)
  else $error("sweep does not start at step 0");

  a_sweep_next_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && !leg_sweep_last_sw0 |=>
      leg_sweep_valid_sw0 && leg_sweep_step_sw0 == $past(
      leg_sweep_step_sw0
  ) + 1'b1 && leg_sweep_op_sw0 == $past(
      leg_sweep_op_sw0
  ) && leg_sweep_mix_sw0 == $past(
      leg_sweep_mix_sw0
  ))
  else $error("sweep step sequence broken");

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_last_sw0 |-> leg_sweep_valid_sw0 && int'(leg_sweep_step_sw0) ==
      (leg_sweep_op_sw0 == OP_UPDATE ? LAST_ENTRY : leg_sweep_op_sw0 == OP_CAPTURE ? 0 : LAST_STEP))
  else $error("sweep of operation %0d ends at step %0d", leg_sweep_op_sw0, leg_sweep_step_sw0);

  a_mix_leg_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_mix_sw0 |-> leg_sweep_valid_sw0 && leg_sweep_op_sw0 == OP_LEG_END)
  else $error("mix outside a leg-end sweep");

  // Only the leg-end sweep runs beside a pass, and only beside the
  // evaluation pass, which reads nothing the sweep writes
  logic eval_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_running <= 1'b0;
    end else if (leg_pass_req) begin
      eval_running <= leg_pass_mode == 2'd1;
    end
  end

  a_sweep_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && leg_sweep_op_sw0 != OP_LEG_END |-> !sch_busy && !leg_pass_req)
  else $error("sweep step while a pass runs");

  a_leg_end_beside_eval :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && leg_sweep_op_sw0 == OP_LEG_END |->
      (!sch_busy || eval_running) && (!leg_pass_req || leg_pass_mode == 2'd1))
  else $error("leg-end sweep beside a pass other than the evaluation");

  a_capture_no_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && leg_sweep_op_sw0 == OP_CAPTURE |-> !$past(
      cmt_dump_busy
  ))
  else $error("capture while the dump reads the arrays");

  a_reads_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 || leg_pass_req |-> leg_ctx_busy)
  else $error("context read without leg_ctx_busy");

  // A pass reads the posteriors from HZ, three cycles after its request.
  // Every step of an earlier sweep, the leg-end writes of P among them, has
  // landed SWEEP_LAT cycles after its SW0, and no pass request comes before.
  // The evaluation pass reads only the candidate bits, so it waits for
  // every sweep but a leg-end sweep started with it.
  int since_step;
  int since_other_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_step       <= SWEEP_LAT + 1;
      since_other_step <= SWEEP_LAT + 1;
    end else begin
      if (leg_sweep_valid_sw0) begin
        since_step <= 1;
      end else if (since_step <= SWEEP_LAT) begin
        since_step <= since_step + 1;
      end
      if (leg_sweep_valid_sw0 && leg_sweep_op_sw0 != OP_LEG_END) begin
        since_other_step <= 1;
      end else if (since_other_step <= SWEEP_LAT) begin
        since_other_step <= since_other_step + 1;
      end
    end
  end

  a_pass_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_pass_req && leg_pass_mode != 2'd1 |-> !leg_sweep_valid_sw0 && since_step > SWEEP_LAT)
  else $error("pass requested %0d cycles after a sweep step", since_step);

  a_eval_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_pass_req && leg_pass_mode == 2'd1 |-> since_other_step > SWEEP_LAT &&
      !(leg_sweep_valid_sw0 && leg_sweep_op_sw0 != OP_LEG_END))
  else $error("evaluation requested %0d cycles after a sweep step", since_other_step);

  a_pass_idle :
  assert property (@(posedge clk) disable iff (!rst_n) leg_pass_req |-> !sch_busy)
  else $error("pass requested while the scheduler is busy");

  a_pass_cap :
  assert property (@(posedge clk) disable iff (!rst_n) leg_pass_req |-> leg_pass_cap != '0)
  else $error("pass requested with a cap of 0");

  a_capture_snap :
  assert property (@(posedge clk) disable iff (!rst_n) leg_capture_snap |->
      leg_sweep_valid_sw0 && leg_sweep_op_sw0 == OP_CAPTURE && !host_cfg_flooding)
  else $error("snapshot capture outside a layered capture sweep");

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  // A selection follows the last step of a leg-end sweep, with no pass
  // running, and before any other sweep
  logic leg_end_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leg_end_seen <= 1'b0;
    end else if (leg_sel_req || (leg_sweep_valid_sw0 && leg_sweep_op_sw0 != OP_LEG_END)) begin
      leg_end_seen <= 1'b0;
    end else if (leg_sweep_last_sw0 && leg_sweep_op_sw0 == OP_LEG_END) begin
      leg_end_seen <= 1'b1;
    end
  end

  a_sel_after_leg_end :
  assert property (@(posedge clk) disable iff (!rst_n) leg_sel_req |-> leg_end_seen && !sch_busy)
  else $error("selection request without a finished leg-end sweep and evaluation");

endmodule
