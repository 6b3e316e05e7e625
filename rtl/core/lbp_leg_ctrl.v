// ============================================================================
// lbp_leg_ctrl.v : window and leg sequencing, sweeps, memory strengths
// ============================================================================

module lbp_leg_ctrl (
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
    host_cfg_osd_enable,
    host_swap_pending,
    host_job_running,
    ctx_geom_match,
    ing_win_ready,
    ing_win_index,
    ing_win_last,
    ing_win_error,
    leg_take_ready,
    leg_take_error,
    leg_ctx_busy,
    leg_pass_req,
    leg_pass_mode,
    leg_pass_first_iter,
    leg_pass_cap,
    sch_busy,
    sch_pass_done,
    sch_pass_abort,
    sch_abort_code,
    sch_run_iters,
    sch_run_converged,
    chk_unsat,
    leg_sweep_valid_sw0,
    leg_sweep_op_sw0,
    leg_sweep_step_sw0,
    leg_sweep_mix_sw0,
    leg_sweep_last_sw0,
    leg_gamma_sw1,
    leg_capture_arm,
    leg_win_start,
    leg_sel_req,
    leg_sel_unsat,
    sel_done,
    sel_found,
    cmt_win_release,
    cmt_dump_busy,
    cmt_job_done,
    leg_win_done,
    leg_win_index,
    leg_win_last,
    leg_win_error,
    leg_win_err_code,
    leg_win_legs,
    leg_win_iters,
    leg_win_osd,
    leg_osd_start,
    leg_osd_active,
    osd_done,
    osd_abort,
    osd_code
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEG_W = LBP_LEG_W;
  localparam integer CAP_W = LBP_CAP_W;
  localparam integer UNSAT_W = LBP_UNSAT_W;
  localparam integer ITER_W = LBP_ITER_CNT_W;
  localparam integer CODE_W = LBP_ERR_CODE_W;
  localparam integer OSD_W = LBP_OSD_CODE_W;
  localparam integer STEP_W = LBP_SWEEP_W;
  localparam integer OP_W = LBP_SWEEP_OP_W;
  localparam integer WIN_W = 16;
  localparam integer SEED_W = 32;
  localparam integer DRAIN_W = 3;
  localparam integer STATE_W = 4;

  localparam [LEG_W-1:0] LEG_ONE = 1;
  localparam [CAP_W-1:0] CAP_ONE = 1;
  localparam [ITER_W-1:0] ITER_ONE = 1;
  localparam [STEP_W-1:0] STEP_ONE = 1;
  localparam integer LAST_UPDATE = LBP_ENTRIES - 1;
  localparam integer LAST_SWEEP = LBP_SWEEP_STEPS - 1;
  localparam [STEP_W-1:0] STEP_LAST_UPDATE = LAST_UPDATE[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_LAST_SWEEP = LAST_SWEEP[STEP_W-1:0];
  localparam [DRAIN_W-1:0] DRAIN_ONE = 1;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = LBP_SWEEP_LAT[DRAIN_W-1:0];
  localparam [SEED_W-1:0] SEED_SALT = 32'h0000_00A5;

  // Window and leg states
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_PREP = 4'd1;
  localparam [STATE_W-1:0] ST_INIT = 4'd2;
  localparam [STATE_W-1:0] ST_READY = 4'd3;
  localparam [STATE_W-1:0] ST_ITER = 4'd4;
  localparam [STATE_W-1:0] ST_UPDATE = 4'd5;
  localparam [STATE_W-1:0] ST_CAPTURE = 4'd6;
  localparam [STATE_W-1:0] ST_EVAL = 4'd7;
  localparam [STATE_W-1:0] ST_LEG_END = 4'd8;
  localparam [STATE_W-1:0] ST_SELECT = 4'd9;
  localparam [STATE_W-1:0] ST_RELEASE = 4'd10;
  localparam [STATE_W-1:0] ST_JOB_END = 4'd11;
  localparam [STATE_W-1:0] ST_OSD = 4'd12;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire host_job_start;
  input wire [SEED_W-1:0] host_job_seed;
  input wire host_cfg_flooding;
  input wire [LEG_W-1:0] host_cfg_legs;
  input wire [LEG_W-1:0] host_cfg_sol_target;
  input wire [LBP_GAMMA_W-1:0] host_cfg_gamma_min;
  input wire [LBP_GAMMA_W-1:0] host_cfg_gamma_max;
  input wire [LBP_MAX_LEGS*CAP_W-1:0] host_cfg_caps;
  input wire host_cfg_osd_enable;
  input wire host_swap_pending;
  input wire host_job_running;
  input wire ctx_geom_match;
  input wire ing_win_ready;
  input wire [WIN_W-1:0] ing_win_index;
  input wire ing_win_last;
  input wire ing_win_error;
  output wire leg_take_ready;
  output wire leg_take_error;
  output wire leg_ctx_busy;
  output wire leg_pass_req;
  output wire [LBP_CTL_MODE_W-1:0] leg_pass_mode;
  output wire leg_pass_first_iter;
  output wire [CAP_W-1:0] leg_pass_cap;
  input wire sch_busy;
  input wire sch_pass_done;
  input wire sch_pass_abort;
  input wire [CODE_W-1:0] sch_abort_code;
  input wire [CAP_W-1:0] sch_run_iters;
  input wire sch_run_converged;
  input wire [UNSAT_W-1:0] chk_unsat;
  output wire leg_sweep_valid_sw0;
  output wire [OP_W-1:0] leg_sweep_op_sw0;
  output wire [STEP_W-1:0] leg_sweep_step_sw0;
  output wire leg_sweep_mix_sw0;
  output wire leg_sweep_last_sw0;
  output wire [LBP_SWEEP_VARS*LBP_GAMMA_W-1:0] leg_gamma_sw1;
  output wire leg_capture_arm;
  output wire leg_win_start;
  output wire leg_sel_req;
  output wire [UNSAT_W-1:0] leg_sel_unsat;
  input wire sel_done;
  input wire [LEG_W-1:0] sel_found;
  input wire cmt_win_release;
  input wire cmt_dump_busy;
  input wire cmt_job_done;
  output wire leg_win_done;
  output wire [WIN_W-1:0] leg_win_index;
  output wire leg_win_last;
  output wire leg_win_error;
  output wire [CODE_W-1:0] leg_win_err_code;
  output wire [LEG_W-1:0] leg_win_legs;
  output wire [ITER_W-1:0] leg_win_iters;
  output wire [OSD_W-1:0] leg_win_osd;
  output wire leg_osd_start;
  output wire leg_osd_active;
  input wire osd_done;
  input wire osd_abort;
  input wire [OSD_W-1:0] osd_code;

  // ==========================================================================
  // Leg and its cap
  // ==========================================================================
  // The host holds LEGS and SOL_TARGET to 1 .. 16 and every cap to at least
  // 1, and keeps them for the whole job, so they are used as they come.
  reg  [LEG_W-1:0] leg_q;
  reg  [CAP_W-1:0] leg_iters_q;

  wire [CAP_W-1:0] leg_cap;
  wire [LEG_W-1:0] leg_next;
  wire             leg_mix;
  wire             cap_reached;

  assign leg_cap     = host_cfg_caps[leg_q[LEG_W-2:0]*CAP_W+:CAP_W];
  assign leg_next    = leg_q + LEG_ONE;
  assign leg_mix     = leg_next < host_cfg_legs;
  assign cap_reached = leg_iters_q == leg_cap;

  // ==========================================================================
  // Sweep sequencer
  // ==========================================================================
  // One step a cycle from step 0, then a drain of LBP_SWEEP_LAT cycles in
  // which the last writes land. Nothing that reads the posteriors starts
  // before the drain ends.
  reg                sweep_active_q;
  reg  [   OP_W-1:0] sweep_op_q;
  reg  [ STEP_W-1:0] sweep_step_q;
  reg  [ STEP_W-1:0] sweep_end_q;
  reg                sweep_mix_q;
  reg  [DRAIN_W-1:0] sweep_drain_q;

  reg                sweep_go;
  reg  [   OP_W-1:0] sweep_go_op;
  reg  [ STEP_W-1:0] sweep_go_end;

  wire               sweep_last;
  wire               sweep_busy;
  wire               sweep_done;
  wire               capture_step;

  assign sweep_last   = sweep_step_q == sweep_end_q;
  assign sweep_busy   = sweep_active_q | (sweep_drain_q != {DRAIN_W{1'b0}});
  assign sweep_done   = ~sweep_active_q & (sweep_drain_q == DRAIN_ONE);
  assign capture_step = sweep_active_q & (sweep_op_q == LBP_SWEEP_CAPTURE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      sweep_op_q     <= LBP_SWEEP_NONE;
      sweep_step_q   <= {STEP_W{1'b0}};
      sweep_end_q    <= {STEP_W{1'b0}};
      sweep_mix_q    <= 1'b0;
      sweep_drain_q  <= {DRAIN_W{1'b0}};
    end else if (sweep_go) begin
      sweep_active_q <= 1'b1;
      sweep_op_q     <= sweep_go_op;
      sweep_step_q   <= {STEP_W{1'b0}};
      sweep_end_q    <= sweep_go_end;
      sweep_mix_q    <= (sweep_go_op == LBP_SWEEP_LEG_END) & leg_mix;
    end else if (sweep_active_q) begin
      if (sweep_last) begin
        sweep_active_q <= 1'b0;
        sweep_drain_q  <= DRAIN_CYCLES;
      end else begin
        sweep_step_q <= sweep_step_q + STEP_ONE;
      end
    end else if (sweep_busy) begin
      sweep_drain_q <= sweep_drain_q - DRAIN_ONE;
    end
  end

  // ==========================================================================
  // Memory strengths
  // ==========================================================================
  wire [SEED_W-1:0] window_seed;
  wire              draw;
  wire              leg_win_take;

  assign window_seed = host_job_seed ^ {ing_win_index, {(SEED_W - WIN_W) {1'b0}}} ^ SEED_SALT;
  assign draw        = sweep_active_q & (sweep_op_q == LBP_SWEEP_LEG_END) & sweep_mix_q;

  lbp_lfsr_lanes u_lfsr_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .lfsr_seed_load(leg_win_take),
      .lfsr_seed     (window_seed),
      .lfsr_gamma_min(host_cfg_gamma_min),
      .lfsr_gamma_max(host_cfg_gamma_max),
      .lfsr_draw     (draw),
      .lfsr_gamma    (leg_gamma_sw1)
  );

  // ==========================================================================
  // Decisions of the cycle
  // ==========================================================================
  // A swap that changes the geometry waits for the end of the running job
  wire host_swap_req;

  assign host_swap_req = host_swap_pending & ~(host_job_running & ~ctx_geom_match);

  reg  [       STATE_W-1:0] state_q;
  reg                       issued_q;
  reg                       eval_done_q;
  reg                       leg_end_done_q;
  reg                       converged_q;
  reg                       pass_req_q;
  reg  [        CODE_W-1:0] osd_abort_code_q;

  reg                       pass_go;
  reg  [LBP_CTL_MODE_W-1:0] pass_go_mode;
  reg                       take;
  reg                       sel_go;
  reg                       osd_go;
  reg                       report;
  reg                       report_error;
  reg  [        CODE_W-1:0] report_code;
  reg  [       STATE_W-1:0] state_next;

  wire                      can_sweep;
  wire                      can_pass;
  wire                      pass_end;
  wire                      eval_over;
  wire                      leg_end_over;
  wire                      stop_legs;
  wire                      hand_over;

  assign can_sweep    = ~sweep_busy & ~sch_busy;
  assign can_pass     = ~sweep_busy & ~sch_busy & ~pass_req_q;
  assign pass_end     = issued_q & sch_pass_done;
  assign eval_over    = eval_done_q | pass_end;
  assign leg_end_over = leg_end_done_q | (sweep_active_q & sweep_last);
  assign stop_legs    = (sel_found >= host_cfg_sol_target) | ~leg_mix;
  assign hand_over    = host_cfg_osd_enable & (sel_found == {LEG_W{1'b0}});

  always @(*) begin
    state_next   = state_q;
    sweep_go     = 1'b0;
    sweep_go_op  = LBP_SWEEP_NONE;
    sweep_go_end = {STEP_W{1'b0}};
    pass_go      = 1'b0;
    pass_go_mode = LBP_MODE_ITER;
    take         = 1'b0;
    sel_go       = 1'b0;
    osd_go       = 1'b0;
    report       = 1'b0;
    report_error = 1'b0;
    report_code  = LBP_JOB_OK;

    case (state_q)
      // Init sweep, or a window with a framing error taken at once. The
      // sweep waits for the scheduler, because the commit unit may release
      // a window while its OUTPUT pass still runs. The sweeper has always
      // drained by the time this state is entered.
      ST_PREP: begin
        if (!host_swap_req) begin
          if (ing_win_ready && ing_win_error) begin
            take         = 1'b1;
            report       = 1'b1;
            report_error = 1'b1;
            report_code  = LBP_JOB_FRAMING;
            state_next   = ST_RELEASE;
          end else if (can_sweep) begin
            sweep_go     = 1'b1;
            sweep_go_op  = LBP_SWEEP_INIT;
            sweep_go_end = STEP_LAST_SWEEP;
            state_next   = ST_INIT;
          end
        end
      end

      ST_INIT: begin
        if (sweep_done) begin
          state_next = ST_READY;
        end
      end

      // A swap may land while no window is held, and then the init sweep
      // read the old context, so it is run again
      ST_READY: begin
        if (host_swap_req) begin
          state_next = ST_PREP;
        end else if (ing_win_ready) begin
          take = 1'b1;
          if (ing_win_error) begin
            report       = 1'b1;
            report_error = 1'b1;
            report_code  = LBP_JOB_FRAMING;
            state_next   = ST_RELEASE;
          end else begin
            state_next = ST_ITER;
          end
        end
      end

      // A flooding pass is one iteration. A layered pass is the leg's whole
      // run, and its last layer updates are folded by the update sweep.
      ST_ITER: begin
        if (!issued_q) begin
          pass_go      = can_pass;
          pass_go_mode = LBP_MODE_ITER;
        end else if (pass_end) begin
          if (sch_pass_abort) begin
            report       = 1'b1;
            report_error = 1'b1;
            report_code  = sch_abort_code;
            state_next   = ST_RELEASE;
          end else if (host_cfg_flooding && chk_unsat == {UNSAT_W{1'b0}}) begin
            state_next = ST_CAPTURE;
          end else begin
            state_next = ST_UPDATE;
          end
        end
      end

      ST_UPDATE: begin
        if (!issued_q) begin
          sweep_go     = can_sweep;
          sweep_go_op  = LBP_SWEEP_UPDATE;
          sweep_go_end = STEP_LAST_UPDATE;
        end else if (sweep_done) begin
          state_next = (cap_reached || !host_cfg_flooding) ? ST_CAPTURE : ST_ITER;
        end
      end

      // The capture overwrites the array that a dump may still be reading
      ST_CAPTURE: begin
        if (!issued_q) begin
          sweep_go    = can_sweep & ~cmt_dump_busy;
          sweep_go_op = LBP_SWEEP_CAPTURE;
        end else if (sweep_done) begin
          state_next = converged_q ? ST_LEG_END : ST_EVAL;
        end
      end

      // The evaluation pass reads only the candidate bits, which the leg-end
      // sweep leaves alone, so the two start together. The selection waits
      // for both. The pass cannot abort: it walks the addresses that the
      // leg's run walked without a conflict, and nothing holds it.
      ST_EVAL: begin
        if (!issued_q) begin
          pass_go      = can_pass;
          pass_go_mode = LBP_MODE_EVAL;
          sweep_go     = can_pass;
          sweep_go_op  = LBP_SWEEP_LEG_END;
          sweep_go_end = STEP_LAST_SWEEP;
        end else if (eval_over && leg_end_over) begin
          sel_go     = 1'b1;
          state_next = ST_SELECT;
        end
      end

      // The selector drains its own weight pipeline, so the request goes
      // out right after the last step
      ST_LEG_END: begin
        if (!issued_q) begin
          sweep_go     = can_sweep;
          sweep_go_op  = LBP_SWEEP_LEG_END;
          sweep_go_end = STEP_LAST_SWEEP;
        end else if (sweep_active_q && sweep_last) begin
          sel_go     = 1'b1;
          state_next = ST_SELECT;
        end
      end

      // With no satisfying leg the post-processor takes the window in place
      // of the report
      ST_SELECT: begin
        if (sel_done) begin
          if (stop_legs && hand_over) begin
            osd_go     = 1'b1;
            state_next = ST_OSD;
          end else if (stop_legs) begin
            report     = 1'b1;
            state_next = ST_RELEASE;
          end else begin
            state_next = ST_ITER;
          end
        end
      end

      // lbp_osd drives the requests, and the pass ends are its own
      ST_OSD: begin
        if (osd_abort) begin
          report       = 1'b1;
          report_error = 1'b1;
          report_code  = sch_pass_abort ? sch_abort_code : osd_abort_code_q;
          state_next   = ST_RELEASE;
        end else if (osd_done) begin
          report     = 1'b1;
          state_next = ST_RELEASE;
        end
      end

      ST_RELEASE: begin
        if (cmt_win_release) begin
          state_next = (leg_win_last || leg_win_error) ? ST_JOB_END : ST_PREP;
        end
      end

      default: begin
        state_next = state_q;
      end
    endcase

    // Job boundaries
    if (host_job_start) begin
      state_next = ST_PREP;
    end else if (cmt_job_done) begin
      state_next = ST_IDLE;
    end
  end

  // ==========================================================================
  // State and leg bookkeeping
  // ==========================================================================
  reg  [        ITER_W-1:0] total_iters_q;
  reg  [       UNSAT_W-1:0] sel_unsat_q;
  reg                       sel_req_q;
  reg  [LBP_CTL_MODE_W-1:0] pass_mode_q;
  reg                       pass_first_q;
  reg  [         CAP_W-1:0] pass_cap_q;
  reg                       window_q;
  reg                       init_busy_q;
  reg                       win_start_q;
  reg                       osd_active_q;
  reg                       osd_start_q;

  wire                      job_reset;
  wire                      step_issued;

  assign job_reset   = host_job_start | cmt_job_done;
  assign step_issued = sweep_go | pass_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      issued_q         <= 1'b0;
      eval_done_q      <= 1'b0;
      leg_end_done_q   <= 1'b0;
      converged_q      <= 1'b0;
      leg_q            <= {LEG_W{1'b0}};
      leg_iters_q      <= {CAP_W{1'b0}};
      total_iters_q    <= {ITER_W{1'b0}};
      sel_unsat_q      <= {UNSAT_W{1'b0}};
      sel_req_q        <= 1'b0;
      pass_req_q       <= 1'b0;
      pass_mode_q      <= LBP_MODE_ITER;
      pass_first_q     <= 1'b0;
      pass_cap_q       <= CAP_ONE;
      window_q         <= 1'b0;
      init_busy_q      <= 1'b0;
      win_start_q      <= 1'b0;
      osd_active_q     <= 1'b0;
      osd_start_q      <= 1'b0;
      osd_abort_code_q <= LBP_JOB_OK;
    end else begin
      state_q      <= state_next;
      osd_active_q <= state_next == ST_OSD;
      osd_start_q  <= osd_go & ~job_reset;
      if (osd_start_q) begin
        osd_abort_code_q <= LBP_JOB_OK;
      end else if (osd_active_q && sch_pass_abort) begin
        osd_abort_code_q <= sch_abort_code;
      end
      pass_req_q  <= pass_go & ~job_reset;
      sel_req_q   <= sel_go & ~job_reset;
      win_start_q <= take & ~job_reset;

      if (pass_go) begin
        pass_mode_q  <= pass_go_mode;
        pass_first_q <= (pass_go_mode == LBP_MODE_ITER) & (leg_iters_q == {CAP_W{1'b0}});
        pass_cap_q   <= leg_cap;
      end

      // One pass or sweep per state, or the evaluation pass and the leg-end
      // sweep together
      if (job_reset || state_next != state_q) begin
        issued_q       <= 1'b0;
        eval_done_q    <= 1'b0;
        leg_end_done_q <= 1'b0;
      end else begin
        if (step_issued) begin
          issued_q <= 1'b1;
        end
        if (pass_end) begin
          eval_done_q <= 1'b1;
        end
        if (sweep_active_q && sweep_last) begin
          leg_end_done_q <= 1'b1;
        end
      end

      // Context reads run from the first init step and from the take to
      // the window report
      if (job_reset) begin
        init_busy_q <= 1'b0;
      end else if (state_q == ST_PREP && sweep_go) begin
        init_busy_q <= 1'b1;
      end else if (state_q == ST_INIT && sweep_done) begin
        init_busy_q <= 1'b0;
      end

      if (job_reset || report) begin
        window_q <= 1'b0;
      end else if (take) begin
        window_q <= 1'b1;
      end

      // Legs and iterations
      if (job_reset || take) begin
        leg_q         <= {LEG_W{1'b0}};
        leg_iters_q   <= {CAP_W{1'b0}};
        total_iters_q <= {ITER_W{1'b0}};
        converged_q   <= 1'b0;
      end else begin
        if (state_q == ST_ITER && pass_end && !sch_pass_abort && host_cfg_flooding) begin
          leg_iters_q   <= leg_iters_q + CAP_ONE;
          total_iters_q <= total_iters_q + ITER_ONE;
          converged_q   <= chk_unsat == {UNSAT_W{1'b0}};
        end else if (state_q == ST_ITER && pass_end && !sch_pass_abort) begin
          leg_iters_q   <= sch_run_iters;
          total_iters_q <= total_iters_q + {{(ITER_W - CAP_W) {1'b0}}, sch_run_iters};
          converged_q   <= sch_run_converged;
        end
        if (state_q == ST_SELECT && sel_done && !stop_legs) begin
          leg_q       <= leg_next;
          leg_iters_q <= {CAP_W{1'b0}};
          converged_q <= 1'b0;
        end
      end

      // Unsatisfied count of the leg's candidate
      if (state_q == ST_ITER && pass_end) begin
        sel_unsat_q <= {UNSAT_W{1'b0}};
      end else if (state_q == ST_EVAL && pass_end) begin
        sel_unsat_q <= chk_unsat;
      end
    end
  end

  // The ingest unit forms the take from the two states that take a window,
  // READY any window and PREP one with a framing error
  assign leg_win_take = take;
  assign leg_take_ready = state_q == ST_READY;
  assign leg_take_error = state_q == ST_PREP;
  assign leg_ctx_busy = window_q | init_busy_q | sweep_active_q;
  assign leg_win_start = win_start_q;
  assign leg_osd_start = osd_start_q;
  assign leg_osd_active = osd_active_q;

  // ==========================================================================
  // Requests of the engine
  // ==========================================================================
  // While lbp_osd holds the window these stay quiet, and every unit that
  // takes a request merges in the requests of lbp_osd itself
  assign leg_pass_req = ~osd_active_q & pass_req_q;
  assign leg_pass_mode = pass_mode_q;
  assign leg_pass_first_iter = ~osd_active_q & pass_first_q;
  assign leg_pass_cap = pass_cap_q;

  assign leg_sweep_valid_sw0 = ~osd_active_q & sweep_active_q;
  assign leg_sweep_op_sw0 = leg_sweep_valid_sw0 ? sweep_op_q : LBP_SWEEP_NONE;
  assign leg_sweep_step_sw0 = sweep_step_q;
  assign leg_sweep_mix_sw0 = ~osd_active_q & sweep_active_q & sweep_mix_q;
  assign leg_sweep_last_sw0 = ~osd_active_q & sweep_active_q & sweep_last;

  assign leg_sel_req = ~osd_active_q & sel_req_q;
  assign leg_sel_unsat = sel_unsat_q;

  // A converged run arms the capture of the snapshots of its last
  // iteration, which the posterior unit makes in layered order only
  assign leg_capture_arm = capture_step & converged_q;

  // ==========================================================================
  // Window report
  // ==========================================================================
  // An error window ends the job, so its report is also the last one
  reg              done_q;
  reg [ WIN_W-1:0] index_q;
  reg              last_q;
  reg              error_q;
  reg [CODE_W-1:0] code_q;
  reg [ LEG_W-1:0] legs_q;
  reg [ITER_W-1:0] iters_q;
  reg [ OSD_W-1:0] osd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      index_q <= {WIN_W{1'b0}};
      last_q  <= 1'b0;
      error_q <= 1'b0;
      code_q  <= LBP_JOB_OK;
      legs_q  <= {LEG_W{1'b0}};
      iters_q <= {ITER_W{1'b0}};
      osd_q   <= LBP_OSD_NOT_RUN;
    end else begin
      done_q <= report & ~job_reset;
      if (take) begin
        index_q <= ing_win_index;
        last_q  <= ing_win_last;
      end
      if (report) begin
        error_q <= report_error;
        code_q  <= report_code;
        legs_q  <= report_error ? {LEG_W{1'b0}} : leg_q + LEG_ONE;
        iters_q <= report_error ? {ITER_W{1'b0}} : total_iters_q;
        osd_q   <= (osd_active_q && !report_error) ? osd_code : LBP_OSD_NOT_RUN;
        if (report_error) begin
          last_q <= 1'b1;
        end
      end
    end
  end

  assign leg_win_done     = done_q;
  assign leg_win_index    = index_q;
  assign leg_win_last     = last_q;
  assign leg_win_error    = error_q;
  assign leg_win_err_code = code_q;
  assign leg_win_legs     = legs_q;
  assign leg_win_iters    = iters_q;
  assign leg_win_osd      = osd_q;

endmodule
