// ============================================================================
// lbp_leg_ctrl_formal.sv : formal harness for lbp_leg_ctrl
// ============================================================================

module lbp_leg_ctrl_formal (
    clk,
    rst_n,
    host_job_start,
    host_job_seed,
    host_cfg_flooding,
    host_cfg_legs,
    host_cfg_sol_target,
    host_cfg_gamma_min,
    host_cfg_gamma_max,
    host_cfg_caps,
    host_swap_req,
    ing_win_ready,
    ing_win_index,
    ing_win_last,
    ing_win_error,
    sch_pass_done,
    sch_pass_abort,
    sch_abort_code,
    sch_run_iters,
    sch_run_converged,
    chk_unsat,
    sel_done,
    sel_found,
    cmt_win_release,
    cmt_dump_busy,
    cmt_job_done,
    osd_enable,
    osd_done,
    osd_abort,
    osd_code,
    osd_pass_req,
    osd_pass_mode,
    osd_sweep_valid_sw0,
    osd_sweep_op_sw0,
    osd_sweep_step_sw0,
    osd_sweep_last_sw0,
    osd_sel_req,
    osd_sel_unsat
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int LEG_W = LBP_LEG_W;
  localparam int CAP_W = LBP_CAP_W;
  localparam int UNSAT_W = LBP_UNSAT_W;
  localparam int CODE_W = LBP_ERR_CODE_W;
  localparam int GAMMA_W = LBP_GAMMA_W;
  localparam int CAPS_W = LBP_MAX_LEGS * CAP_W;
  localparam int SETTINGS_W = 2 * LEG_W + CAPS_W + 2 * GAMMA_W + 1;
  localparam int IDLE_LIMIT = 7;

  input logic clk;
  input logic rst_n;
  input logic host_job_start;
  input logic [31:0] host_job_seed;
  input logic host_cfg_flooding;
  input logic [LEG_W-1:0] host_cfg_legs;
  input logic [LEG_W-1:0] host_cfg_sol_target;
  input logic [GAMMA_W-1:0] host_cfg_gamma_min;
  input logic [GAMMA_W-1:0] host_cfg_gamma_max;
  input logic [CAPS_W-1:0] host_cfg_caps;
  input logic host_swap_req;
  input logic ing_win_ready;
  input logic [15:0] ing_win_index;
  input logic ing_win_last;
  input logic ing_win_error;
  input logic sch_pass_done;
  input logic sch_pass_abort;
  input logic [CODE_W-1:0] sch_abort_code;
  input logic [CAP_W-1:0] sch_run_iters;
  input logic sch_run_converged;
  input logic [UNSAT_W-1:0] chk_unsat;
  input logic sel_done;
  input logic [LEG_W-1:0] sel_found;
  input logic cmt_win_release;
  input logic cmt_dump_busy;
  input logic cmt_job_done;
  input logic osd_enable;
  input logic osd_done;
  input logic osd_abort;
  input logic [LBP_OSD_CODE_W-1:0] osd_code;
  input logic osd_pass_req;
  input logic [LBP_CTL_MODE_W-1:0] osd_pass_mode;
  input logic osd_sweep_valid_sw0;
  input logic [LBP_SWEEP_OP_W-1:0] osd_sweep_op_sw0;
  input logic [LBP_SWEEP_W-1:0] osd_sweep_step_sw0;
  input logic osd_sweep_last_sw0;
  input logic osd_sel_req;
  input logic [UNSAT_W-1:0] osd_sel_unsat;

  logic                                  sch_busy;
  logic                                  leg_take_ready;
  logic                                  leg_take_error;
  logic                                  leg_ctx_busy;
  logic                                  leg_pass_req;
  logic [              LBP_CTL_MODE_W-1:0] leg_pass_mode;
  logic                                  leg_pass_first_iter;
  logic [                     CAP_W-1:0] leg_pass_cap;
  logic                                  leg_sweep_valid_sw0;
  logic [            LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  logic [               LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  logic                                  leg_sweep_mix_sw0;
  logic                                  leg_sweep_last_sw0;
  logic [LBP_SWEEP_VARS*LBP_GAMMA_W-1:0] leg_gamma_sw1;
  logic                                  leg_capture_arm;
  logic                                  leg_win_start;
  logic                                  leg_sel_req;
  logic [                   UNSAT_W-1:0] leg_sel_unsat;
  logic                                  leg_win_done;
  logic [                          15:0] leg_win_index;
  logic                                  leg_win_last;
  logic                                  leg_win_error;
  logic [                    CODE_W-1:0] leg_win_err_code;
  logic [                     LEG_W-1:0] leg_win_legs;
  logic [            LBP_ITER_CNT_W-1:0] leg_win_iters;
  logic [            LBP_OSD_CODE_W-1:0] leg_win_osd;
  logic                                  leg_osd_start;
  logic                                  leg_osd_active;

  // Outside the OSD task the post-processor is disabled and its nets are
  // idle, so those proofs are of the legs alone, and p_osd_off shows that
  // the controller then never hands a window over. The OSD task leaves the
  // enable and every net from lbp_osd free, at any time.
  logic                      osd_enable_in;
  logic                      osd_done_in;
  logic                      osd_abort_in;
  logic [LBP_OSD_CODE_W-1:0] osd_code_in;
  logic                      osd_pass_req_in;
  logic [LBP_CTL_MODE_W-1:0] osd_pass_mode_in;
  logic                      osd_sweep_valid_in;
  logic [LBP_SWEEP_OP_W-1:0] osd_sweep_op_in;
  logic [   LBP_SWEEP_W-1:0] osd_sweep_step_in;
  logic                      osd_sweep_last_in;
  logic                      osd_sel_req_in;
  logic [       UNSAT_W-1:0] osd_sel_unsat_in;

`ifdef OSD
  assign osd_enable_in      = osd_enable;
  assign osd_done_in        = osd_done;
  assign osd_abort_in       = osd_abort;
  assign osd_code_in        = osd_code;
  assign osd_pass_req_in    = osd_pass_req;
  assign osd_pass_mode_in   = osd_pass_mode;
  assign osd_sweep_valid_in = osd_sweep_valid_sw0;
  assign osd_sweep_op_in    = osd_sweep_op_sw0;
  assign osd_sweep_step_in  = osd_sweep_step_sw0;
  assign osd_sweep_last_in  = osd_sweep_last_sw0;
  assign osd_sel_req_in     = osd_sel_req;
  assign osd_sel_unsat_in   = osd_sel_unsat;
`else
  assign osd_enable_in      = 1'b0;
  assign osd_done_in        = 1'b0;
  assign osd_abort_in       = 1'b0;
  assign osd_code_in        = LBP_OSD_NOT_RUN;
  assign osd_pass_req_in    = 1'b0;
  assign osd_pass_mode_in   = LBP_MODE_ITER;
  assign osd_sweep_valid_in = 1'b0;
  assign osd_sweep_op_in    = LBP_SWEEP_NONE;
  assign osd_sweep_step_in  = {LBP_SWEEP_W{1'b0}};
  assign osd_sweep_last_in  = 1'b0;
  assign osd_sel_req_in     = 1'b0;
  assign osd_sel_unsat_in   = {UNSAT_W{1'b0}};
`endif

  lbp_leg_ctrl dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_job_start     (host_job_start),
      .host_job_seed      (host_job_seed),
      .host_cfg_flooding  (host_cfg_flooding),
      .host_cfg_legs      (host_cfg_legs),
      .host_cfg_sol_target(host_cfg_sol_target),
      .host_cfg_gamma_min (host_cfg_gamma_min),
      .host_cfg_gamma_max (host_cfg_gamma_max),
      .host_cfg_caps      (host_cfg_caps),
      .host_cfg_osd_enable(osd_enable_in),
      .host_swap_pending  (host_swap_req),
      .host_job_running   (1'b0),
      .ctx_geom_match     (1'b1),
      .ing_win_ready      (ing_win_ready),
      .ing_win_index      (ing_win_index),
      .ing_win_last       (ing_win_last),
      .ing_win_error      (ing_win_error),
      .leg_take_ready     (leg_take_ready),
      .leg_take_error     (leg_take_error),
      .leg_ctx_busy       (leg_ctx_busy),
      .leg_pass_req       (leg_pass_req),
      .leg_pass_mode      (leg_pass_mode),
      .leg_pass_first_iter(leg_pass_first_iter),
      .leg_pass_cap       (leg_pass_cap),
      .sch_busy           (sch_busy),
      .sch_pass_done      (sch_pass_done),
      .sch_pass_abort     (sch_pass_abort),
      .sch_abort_code     (sch_abort_code),
      .sch_run_iters      (sch_run_iters),
      .sch_run_converged  (sch_run_converged),
      .chk_unsat          (chk_unsat),
      .leg_sweep_valid_sw0(leg_sweep_valid_sw0),
      .leg_sweep_op_sw0   (leg_sweep_op_sw0),
      .leg_sweep_step_sw0 (leg_sweep_step_sw0),
      .leg_sweep_mix_sw0  (leg_sweep_mix_sw0),
      .leg_sweep_last_sw0 (leg_sweep_last_sw0),
      .leg_gamma_sw1      (leg_gamma_sw1),
      .leg_capture_arm    (leg_capture_arm),
      .leg_win_start      (leg_win_start),
      .leg_sel_req        (leg_sel_req),
      .leg_sel_unsat      (leg_sel_unsat),
      .sel_done           (sel_done),
      .sel_found          (sel_found),
      .cmt_win_release    (cmt_win_release),
      .cmt_dump_busy      (cmt_dump_busy),
      .cmt_job_done       (cmt_job_done),
      .leg_win_done       (leg_win_done),
      .leg_win_index      (leg_win_index),
      .leg_win_last       (leg_win_last),
      .leg_win_error      (leg_win_error),
      .leg_win_err_code   (leg_win_err_code),
      .leg_win_legs       (leg_win_legs),
      .leg_win_iters      (leg_win_iters),
      .leg_win_osd        (leg_win_osd),
      .leg_osd_start      (leg_osd_start),
      .leg_osd_active     (leg_osd_active),
      .osd_done           (osd_done_in),
      .osd_abort          (osd_abort_in),
      .osd_code           (osd_code_in)
  );

  // The swap request goes in as a pending swap outside a running job. The
  // take, the snapshot capture and the requests are formed as the ingest,
  // posterior, scheduler and selector units form them, with the requests
  // of lbp_osd while it holds the window.
  logic                      leg_win_take;
  logic                      capture_snap;
  logic                      leg_req;
  logic [LBP_CTL_MODE_W-1:0] leg_mode;
  logic                      sweep_valid_sw0;
  logic [   LBP_SWEEP_W-1:0] sweep_step_sw0;
  logic                      sel_req;
  logic [       UNSAT_W-1:0] sel_unsat;

  assign leg_win_take = !host_swap_req && ing_win_ready &&
      (leg_take_ready || (leg_take_error && ing_win_error));
  assign capture_snap = leg_capture_arm && !host_cfg_flooding;
  assign leg_req = leg_pass_req || (leg_osd_active && osd_pass_req_in);
  assign leg_mode = leg_osd_active ? osd_pass_mode_in : leg_pass_mode;
  assign sweep_valid_sw0 = leg_sweep_valid_sw0 || (leg_osd_active && osd_sweep_valid_in);
  assign sweep_step_sw0 = leg_osd_active ? osd_sweep_step_in : leg_sweep_step_sw0;
  assign sel_req = leg_sel_req || (leg_osd_active && osd_sel_req_in);
  assign sel_unsat = leg_osd_active ? osd_sel_unsat_in : leg_sel_unsat;

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Host: one job at a time, settings in range and held for the job
  // ==========================================================================
  logic                  job_active = 1'b0;
  logic                  caps_set;
  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_past;

  assign settings = {
    host_cfg_legs,
    host_cfg_sol_target,
    host_cfg_caps,
    host_cfg_gamma_min,
    host_cfg_gamma_max,
    host_cfg_flooding
  };

  always @(*) begin
    caps_set = 1'b1;
    for (int leg = 0; leg < LBP_MAX_LEGS; leg++) begin
      if (host_cfg_caps[leg*CAP_W+:CAP_W] == '0) caps_set = 1'b0;
    end
  end

  always @(posedge clk) begin
    settings_past <= settings;
    if (!rst_n) begin
      job_active <= 1'b0;
    end else if (host_job_start) begin
      job_active <= 1'b1;
    end else if (cmt_job_done) begin
      job_active <= 1'b0;
    end
  end

  always @(*) begin
    if (host_job_start || job_active) begin
      assume (host_cfg_legs != '0 && host_cfg_legs <= LEG_W'(LBP_MAX_LEGS));
      assume (host_cfg_sol_target != '0 && host_cfg_sol_target <= LEG_W'(LBP_MAX_LEGS));
      assume (caps_set);
    end
    if (job_active && !host_job_start) assume (settings == settings_past);
    if (job_active) assume (!host_job_start);
  end

  // ==========================================================================
  // Scheduler: busy from the cycle after the request to its single done
  // ==========================================================================
  logic             pass_out = 1'b0;
  logic             pass_first = 1'b0;
  logic [LBP_CTL_MODE_W-1:0] pass_mode;
  logic [CAP_W-1:0] pass_cap;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_out   <= 1'b0;
      pass_first <= 1'b0;
    end else if (leg_req) begin
      pass_out   <= 1'b1;
      pass_first <= 1'b1;
      pass_mode  <= leg_mode;
      pass_cap   <= leg_pass_cap;
    end else begin
      pass_first <= 1'b0;
      if (sch_pass_done) pass_out <= 1'b0;
    end
  end

  assign sch_busy = pass_out;

  // The scheduler stops a layered run at its cap, and an evaluation pass
  // never aborts (Microarchitecture, section 4.1)
  always @(*) begin
    if (sch_pass_done) assume (pass_out && !pass_first);
    if (sch_pass_abort) assume (sch_pass_done);
    if (sch_pass_done && pass_mode == LBP_MODE_EVAL) assume (!sch_pass_abort);
    if (sch_pass_done && pass_mode == LBP_MODE_ITER && !host_cfg_flooding) begin
      assume (sch_run_iters != '0 && sch_run_iters <= pass_cap);
    end
  end

  // ==========================================================================
  // Selector and commit unit
  // ==========================================================================
  logic sel_pending = 1'b0;
  logic window_open = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_pending <= 1'b0;
    end else if (sel_req) begin
      sel_pending <= 1'b1;
    end else if (sel_done) begin
      sel_pending <= 1'b0;
    end
  end

  // The commit unit ends the job after the report of its last window
  logic last_reported = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || host_job_start) begin
      last_reported <= 1'b0;
    end else if (leg_win_done && (leg_win_last || leg_win_error)) begin
      last_reported <= 1'b1;
    end
  end

  // The commit unit releases a window after its report, at the earliest in
  // the cycle after leg_win_done
  logic release_due = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || host_job_start || cmt_win_release) begin
      release_due <= 1'b0;
    end else if (leg_win_done) begin
      release_due <= 1'b1;
    end
  end

  always @(*) begin
    if (sel_done) assume (sel_pending);
    if (cmt_job_done) assume (last_reported);
    if (cmt_win_release) assume (release_due);
  end

  // ==========================================================================
  // Observers
  // ==========================================================================
  // Per window the legs selected, per leg the ITER passes and sweeps, the
  // convergence of the last ITER pass and the count of the evaluation pass
  logic [  LEG_W-1:0] legs_selected = '0;
  logic [    CAP_W:0] leg_runs = '0;
  logic [    CAP_W:0] leg_sweeps = '0;
  logic               leg_converged = 1'b0;
  logic               leg_evaluated = 1'b0;
  logic [UNSAT_W-1:0] eval_unsat = '0;
  logic               stop_seen = 1'b0;
  logic               continue_seen = 1'b0;
  logic [        7:0] idle_cycles = '0;
  logic [        7:0] sweep_run = '0;
  logic [  CAP_W-1:0] leg_cap;
  logic               sweep_start;

  assign leg_cap     = host_cfg_caps[legs_selected[LEG_W-2:0]*CAP_W+:CAP_W];
  assign sweep_start = sweep_valid_sw0 && sweep_step_sw0 == '0;

  always @(posedge clk) begin
    if (!rst_n || host_job_start) begin
      window_open <= 1'b0;
    end else if (leg_win_done) begin
      window_open <= 1'b0;
    end else if (leg_win_take) begin
      window_open <= 1'b1;
    end

    if (sch_pass_done && pass_mode == LBP_MODE_EVAL) eval_unsat <= chk_unsat;

    if (leg_win_take || sel_req) begin
      legs_selected <= leg_win_take ? '0 : legs_selected + 1'b1;
      leg_runs      <= '0;
      leg_sweeps    <= '0;
      leg_converged <= 1'b0;
      leg_evaluated <= 1'b0;
    end else begin
      if (leg_req && leg_mode == LBP_MODE_ITER) leg_runs <= leg_runs + 1'b1;
      if (leg_req && leg_mode == LBP_MODE_EVAL) leg_evaluated <= 1'b1;
      if (sweep_start) leg_sweeps <= leg_sweeps + 1'b1;
      if (sch_pass_done && pass_mode == LBP_MODE_ITER) begin
        leg_converged <= host_cfg_flooding ? chk_unsat == '0 : sch_run_converged;
      end
    end

    stop_seen <= rst_n && sel_pending && sel_done && sel_found >= host_cfg_sol_target;
    continue_seen <= rst_n && sel_pending && sel_done && sel_found < host_cfg_sol_target &&
        legs_selected < host_cfg_legs;

    if (!rst_n || !window_open || leg_req || sweep_valid_sw0 || sel_req ||
        leg_win_done || sch_busy || sel_pending || cmt_dump_busy) begin
      idle_cycles <= '0;
    end else if (idle_cycles != 8'hFF) begin
      idle_cycles <= idle_cycles + 1'b1;
    end

    if (!rst_n || !sweep_valid_sw0) begin
      sweep_run <= '0;
    end else if (sweep_run != 8'hFF) begin
      sweep_run <= sweep_run + 1'b1;
    end
  end

`ifdef WINDOW
  // ==========================================================================
  // Expected observer values, from the state of the controller
  // ==========================================================================
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_PREP = 4'd1;
  localparam logic [3:0] ST_READY = 4'd3;
  localparam logic [3:0] ST_ITER = 4'd4;
  localparam logic [3:0] ST_UPDATE = 4'd5;
  localparam logic [3:0] ST_CAPTURE = 4'd6;
  localparam logic [3:0] ST_EVAL = 4'd7;
  localparam logic [3:0] ST_LEG_END = 4'd8;
  localparam logic [3:0] ST_SELECT = 4'd9;
  localparam logic [3:0] ST_RELEASE = 4'd10;
  localparam logic [3:0] ST_JOB_END = 4'd11;

  logic [    3:0] state;
  logic           sel_waiting;
  logic           sweep_started;
  logic [CAP_W:0] iters;
  logic [CAP_W:0] runs_expected;
  logic [CAP_W:0] sweeps_expected;

  assign state = dut.state_q;
  assign sel_waiting = state == ST_SELECT && !dut.sel_req_q;
  assign sweep_started = dut.issued_q && !(dut.sweep_active_q && dut.sweep_step_q == '0);
  assign iters = {1'b0, dut.leg_iters_q};

  always @(*) begin
    if (sel_waiting) begin
      runs_expected   = '0;
      sweeps_expected = '0;
    end else if (host_cfg_flooding) begin
      runs_expected = iters + (pass_out && pass_mode == LBP_MODE_ITER);
      case (state)
        ST_ITER:    sweeps_expected = iters;
        ST_UPDATE:  sweeps_expected = iters - 1'b1 + sweep_started;
        ST_CAPTURE: sweeps_expected = iters - dut.converged_q + sweep_started;
        ST_EVAL:    sweeps_expected = iters + 1'b1 + sweep_started;
        ST_LEG_END: sweeps_expected = iters + sweep_started;
        default:    sweeps_expected = iters + 2'd2 - dut.converged_q;
      endcase
    end else begin
      runs_expected = (state != ST_ITER || (dut.issued_q && !dut.pass_req_q)) ? 1 : 0;
      case (state)
        ST_ITER:    sweeps_expected = '0;
        ST_UPDATE:  sweeps_expected = sweep_started;
        ST_CAPTURE: sweeps_expected = 1'b1 + sweep_started;
        ST_EVAL:    sweeps_expected = 2'd2 + sweep_started;
        ST_LEG_END: sweeps_expected = 2'd2 + sweep_started;
        default:    sweeps_expected = 2'd3;
      endcase
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      p_take_terms : assert (leg_win_take == dut.take);
`ifdef PROGRESS
      p_sweep_bound : assert (sweep_run <= 8'(LBP_SWEEP_STEPS));
      p_window_progress : assert (idle_cycles <= 8'(IDLE_LIMIT));
`endif
`ifdef WINDOW
      p_osd_off :
      assert (!leg_osd_start && !leg_osd_active && (!leg_win_done || leg_win_osd == '0));
      h_osd_quiet : assert (!dut.osd_active_q && !dut.osd_start_q && dut.osd_q == '0);
      if (leg_req) p_pass_idle : assert (!pass_out);
      if (leg_win_done && !leg_win_error) p_legs_reported : assert (leg_win_legs == legs_selected);
      if (stop_seen) p_stop_at_target : assert (leg_win_done && !leg_win_error);
      if (continue_seen) p_continue_below_target : assert (!leg_win_done);
      if (leg_win_done) p_one_report : assert (window_open);
      if (sel_req) p_legs_within_limit : assert (legs_selected < host_cfg_legs);
      if (leg_req && leg_mode == LBP_MODE_ITER) begin
        p_run_within_cap :
        assert (legs_selected < host_cfg_legs && leg_pass_cap == leg_cap &&
                (host_cfg_flooding ? leg_runs < {1'b0, leg_cap} : leg_runs == '0));
      end
      if (sweep_start && window_open) p_sweeps_per_leg : assert (leg_sweeps < leg_runs + 2'd2);
      if (state == ST_PREP) begin
        p_prep_quiet : assert (!dut.sweep_active_q && dut.sweep_drain_q == '0 && !sch_busy);
      end

      // Helpers that close the induction: the observers against the state
      h_window : assert (window_open == (dut.window_q || dut.done_q));
      h_job : assert (job_active == (state != 4'd0));
      h_window_states : assert (dut.window_q == (state >= ST_ITER && state <= ST_SELECT));
      h_done : assert (!dut.done_q || state == ST_RELEASE);
      h_idle :
      assert (dut.window_q || (!pass_out && !sel_pending && !dut.pass_req_q && !dut.sel_req_q));
      h_pass_req :
      assert (!dut.pass_req_q || (dut.issued_q && !pass_out &&
                                               (state == ST_ITER || state == ST_EVAL)));
      h_pass_iter : assert (state != ST_ITER || pass_out == (dut.issued_q && !dut.pass_req_q));
      h_pass_eval :
      assert (state != ST_EVAL || pass_out ==
                            (dut.issued_q && !dut.pass_req_q && !dut.eval_done_q));
      h_pass_other : assert (state == ST_ITER || state == ST_EVAL || !pass_out);
      h_pass_mode :
      assert (!pass_out || pass_mode == (state == ST_EVAL ? LBP_MODE_EVAL : LBP_MODE_ITER));
      h_eval_done : assert (!dut.eval_done_q || (state == ST_EVAL && dut.issued_q));
      h_leg_end_done : assert (!dut.window_q || !dut.leg_end_done_q || dut.issued_q);
      h_sel : assert (sel_pending == (state == ST_SELECT && !dut.sel_req_q));
      h_sel_req : assert (!dut.sel_req_q || state == ST_SELECT);
      if (dut.window_q) begin
        h_leg_limit : assert (dut.leg_q < host_cfg_legs);
        h_legs : assert (legs_selected == dut.leg_q + 5'(sel_waiting));
        h_runs : assert (leg_runs == runs_expected);
        h_sweeps : assert (leg_sweeps == sweeps_expected);
        if (host_cfg_flooding && state == ST_ITER)
          h_iters_open : assert (dut.leg_iters_q < dut.leg_cap);
        if (host_cfg_flooding) h_iters : assert (dut.leg_iters_q <= dut.leg_cap);
        if (host_cfg_flooding && state != ST_ITER && !sel_waiting)
          h_iters_run : assert (dut.leg_iters_q != '0);
        if (host_cfg_flooding && state == ST_UPDATE) h_not_converged : assert (!dut.converged_q);
        if (host_cfg_flooding && state == ST_EVAL) h_eval_open : assert (!dut.converged_q);
        if (host_cfg_flooding && state == ST_LEG_END) h_leg_end : assert (dut.converged_q);
      end
      if (dut.done_q && !dut.error_q) h_legs_done : assert (dut.legs_q == legs_selected);
      h_state_valid : assert (state <= 4'd11);
      h_last :
      assert (!last_reported || state == 4'd0 || state == 4'd11 ||
                       (state == ST_RELEASE && (dut.last_q || dut.error_q)));
      h_sweep_init :
      assert (dut.window_q || !dut.sweep_active_q || dut.sweep_op_q == LBP_SWEEP_INIT);
      h_init_state :
      assert (!dut.sweep_active_q || dut.sweep_op_q != LBP_SWEEP_INIT || state == 4'd2);
      if (state == ST_READY) h_ready_quiet : assert (!dut.sweep_active_q && dut.sweep_drain_q == '0);
      h_drain_range : assert (dut.sweep_drain_q <= 3'(LBP_SWEEP_LAT));
      if (state == ST_IDLE || state == ST_JOB_END) begin
        h_idle_quiet : assert (!dut.sweep_active_q && dut.sweep_drain_q == '0);
      end
      if (state == ST_SELECT) begin
        h_select_drain :
        assert (!dut.sweep_active_q && dut.sweep_drain_q <= (dut.sel_req_q ? 3'd4 : 3'd3));
      end
      if (state == ST_RELEASE) begin
        h_release_drain :
        assert (!dut.sweep_active_q && dut.sweep_drain_q <= (dut.done_q ? 3'd2 : 3'd1));
      end
      if (release_due) begin
        h_release_due : assert (!dut.done_q && (state == ST_RELEASE || state == ST_IDLE));
      end
      h_sweep_step : assert (!dut.sweep_active_q || dut.sweep_step_q <= dut.sweep_end_q);
      h_sweep_drain : assert (!dut.sweep_active_q || dut.sweep_drain_q == '0);
      h_sweep_end :
      assert (!dut.sweep_active_q || dut.sweep_end_q == (dut.sweep_op_q == LBP_SWEEP_CAPTURE ? 4'd0 : 4'd15));
      if (dut.window_q && dut.sweep_active_q) begin
        h_sweep_state :
        assert (dut.issued_q &&
                                ((state == ST_UPDATE && dut.sweep_op_q == LBP_SWEEP_UPDATE) ||
                                 (state == ST_CAPTURE && dut.sweep_op_q == LBP_SWEEP_CAPTURE) ||
                                 ((state == ST_EVAL || state == ST_LEG_END) &&
                                  dut.sweep_op_q == LBP_SWEEP_LEG_END && !dut.leg_end_done_q)));
      end
      if (state == ST_ITER && dut.issued_q) begin
        h_iter_quiet : assert (!dut.sweep_active_q && dut.sweep_drain_q == '0);
      end
      if (state == ST_UPDATE || state == ST_CAPTURE) begin
        h_sweep_issued : assert (dut.issued_q == (dut.sweep_active_q || dut.sweep_drain_q != '0));
      end
      if (state == ST_EVAL || state == ST_LEG_END) begin
        h_leg_end_issued : assert (dut.issued_q == (dut.sweep_active_q || dut.leg_end_done_q));
      end
`endif
`ifdef CONVERGED
      if (sel_req) begin
        p_converged_legs :
        assert (leg_evaluated ? sel_unsat == eval_unsat : leg_converged && sel_unsat == '0);
      end
      if (leg_req && leg_mode == LBP_MODE_EVAL)
        p_eval_not_converged : assert (!leg_converged);
      if (capture_snap) p_snap_converged : assert (leg_converged);
`endif
    end
  end

`ifdef OSD
  // ==========================================================================
  // Hand-over to the post-processor
  // ==========================================================================
  // The enable holds for the job like the other settings. in_osd runs from
  // leg_osd_start to the hand-back, which can come in the start cycle
  // itself, and handed_over from leg_osd_start to the report.
  logic             osd_enable_past = 1'b0;
  logic             osd_due = 1'b0;
  logic             osd_open = 1'b0;
  logic             handed_over = 1'b0;
  logic             back_done = 1'b0;
  logic             back_abort = 1'b0;
  logic             stay_open = 1'b0;
  logic [LBP_OSD_CODE_W-1:0] back_code;
  logic             last_no_solution;
  logic             in_osd;

  assign in_osd = osd_open || leg_osd_start;

  // The selection that ends a leg is the one that the controller waits for
  // in its selection state
  localparam logic [3:0] SELECT_STATE = 4'd9;

  assign last_no_solution = dut.state_q == SELECT_STATE && sel_pending && sel_done &&
      sel_found == '0 && legs_selected == host_cfg_legs;

  always @(posedge clk) begin
    osd_enable_past <= osd_enable;
    osd_due    <= rst_n && last_no_solution && osd_enable && !host_job_start;
    back_done  <= rst_n && in_osd && osd_done && !osd_abort && !host_job_start;
    back_abort <= rst_n && in_osd && osd_abort && !host_job_start;
    stay_open  <= rst_n && in_osd && !osd_done && !osd_abort && !host_job_start;
    back_code  <= osd_code;
    if (!rst_n || host_job_start) begin
      osd_open    <= 1'b0;
      handed_over <= 1'b0;
    end else begin
      osd_open <= in_osd && !osd_done && !osd_abort;
      if (leg_osd_start) handed_over <= 1'b1;
      else if (leg_win_done || leg_win_take) handed_over <= 1'b0;
    end
  end

  // lbp_osd requests one selection at a time and hands the window back
  // only after its selection has ended
  always @(*) begin
    if (job_active && !host_job_start) assume (osd_enable == osd_enable_past);
    if (osd_sel_req || osd_done || osd_abort) assume (!sel_pending);
    if (sel_done) assume (!sel_req);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_osd_start : assert (leg_osd_start == osd_due);
      p_osd_ctx_busy : assert (!in_osd || leg_ctx_busy);
      // The units take the requests of lbp_osd exactly while it holds the
      // window, and the controller's own are quiet then
      p_osd_active : assert (leg_osd_active == in_osd);
      if (in_osd) begin
        p_osd_quiet :
        assert (!leg_pass_req && !leg_pass_first_iter && !leg_sweep_valid_sw0 &&
                leg_sweep_op_sw0 == LBP_SWEEP_NONE && !leg_sweep_mix_sw0 &&
                !leg_sweep_last_sw0 && !leg_sel_req);
      end
      if (back_done) p_osd_report : assert (leg_win_done && !leg_win_error && leg_win_osd == back_code);
      if (back_abort) p_osd_report_abort : assert (leg_win_done && leg_win_error && leg_win_osd == '0);
      if (stay_open) p_osd_hold : assert (!leg_win_done && osd_open);
      if (leg_win_done && (!handed_over || leg_win_error)) p_osd_not_run : assert (leg_win_osd == '0);
    end
  end
`endif

`ifdef COVER
  // A quick environment, so that the covers are reached at a small depth
  always @(*) begin
    assume (!host_swap_req && !cmt_dump_busy && cmt_win_release == release_due && ing_win_ready);
    assume (host_cfg_legs == 5'd2 && host_cfg_sol_target == 5'd1);
    assume (host_cfg_caps == {{(LBP_MAX_LEGS - 1) {8'd2}}, 8'd1});
    assume (host_cfg_gamma_min == '0 && host_cfg_gamma_max == '0 && ing_win_index == '0);
    assume (sch_run_iters == 8'd1 && sch_abort_code == LBP_JOB_CONFLICT);
    assume (chk_unsat <= 11'd1 && sel_found <= 5'd1 && !ing_win_last);
    assume (sch_pass_done == (pass_out && !pass_first));
    assume (sel_done == sel_pending);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_framing_report :
      cover (leg_win_done && leg_win_error && leg_win_err_code == LBP_JOB_FRAMING);
      c_run_abort : cover (leg_win_done && leg_win_error && leg_win_err_code == LBP_JOB_CONFLICT);
      c_converged_flooding :
      cover (leg_win_done && !leg_win_error && host_cfg_flooding && leg_win_iters == 12'd1);
      c_snap_capture : cover (capture_snap);
      c_eval_done : cover (sch_pass_done && pass_mode == LBP_MODE_EVAL && chk_unsat == '0);
      c_stop_at_target : cover (stop_seen && legs_selected < host_cfg_legs);
    end
  end
`endif

endmodule
