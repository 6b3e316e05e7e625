// ============================================================================
// lbp_leg_ctrl_checker.sv : bound assertions for the leg controller
// ============================================================================

module lbp_leg_ctrl_checker #(
    parameter int OP_W       = 3,
    parameter int STEP_W     = 4,
    parameter int SWEEP_LAT  = 4,
    parameter int LAST_STEP  = 15,
    parameter int LAST_ENTRY = 15,
    parameter int LEG_W      = 5,
    parameter int CAP_W      = 8,
    parameter int MAX_LEGS   = 16,
    parameter int UNSAT_W    = 11,
    parameter int GAMMA_W    = 8,
    parameter int LANES      = 64,
    parameter int IDLE_LIMIT = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      host_job_start,
    input logic                      host_swap_req,
    input logic                      host_cfg_flooding,
    input logic [         LEG_W-1:0] host_cfg_legs,
    input logic [         LEG_W-1:0] host_cfg_sol_target,
    input logic [MAX_LEGS*CAP_W-1:0] host_cfg_caps,
    input logic [       GAMMA_W-1:0] host_cfg_gamma_min,
    input logic [       GAMMA_W-1:0] host_cfg_gamma_max,
    input logic                      ing_win_ready,
    input logic                      ing_win_error,
    input logic                      leg_win_take,
    input logic                      leg_take_ready,
    input logic                      leg_take_error,
    input logic                      leg_ctx_busy,
    input logic                      leg_pass_req,
    input logic [               2:0] leg_pass_mode,
    input logic [         CAP_W-1:0] leg_pass_cap,
    input logic                      sch_busy,
    input logic                      sch_pass_done,
    input logic                      sch_pass_abort,
    input logic                      sch_run_converged,
    input logic [       UNSAT_W-1:0] chk_unsat,
    input logic                      leg_sweep_valid_sw0,
    input logic [          OP_W-1:0] leg_sweep_op_sw0,
    input logic [        STEP_W-1:0] leg_sweep_step_sw0,
    input logic                      leg_sweep_mix_sw0,
    input logic                      leg_sweep_last_sw0,
    input logic [ LANES*GAMMA_W-1:0] leg_gamma_sw1,
    input logic                      leg_capture_arm,
    input logic                      leg_win_start,
    input logic                      leg_sel_req,
    input logic [       UNSAT_W-1:0] leg_sel_unsat,
    input logic                      sel_done,
    input logic [         LEG_W-1:0] sel_found,
    input logic                      cmt_dump_busy,
    input logic                      cmt_job_done,
    input logic                      leg_win_done,
    input logic                      leg_win_error,
    input logic [         LEG_W-1:0] leg_win_legs,
    input logic                      host_cfg_osd_enable,
    input logic                      leg_pass_first_iter,
    input logic                      leg_osd_start,
    input logic [               2:0] leg_win_osd,
    input logic                      osd_active,
    input logic                      osd_done,
    input logic                      osd_abort,
    input logic [               2:0] osd_code
);

  // Sweep operations, as in the shared definitions
  localparam logic [OP_W-1:0] OP_NONE = 3'd0;
  localparam logic [OP_W-1:0] OP_INIT = 3'd1;
  localparam logic [OP_W-1:0] OP_UPDATE = 3'd2;
  localparam logic [OP_W-1:0] OP_CAPTURE = 3'd3;
  localparam logic [OP_W-1:0] OP_LEG_END = 3'd4;
  localparam logic [OP_W-1:0] OP_KEY = 3'd5;
  localparam logic [OP_W-1:0] OP_APPLY = 3'd6;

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

  // The ingest unit forms the take from the two state flags, so no other
  // state may take a window
  a_take_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_win_take == (!host_swap_req && ing_win_ready &&
      (leg_take_ready || (leg_take_error && ing_win_error))))
  else $error("take %0b against ready %0b and error %0b", leg_win_take, leg_take_ready,
              leg_take_error);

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
  // The sweeps of the post-processor are checked by its own checker, so
  // these properties cover the sweeps of the legs
  a_sweep_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && !osd_active |->
      leg_sweep_op_sw0 inside {OP_INIT, OP_UPDATE, OP_CAPTURE, OP_LEG_END})
  else $error("sweep step with operation %0d", leg_sweep_op_sw0);

  a_sweep_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) leg_sweep_valid_sw0 && !osd_active && !$past(
      leg_sweep_valid_sw0
  ) |-> leg_sweep_step_sw0 == '0)
  else $error("sweep does not start at step 0");

  a_sweep_next_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && !leg_sweep_last_sw0 && !osd_active |=>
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
      leg_sweep_last_sw0 && !osd_active |-> leg_sweep_valid_sw0 && int'(leg_sweep_step_sw0) ==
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
      eval_running <= leg_pass_mode == 3'd1;
    end
  end

  a_sweep_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && leg_sweep_op_sw0 != OP_LEG_END && !osd_active |->
      !sch_busy && !leg_pass_req)
  else $error("sweep step while a pass runs");

  a_leg_end_beside_eval :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && leg_sweep_op_sw0 == OP_LEG_END |->
      (!sch_busy || eval_running) && (!leg_pass_req || leg_pass_mode == 3'd1))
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

  // A sweep starts only after the previous one has drained and with the
  // scheduler idle. For the init sweep this checks the wait of the
  // preparation state.
  int since_last_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_last_step <= SWEEP_LAT + 2;
    end else if (leg_sweep_valid_sw0) begin
      since_last_step <= 1;
    end else if (since_last_step < SWEEP_LAT + 2) begin
      since_last_step <= since_last_step + 1;
    end
  end

  a_sweep_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 && leg_sweep_step_sw0 == '0 && !osd_active |->
      since_last_step >= SWEEP_LAT + 2 && !$past(
      sch_busy
  ))
  else $error("sweep started %0d cycles after a step or beside a pass", since_last_step);

  a_pass_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_pass_req && leg_pass_mode != 3'd1 && !osd_active |-> !leg_sweep_valid_sw0 && since_step > SWEEP_LAT)
  else $error("pass requested %0d cycles after a sweep step", since_step);

  a_eval_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_pass_req && leg_pass_mode == 3'd1 && !osd_active |-> since_other_step > SWEEP_LAT &&
      !(leg_sweep_valid_sw0 && leg_sweep_op_sw0 != OP_LEG_END))
  else $error("evaluation requested %0d cycles after a sweep step", since_other_step);

  a_pass_idle :
  assert property (@(posedge clk) disable iff (!rst_n) leg_pass_req |-> !sch_busy)
  else $error("pass requested while the scheduler is busy");

  a_pass_cap :
  assert property (@(posedge clk) disable iff (!rst_n) leg_pass_req |-> leg_pass_cap != '0)
  else $error("pass requested with a cap of 0");

  // The posterior unit takes the snapshots in layered order only
  logic capture_snap;

  assign capture_snap = leg_capture_arm && !host_cfg_flooding;

  a_capture_arm :
  assert property (@(posedge clk) disable iff (!rst_n) leg_capture_arm |->
      leg_sweep_valid_sw0 && leg_sweep_op_sw0 == OP_CAPTURE)
  else $error("snapshot capture outside a capture sweep");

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
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sel_req |-> leg_end_seen && !sch_busy)
  else $error("selection request without a finished leg-end sweep and evaluation");

  // --------------------------------------------------------------------------
  // Settings from the host
  // --------------------------------------------------------------------------
  // The host holds LEGS and SOL_TARGET to 1 .. 16 and every cap to at least
  // 1, and copies the settings at the job start. The leg controller has no
  // clamps of its own, so it relies on both.
  logic job_active;
  logic caps_set;
  logic [2*LEG_W+MAX_LEGS*CAP_W+2*GAMMA_W:0] settings;
  logic [2*LEG_W+MAX_LEGS*CAP_W+2*GAMMA_W:0] settings_past;

  assign settings = {
    host_cfg_legs,
    host_cfg_sol_target,
    host_cfg_caps,
    host_cfg_gamma_min,
    host_cfg_gamma_max,
    host_cfg_flooding
  };

  always_ff @(posedge clk) begin
    settings_past <= settings;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
    end else if (host_job_start) begin
      job_active <= 1'b1;
    end else if (cmt_job_done) begin
      job_active <= 1'b0;
    end
  end

  always_comb begin
    caps_set = 1'b1;
    for (int leg = 0; leg < MAX_LEGS; leg++) begin
      if (host_cfg_caps[leg*CAP_W+:CAP_W] == '0) caps_set = 1'b0;
    end
  end

  a_settings_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start || job_active |->
      int'(host_cfg_legs) inside {[1 : MAX_LEGS]} &&
      int'(host_cfg_sol_target) inside {[1 : MAX_LEGS]} && caps_set)
  else $error("settings out of range: legs %0d, target %0d", host_cfg_legs, host_cfg_sol_target);

  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_active && !host_job_start |-> settings == settings_past)
  else $error("settings changed during a job");

  // --------------------------------------------------------------------------
  // Legs, iterations and the solution target
  // --------------------------------------------------------------------------
  // Per window: selections requested. Per leg: ITER passes requested, the
  // convergence that its last ITER pass reported, and the unsatisfied count
  // of its evaluation pass.
  logic [  LEG_W-1:0] legs_selected;
  logic [    CAP_W:0] leg_runs;
  logic [    CAP_W:0] leg_sweeps;
  logic               leg_converged;
  logic               leg_evaluated;
  logic [UNSAT_W-1:0] eval_unsat;
  logic               iter_pending;
  logic               eval_pending;
  logic               sel_pending;
  logic [  CAP_W-1:0] leg_cap;

  logic               sweep_start;

  assign leg_cap     = host_cfg_caps[legs_selected[LEG_W-2:0]*CAP_W+:CAP_W];
  assign sweep_start = leg_sweep_valid_sw0 && leg_sweep_step_sw0 == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      legs_selected <= '0;
      leg_runs      <= '0;
      leg_sweeps    <= '0;
      leg_converged <= 1'b0;
      leg_evaluated <= 1'b0;
      eval_unsat    <= '0;
      iter_pending  <= 1'b0;
      eval_pending  <= 1'b0;
      sel_pending   <= 1'b0;
    end else begin
      if (leg_pass_req) begin
        iter_pending <= leg_pass_mode == 3'd0;
        eval_pending <= leg_pass_mode == 3'd1;
      end else if (sch_pass_done) begin
        iter_pending <= 1'b0;
        eval_pending <= 1'b0;
      end

      if (leg_sel_req) begin
        sel_pending <= 1'b1;
      end else if (sel_done) begin
        sel_pending <= 1'b0;
      end

      if (eval_pending && sch_pass_done) begin
        eval_unsat <= chk_unsat;
      end

      if (leg_win_take || leg_sel_req) begin
        legs_selected <= leg_win_take ? '0 : legs_selected + 1'b1;
        leg_runs      <= '0;
        leg_sweeps    <= '0;
        leg_converged <= 1'b0;
        leg_evaluated <= 1'b0;
      end else begin
        if (sweep_start) begin
          leg_sweeps <= leg_sweeps + 1'b1;
        end
        if (leg_pass_req && leg_pass_mode == 3'd0) begin
          leg_runs <= leg_runs + 1'b1;
        end
        if (leg_pass_req && leg_pass_mode == 3'd1) begin
          leg_evaluated <= 1'b1;
        end
        if (iter_pending && sch_pass_done) begin
          leg_converged <= host_cfg_flooding ? chk_unsat == '0 : sch_run_converged;
        end
      end
    end
  end

  a_legs_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sel_req |-> legs_selected < host_cfg_legs)
  else $error("leg %0d selected with LEGS %0d", legs_selected, host_cfg_legs);

  a_legs_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_win_done && !leg_win_error |-> leg_win_legs == legs_selected)
  else $error("report of %0d legs after %0d selections", leg_win_legs, legs_selected);

  // A flooding pass is one iteration, and a layered run gets the cap
  a_run_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_pass_req && leg_pass_mode == 3'd0 && !osd_active |->
      legs_selected < host_cfg_legs && leg_pass_cap == leg_cap &&
      (host_cfg_flooding ? leg_runs < {1'b0, leg_cap} : leg_runs == '0))
  else $error("ITER pass %0d of leg %0d with cap %0d", leg_runs, legs_selected, leg_cap);

  // Every UPDATE follows an ITER pass, then one CAPTURE and one LEG_END
  a_sweeps_per_leg :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_start && window_open && !osd_active |-> leg_sweeps < leg_runs + 2'd2)
  else $error("sweep %0d of a leg with %0d ITER passes", leg_sweeps, leg_runs);

  a_stop_at_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_pending && sel_done && sel_found >= host_cfg_sol_target |=>
      leg_win_done && !leg_win_error)
  else $error("legs go on after %0d solutions", sel_found);

  a_continue_below_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_pending && sel_done && sel_found < host_cfg_sol_target &&
      legs_selected < host_cfg_legs |=> !leg_win_done)
  else $error("legs stop after %0d solutions and %0d legs", sel_found, legs_selected);

  // The evaluation pass walks the addresses that the leg's run walked
  // without a conflict, and the interlock is off for it
  a_eval_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_pending && sch_pass_done && !osd_active |-> !sch_pass_abort)
  else $error("evaluation pass aborted");

  // A leg without an evaluation pass is converged: its last ITER pass
  // reported sch_run_converged (layered) or a zero count (flooding)
  a_converged_legs :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_sel_req |->
      (leg_evaluated ? leg_sel_unsat == eval_unsat : leg_converged && leg_sel_unsat == '0))
  else $error("selection request with unsatisfied count %0d", leg_sel_unsat);

  a_eval_not_converged :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_pass_req && leg_pass_mode == 3'd1 && !osd_active |-> !leg_converged)
  else $error("evaluation pass after a converged run");

  a_snap_converged :
  assert property (@(posedge clk) disable iff (!rst_n) capture_snap |-> leg_converged)
  else $error("snapshot capture after a run that did not converge");

  c_eval_done :
  cover property (@(posedge clk) disable iff (!rst_n) eval_pending && sch_pass_done);
  c_converged_leg :
  cover property (@(posedge clk) disable iff (!rst_n) leg_sel_req && !leg_evaluated);
  c_stop_before_last_leg :
  cover property (@(posedge clk) disable iff (!rst_n)
      sel_pending && sel_done && sel_found >= host_cfg_sol_target &&
      legs_selected < host_cfg_legs);

  // --------------------------------------------------------------------------
  // Memory strengths
  // --------------------------------------------------------------------------
  // A mixing leg-end step draws, and the strengths follow a cycle later
  logic                      gamma_in_range;
  logic signed [GAMMA_W-1:0] gamma_lane;
  logic signed [GAMMA_W-1:0] gamma_min;
  logic signed [GAMMA_W-1:0] gamma_max;

  assign gamma_min = host_cfg_gamma_min;
  assign gamma_max = host_cfg_gamma_max;

  always_comb begin
    gamma_in_range = 1'b1;
    gamma_lane     = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      gamma_lane = leg_gamma_sw1[lane*GAMMA_W+:GAMMA_W];
      if (gamma_max < gamma_min) begin
        if (gamma_lane != gamma_min) gamma_in_range = 1'b0;
      end else if (gamma_lane < gamma_min || gamma_lane > gamma_max) begin
        gamma_in_range = 1'b0;
      end
    end
  end

  a_gamma_range :
  assert property (@(posedge clk) disable iff (!rst_n) leg_sweep_mix_sw0 |=> gamma_in_range)
  else $error("memory strength outside %0d .. %0d", gamma_min, gamma_max);

  c_gamma_draw :
  cover property (@(posedge clk) disable iff (!rst_n) leg_sweep_mix_sw0 && gamma_min < gamma_max);

  // --------------------------------------------------------------------------
  // Progress within a window
  // --------------------------------------------------------------------------
  // Every few cycles the controller requests a pass, steps a sweep, requests
  // a selection or reports, unless a pass, a selection, the dump or the
  // post-processor holds it
  int idle_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= 0;
    end else if (!window_open || leg_pass_req || leg_sweep_valid_sw0 || leg_sel_req ||
                 leg_win_done || sch_busy || sel_pending || cmt_dump_busy || osd_active) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
  end

  a_window_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle_cycles <= IDLE_LIMIT)
  else $error("window idle for %0d cycles", idle_cycles);

  // --------------------------------------------------------------------------
  // Hand-over to the post-processor
  // --------------------------------------------------------------------------
  // The window goes to lbp_osd exactly when the selection of its last leg
  // leaves no satisfying leg and the post-processor is enabled
  logic last_sel_no_solution;
  logic handed_over;

  assign last_sel_no_solution = sel_pending && sel_done && !osd_active && sel_found == '0 &&
      legs_selected == host_cfg_legs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_over <= 1'b0;
    end else if (host_job_start || leg_win_take || leg_win_done) begin
      handed_over <= 1'b0;
    end else if (leg_osd_start) begin
      handed_over <= 1'b1;
    end
  end

  a_osd_start_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_osd_start |-> $past(last_sel_no_solution && host_cfg_osd_enable))
  else $error("hand-over without a last selection that found no solution");

  a_osd_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_sel_no_solution && host_cfg_osd_enable && !host_job_start |=> leg_osd_start)
  else $error("window with no solution not handed over");

  a_osd_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) leg_osd_start |=> !leg_osd_start)
  else $error("leg_osd_start longer than one cycle");

  a_osd_enter :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(osd_active) |-> leg_osd_start)
  else $error("ST_OSD entered without leg_osd_start");

  a_osd_state :
  assert property (@(posedge clk) disable iff (!rst_n) leg_osd_start |-> osd_active)
  else $error("leg_osd_start outside ST_OSD");

  a_osd_ctx_busy :
  assert property (@(posedge clk) disable iff (!rst_n) osd_active |-> leg_ctx_busy)
  else $error("leg_ctx_busy low while the post-processor holds the window");

  // In ST_OSD the engine takes the requests of lbp_osd, and the users OR
  // in the leg controller's own, which must then be quiet
  a_osd_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_active |-> !leg_pass_req && !leg_pass_first_iter && !leg_sweep_valid_sw0 &&
      leg_sweep_op_sw0 == OP_NONE && !leg_sweep_mix_sw0 && !leg_sweep_last_sw0 && !leg_sel_req)
  else $error("leg controller request while lbp_osd holds the window");

  // The hand-back alone ends ST_OSD, and the report follows it in the next
  // cycle, with the outcome or as an error record
  a_osd_report_hand_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_active && !osd_done && !osd_abort && !host_job_start |=> !leg_win_done && osd_active)
  else $error("window left ST_OSD without a hand-back");

  a_osd_report_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_active && osd_done && !osd_abort |=>
      leg_win_done && !leg_win_error && leg_win_osd == $past(osd_code))
  else $error("hand-back not reported with its outcome");

  a_osd_report_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_active && osd_abort |=> leg_win_done && leg_win_error && leg_win_osd == '0)
  else $error("abort of the post-processor not reported as an error");

  a_osd_code_not_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_win_done && (!handed_over || leg_win_error) |-> leg_win_osd == '0)
  else $error("outcome %0d on a window that was not handed over", leg_win_osd);

  c_osd_hand_over :
  cover property (@(posedge clk) disable iff (!rst_n) leg_osd_start);
  c_osd_report :
  cover property (@(posedge clk) disable iff (!rst_n) leg_win_done && handed_over && !leg_win_error);

endmodule
