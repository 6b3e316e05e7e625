// ============================================================================
// tb_commit.sv : unit testbench for lbp_commit
// ============================================================================

`include "lbp_seed.svh"

module tb_commit;

  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int STALL_CYCLES = 5_000;
  localparam int STEPS = LBP_SWEEP_STEPS;
  localparam int VARS = LBP_VARS;
  localparam int PHASES = 6;
  localparam int JOBS_PER_PHASE = 14;

  // Leg controller states
  localparam int L_IDLE = 0;
  localparam int L_DECODE = 1;
  localparam int L_CAPTURE = 2;
  localparam int L_FINISH = 3;
  localparam int L_RELEASE = 4;
  localparam int L_JOB_END = 5;

  typedef struct {
    logic [63:0] beats[$];
    bit          converged;
    bit          failed;
    int          legs;
    int          iters;
    logic [2:0]  osd;
  } record_t;

  typedef struct {
    int id;
    bit dump;
    int windows;
    int error_win;
    int error_code;
    int abort_win;
    int abort_code;
    int l_cm;
    bit all_commit;
    bit no_commit;
  } job_t;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                              clk;
  // The testbench drives the reset that the checker samples asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic                              rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic                              host_job_start = 1'b0;
  logic [                      15:0] host_job_id = '0;
  logic                              host_job_dump = 1'b0;
  logic [                       8:0] ctx_l_cm = '0;
  logic                              leg_win_done = 1'b0;
  logic [                      15:0] leg_win_index = '0;
  logic                              leg_win_last = 1'b0;
  logic                              leg_win_error = 1'b0;
  logic [        LBP_ERR_CODE_W-1:0] leg_win_err_code = '0;
  logic [             LBP_LEG_W-1:0] leg_win_legs = '0;
  logic [        LBP_ITER_CNT_W-1:0] leg_win_iters = '0;
  logic [        LBP_OSD_CODE_W-1:0] leg_win_osd = '0;
  logic [             LBP_LEG_W-1:0] sel_found = '0;
  logic [           LBP_UNSAT_W-1:0] sel_best_unsat = '0;
  logic [          LBP_WEIGHT_W-1:0] sel_best_weight = '0;
  logic                              cmt_pass_req;
  logic                              sch_pass_done = 1'b0;
  logic                              sch_pass_abort = 1'b0;
  logic [        LBP_ERR_CODE_W-1:0] sch_abort_code = '0;
  logic                              cmt_ctx_busy;
  logic                              cmt_obs_rd;
  logic [           LBP_SWEEP_W-1:0] cmt_obs_step;
  logic [        LBP_OBS_GROUPS-1:0] cmt_obs_rd_copies;
  logic [LBP_OBS_GROUPS*LBP_SWEEP_W-1:0] cmt_obs_step_copies;
  logic [LBP_SWEEP_VARS*LBP_OBS-1:0] ctx_obs_mask;
  logic [        LBP_SWEEP_VARS-1:0] ctx_commit_flags;
  logic                              cmt_best_rd;
  logic                              cmt_best_rd_dump;
  logic [                       5:0] cmt_best_rd_index;
  logic [                      63:0] vpu_best_rd_data;
  logic                              cmt_win_release;
  logic                              cmt_fold_apply;
  logic                              cmt_dump_busy;
  logic                              m_res_tvalid;
  logic                              m_res_tready = 1'b0;
  logic [                      63:0] m_res_tdata;
  logic                              m_res_tlast;
  logic                              cmt_win_done;
  logic                              cmt_win_converged;
  logic                              cmt_win_failed;
  logic [             LBP_LEG_W-1:0] cmt_win_legs;
  logic [        LBP_ITER_CNT_W-1:0] cmt_win_iters;
  logic [        LBP_OSD_CODE_W-1:0] cmt_win_osd;
  logic                              cmt_job_done;
  logic                              cmt_job_error;
  logic [        LBP_ERR_CODE_W-1:0] cmt_job_err_code;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  lbp_commit u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_job_start   (host_job_start),
      .host_job_id      (host_job_id),
      .host_job_dump    (host_job_dump),
      .ctx_l_cm         (ctx_l_cm),
      .leg_win_done     (leg_win_done),
      .leg_win_index    (leg_win_index),
      .leg_win_last     (leg_win_last),
      .leg_win_error    (leg_win_error),
      .leg_win_err_code (leg_win_err_code),
      .leg_win_legs     (leg_win_legs),
      .leg_win_iters    (leg_win_iters),
      .leg_win_osd      (leg_win_osd),
      .sel_found        (sel_found),
      .sel_best_unsat   (sel_best_unsat),
      .sel_best_weight  (sel_best_weight),
      .cmt_pass_req     (cmt_pass_req),
      .sch_pass_done    (sch_pass_done),
      .sch_pass_abort   (sch_pass_abort),
      .sch_abort_code   (sch_abort_code),
      .cmt_ctx_busy     (cmt_ctx_busy),
      .cmt_obs_rd       (cmt_obs_rd_copies),
      .cmt_obs_step     (cmt_obs_step_copies),
      .ctx_obs_mask     (ctx_obs_mask),
      .ctx_commit_flags (ctx_commit_flags),
      .cmt_best_rd      (cmt_best_rd),
      .cmt_best_rd_dump (cmt_best_rd_dump),
      .cmt_best_rd_index(cmt_best_rd_index),
      .vpu_best_rd_data (vpu_best_rd_data),
      .cmt_win_release  (cmt_win_release),
      .cmt_fold_apply   (cmt_fold_apply),
      .cmt_dump_busy    (cmt_dump_busy),
      .m_res_tvalid     (m_res_tvalid),
      .m_res_tready     (m_res_tready),
      .m_res_tdata      (m_res_tdata),
      .m_res_tlast      (m_res_tlast),
      .cmt_win_done     (cmt_win_done),
      .cmt_win_converged(cmt_win_converged),
      .cmt_win_failed   (cmt_win_failed),
      .cmt_win_legs     (cmt_win_legs),
      .cmt_win_iters    (cmt_win_iters),
      .cmt_win_osd      (cmt_win_osd),
      .cmt_job_done     (cmt_job_done),
      .cmt_job_error    (cmt_job_error),
      .cmt_job_err_code (cmt_job_err_code)
  );

  bind lbp_fifo lbp_fifo_checker #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_checker (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // The stand-in context store reads with the copy of its first group, and
  // the checker compares every copy with the sweep registers
  assign cmt_obs_rd   = cmt_obs_rd_copies[0];
  assign cmt_obs_step = cmt_obs_step_copies[0+:LBP_SWEEP_W];

  bind lbp_commit lbp_commit_checker #(
      .STEPS  (LBP_SWEEP_STEPS),
      .STEP_W (LBP_SWEEP_W),
      .GROUPS (LBP_OBS_GROUPS),
      .LEG_W  (LBP_LEG_W),
      .UNSAT_W(LBP_UNSAT_W)
  ) u_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .leg_win_done    (leg_win_done),
      .leg_win_error   (leg_win_error),
      .sel_found       (sel_found),
      .sel_best_unsat  (sel_best_unsat),
      .cmt_front_valid (cmt_front_valid_q),
      .cmt_pass_req    (cmt_pass_req),
      .cmt_ctx_busy    (cmt_ctx_busy),
      .cmt_obs_rd      (cmt_sweep_on_q),
      .cmt_obs_rd_copies(cmt_obs_rd),
      .cmt_obs_step_copies(cmt_obs_step),
      .cmt_sweep_on    (cmt_sweep_on_q),
      .cmt_sweep_step  (cmt_sweep_step_q),
      .cmt_best_rd     (cmt_best_rd),
      .cmt_best_rd_dump(cmt_best_rd_dump),
      .cmt_win_release (cmt_win_release),
      .cmt_fold_apply  (cmt_fold_apply),
      .cmt_dump_busy   (cmt_dump_busy),
      .cmt_push_valid  (cmt_valid_pu),
      .cmt_push_ready  (cmt_fifo_in_ready),
      .m_res_tvalid    (m_res_tvalid),
      .m_res_tready    (m_res_tready),
      .m_res_tdata     (m_res_tdata),
      .m_res_tlast     (m_res_tlast),
      .cmt_win_done    (cmt_win_done),
      .cmt_job_done    (cmt_job_done),
      .leg_win_osd     (leg_win_osd),
      .cmt_win_osd     (cmt_win_osd)
  );

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  string              seed_name;
  int                 cycle;
  int                 phase;
  int                 ready_pct;
  bit                 running;

  // Context table of the running job, sweep order
  logic    [    63:0] table_mask                     [STEPS] [64];
  logic    [    63:0] table_flags                    [STEPS];

  // Best solution held by the posterior unit, physical order
  logic    [VARS-1:0] best_bits;

  // Expectations
  record_t            records                        [    $];
  record_t            summaries                      [    $];
  job_t               jobs                           [    $];
  job_t               job;
  int                 job_index;

  // Leg controller
  int                 leg_state;
  int                 window;
  int                 delay;
  bit                 window_error;
  bit                 window_last;
  bit                 window_pass;
  bit                 window_abort;
  bit                 abort_seen;
  bit                 pass_seen;
  bit                 pass_done_seen;
  int                 obs_reads;
  int                 dump_reads;
  bit                 release_seen;

  // Scheduler
  int                 pass_delay;
  bit                 pass_pending;
  bit                 pass_open;

  // Sink
  int                 beat_index;
  int                 last_progress;

  // Coverage
  int                 n_converged;
  int                 n_failed;
  int                 n_osd_codes                    [5];
  int                 n_osd_dropped;
  int                 n_error;
  int                 n_dump_records;
  int                 n_pass;
  int                 n_pass_skip_last;
  int                 n_pass_skip_lcm;
  int                 n_last_flag_differs;
  int                 n_stall_cycles;
  int                 n_error_behind_record;
  int                 n_abort;
  int                 n_abort_mid_sweep;
  int                 n_abort_after_sweep;
  int                 n_stray_pass_ends;
  int                 n_resets;
  int                 n_jobs_done;
  int                 n_first_cycle_starts;
  int                 summary_cycle;
  bit                 summary_timed;
  int                 record_latency_min = 1_000_000;
  bit                 reset_seen;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic int pick(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic fail(input string stimulus, input string expected, input string seen);
    $display("TEST FAILED: seed %s, %s, expected %s, seen %s", seed_name, stimulus, expected, seen);
    $finish;
  endtask

  function automatic string where();
    return $sformatf(
        "phase %0d job %0d (id %04h, dump %0b, L_CM %0d, pass abort in %0d) window %0d",
        phase,
        job_index,
        job.id,
        job.dump,
        job.l_cm,
        job.abort_win,
        window
    );
  endfunction

  // Physical ID of sweep position k of step s
  function automatic int sweep_id(input int step, input int position);
    int plane;
    int bank;
    int entry;
    plane = position / 8;
    bank  = (step / 16) * 8 + position % 8;
    entry = step % 16;
    return plane * LBP_BANKS * 16 + bank * 16 + entry;
  endfunction

  function automatic logic [63:0] expected_flips(input bit last);
    logic [63:0] flips;
    flips = '0;
    for (int step = 0; step < STEPS; step++) begin
      for (int position = 0; position < 64; position++) begin
        if (best_bits[sweep_id(step, position)] && (table_flags[step][position] || last)) begin
          flips ^= table_mask[step][position];
        end
      end
    end
    return flips;
  endfunction

  function automatic void new_table();
    for (int step = 0; step < STEPS; step++) begin
      for (int position = 0; position < 64; position++) begin
        table_mask[step][position] = random_word() & random_word();
      end
      table_flags[step] = job.all_commit ? '1 : job.no_commit ? '0 : random_word();
    end
  endfunction

  function automatic void new_solution();
    for (int index = 0; index < VARS; index += 32) best_bits[index+:32] = $urandom;
  endfunction

  // --------------------------------------------------------------------------
  // Clock count and watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_seen <= rst_n;
    if (cycle >= WATCHDOG_CYCLES) begin
      fail("cycle watchdog", $sformatf("finish within %0d cycles", WATCHDOG_CYCLES), "timeout");
    end
    if (running && cycle - last_progress > STALL_CYCLES) begin
      fail(where(), "progress", $sformatf("none for %0d cycles", STALL_CYCLES));
    end
  end

  // --------------------------------------------------------------------------
  // Context store and posterior unit: masks and best bits the cycle after
  // the read
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cmt_obs_rd) begin
      for (int position = 0; position < 64; position++) begin
        ctx_obs_mask[position*64+:64] <= table_mask[cmt_obs_step][position];
      end
      ctx_commit_flags <= table_flags[cmt_obs_step];
    end else begin
      for (int position = 0; position < 64; position++) begin
        ctx_obs_mask[position*64+:64] <= random_word();
      end
      ctx_commit_flags <= random_word();
    end

    if (cmt_best_rd && cmt_best_rd_dump) begin
      vpu_best_rd_data <= best_bits[int'(cmt_best_rd_index)*64+:64];
    end else if (cmt_best_rd) begin
      for (int position = 0; position < 64; position++) begin
        vpu_best_rd_data[position] <= best_bits[sweep_id(int'(cmt_best_rd_index), position)];
      end
    end else begin
      vpu_best_rd_data <= random_word();
    end
  end

  // The leg controller runs passes of its own in these states
  function automatic bit leg_decoding();
    return leg_state == L_IDLE || leg_state == L_DECODE || leg_state == L_CAPTURE;
  endfunction

  // --------------------------------------------------------------------------
  // Scheduler: OUTPUT pass requests
  // --------------------------------------------------------------------------
  // The pass of the planned window ends with an abort. While the leg
  // controller decodes, passes of its own end too, some aborted, and the
  // commit unit must ignore them.
  initial
    forever begin
      @(posedge clk);
      sch_pass_done  <= 1'b0;
      sch_pass_abort <= 1'b0;
      sch_abort_code <= 4'($urandom);
      if (!rst_n) begin
        pass_pending <= 1'b0;
        pass_open <= 1'b0;
      end else begin
        if (cmt_pass_req) begin
          if (pass_pending) fail(where(), "one OUTPUT pass at a time", "a second request");
          pass_pending <= 1'b1;
          pass_open <= 1'b1;
          pass_delay <= pick(3, 40);
        end else if (pass_pending) begin
          if (pass_delay > 0) begin
            pass_delay <= pass_delay - 1;
          end else begin
            sch_pass_done <= 1'b1;
            pass_pending  <= 1'b0;
            if (window_abort) begin
              sch_pass_abort <= 1'b1;
              sch_abort_code <= 4'(job.abort_code);
            end
          end
        end else if (leg_decoding() && $urandom_range(99) < 5) begin
          sch_pass_done  <= 1'b1;
          sch_pass_abort <= 1'($urandom);
          n_stray_pass_ends++;
        end
        if (sch_pass_done) pass_open <= 1'b0;
        if ((pass_pending || pass_open) && !cmt_ctx_busy) begin
          fail(where(), "cmt_ctx_busy during the OUTPUT pass", "low");
        end
      end
    end

  // --------------------------------------------------------------------------
  // Result sink
  // --------------------------------------------------------------------------
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        m_res_tready <= 1'b0;
        beat_index   <= 0;
      end else begin
        if (m_res_tvalid && !m_res_tready) n_stall_cycles++;
        // Cycles from the summary to the first record beat, without a pass
        if (m_res_tvalid && beat_index == 0 && summary_timed) begin
          if (cycle - summary_cycle < record_latency_min)
            record_latency_min = cycle - summary_cycle;
          summary_timed = 1'b0;
        end
        if (m_res_tvalid && m_res_tready) begin
          logic [63:0] expected;
          bit          expected_last;
          last_progress <= cycle;
          if (records.size() == 0) begin
            fail(where(), "no result beat", $sformatf("%h", m_res_tdata));
          end
          expected = records[0].beats[beat_index];
          expected_last = beat_index == records[0].beats.size() - 1;
          if (m_res_tdata !== expected || m_res_tlast !== expected_last) begin
            fail($sformatf("%s, record beat %0d", where(), beat_index), $sformatf(
                 "%h last %0b", expected, expected_last), $sformatf(
                 "%h last %0b", m_res_tdata, m_res_tlast));
          end
          if (expected_last) begin
            summaries.push_back(records[0]);
            void'(records.pop_front());
            beat_index <= 0;
          end else begin
            beat_index <= beat_index + 1;
          end
        end
        m_res_tready <= int'($urandom_range(99)) < ready_pct;
      end
    end

  // Window summary pulses
  initial
    forever begin
      @(posedge clk);
      if (rst_n && cmt_win_done) begin
        if (summaries.size() == 0) fail(where(), "no cmt_win_done", "a pulse");
        if (cmt_win_converged !== summaries[0].converged || cmt_win_failed !== summaries[0].failed ||
          int'(cmt_win_legs) != summaries[0].legs || int'(cmt_win_iters) != summaries[0].iters ||
          cmt_win_osd !== summaries[0].osd) begin
          fail(where(), $sformatf(
               "summary conv %0b fail %0b legs %0d iters %0d osd %0d",
               summaries[0].converged,
               summaries[0].failed,
               summaries[0].legs,
               summaries[0].iters,
               summaries[0].osd
               ), $sformatf(
               "conv %0b fail %0b legs %0d iters %0d osd %0d",
               cmt_win_converged,
               cmt_win_failed,
               cmt_win_legs,
               cmt_win_iters,
               cmt_win_osd
               ));
        end
        void'(summaries.pop_front());
      end
    end

  // --------------------------------------------------------------------------
  // Host and leg controller
  // --------------------------------------------------------------------------
  task automatic start_job();
    job = jobs[job_index];
    host_job_start <= 1'b1;
    host_job_id <= 16'(job.id);
    host_job_dump <= job.dump;
    ctx_l_cm <= 9'(job.l_cm);
    new_table();
    window = 0;
    dump_reads = 0;
    leg_state <= L_DECODE;
    delay <= pick(1, 20);
    last_progress <= cycle;
  endtask

  task automatic send_summary();
    record_t record;
    logic [63:0] beat0;
    logic [63:0] beat2;
    int unsat;
    int legs;
    int iters;
    logic [LBP_LEG_W-1:0] found;
    logic [LBP_WEIGHT_W-1:0] weight;
    logic [2:0] osd;

    legs   = pick(1, 16);
    iters  = pick(0, 4095);
    found  = LBP_LEG_W'(pick(0, legs));
    unsat  = ($urandom_range(1) == 0) ? 0 : pick(1, 2047);
    weight = LBP_WEIGHT_W'(pick(-(1 << 19), (1 << 19) - 1));
    // The leg controller gives no outcome with an error summary
    osd    = window_error ? 3'd0 : 3'(pick(0, 4));

    leg_win_done <= 1'b1;
    summary_cycle = cycle + 1;
    summary_timed = !window_error && !window_pass;
    leg_win_index <= 16'(window);
    leg_win_last <= window_last;
    leg_win_error <= window_error;
    leg_win_err_code <= window_error ? 4'(job.error_code) : 4'($urandom);
    leg_win_legs <= 5'(legs);
    leg_win_iters <= 12'(iters);
    leg_win_osd <= osd;
    sel_found <= found;
    sel_best_unsat <= 11'(unsat);
    sel_best_weight <= weight;

    beat0 = '0;
    beat2 = '0;
    beat0[LBP_REC_JOB_LSB+:16] = 16'(job.id);
    beat0[LBP_REC_WIN_LSB+:16] = 16'(window);
    if (window_error || window_abort) begin
      // An aborted OUTPUT pass replaces the window's record by the error record
      beat0[LBP_REC_ERR_BIT] = 1'b1;
      beat0[LBP_REC_LAST_BIT] = 1'b1;
      beat2[LBP_REC_CODE_LSB+:4] = 4'(window_error ? job.error_code : job.abort_code);
      record.beats = '{beat0, 64'd0, beat2};
      record.converged = 1'b0;
      record.failed = 1'b0;
      record.legs = 0;
      record.iters = 0;
      record.osd = 3'd0;
      n_error++;
      if (window_abort) n_abort++;
      if (window_abort && osd != 3'd0) n_osd_dropped++;
    end else begin
      beat0[LBP_REC_CONV_BIT] = unsat == 0;
      beat0[LBP_REC_FAIL_BIT] = unsat != 0;
      beat0[LBP_REC_LAST_BIT] = window_last;
      beat0[LBP_REC_DUMP_BIT] = job.dump;
      beat0[LBP_REC_OSD_LSB+:3] = osd;
      beat0[LBP_REC_LEGS_LSB+:5] = 5'(legs);
      beat0[LBP_REC_ITER_LSB+:12] = 12'(iters);
      beat2[LBP_REC_WGT_LSB+:20] = weight;
      beat2[LBP_REC_UNSAT_LSB+:11] = 11'(unsat);
      beat2[LBP_REC_SOLS_LSB+:5] = found;
      record.beats = '{beat0, expected_flips(window_last), beat2};
      if (job.dump) begin
        for (int index = 0; index < STEPS; index++) record.beats.push_back(best_bits[index*64+:64]);
        n_dump_records++;
      end
      if (window_last && expected_flips(1'b1) != expected_flips(1'b0)) n_last_flag_differs++;
      record.converged = unsat == 0;
      record.failed = unsat != 0;
      record.legs = legs;
      record.iters = iters;
      record.osd = osd;
      n_osd_codes[osd]++;
      if (unsat == 0) n_converged++;
      else n_failed++;
    end
    if (window_error && u_dut.cmt_rec_state_q != 2'd0) n_error_behind_record++;
    records.push_back(record);
  endtask

  initial
    forever begin
      @(posedge clk);
      host_job_start <= 1'b0;
      leg_win_done   <= 1'b0;
      if (!rst_n) begin
        // The first job starts in the first cycle after the reset ends
        leg_state <= L_IDLE;
        if (jobs.size() != 0) start_job();
      end else begin
        if (host_job_start && !reset_seen) n_first_cycle_starts++;
        // Reads and releases of the current window
        if (cmt_pass_req) begin
          if (!window_pass || pass_seen)
            fail(where(), $sformatf("OUTPUT pass %0b", window_pass), "a request");
          pass_seen = 1'b1;
          n_pass++;
        end
        if (cmt_obs_rd && abort_seen)
          fail(where(), "no sweep step after the aborted pass", "a step");
        // A step is read in the cycle of its best-bit read
        if (cmt_obs_rd) begin
          if (int'(cmt_obs_step) != obs_reads || window_error) begin
            fail(where(), $sformatf("observable step %0d", obs_reads), $sformatf(
                 "step %0d", cmt_obs_step));
          end
          if (!cmt_best_rd || cmt_best_rd_dump || int'(cmt_best_rd_index) != obs_reads) begin
            fail(where(), $sformatf("best read %0d in sweep order", obs_reads), $sformatf(
                 "read %0b dump %0b index %0d", cmt_best_rd, cmt_best_rd_dump, cmt_best_rd_index));
          end
          obs_reads++;
        end
        if (sch_pass_done && pass_seen && !pass_done_seen && sch_pass_abort) begin
          abort_seen = 1'b1;
          if (obs_reads < STEPS) n_abort_mid_sweep++;
          else n_abort_after_sweep++;
        end
        if (sch_pass_done) pass_done_seen = 1'b1;
        // Dump reads of a record may still run when an error summary arrives
        if (cmt_best_rd && cmt_best_rd_dump) begin
          if (!job.dump || int'(cmt_best_rd_index) != dump_reads % STEPS) begin
            fail(where(), $sformatf("dump read %0d (dump %0b)", dump_reads % STEPS, job.dump),
                 $sformatf("read %0d", cmt_best_rd_index));
          end
          dump_reads++;
        end
        if (cmt_win_release) begin
          if (release_seen) fail(where(), "one release", "a second one");
          release_seen = 1'b1;
          if (!window_error && !window_abort) begin
            if (obs_reads != STEPS) begin
              fail(where(), $sformatf("%0d sweep steps before release", STEPS), $sformatf(
                   "%0d", obs_reads));
            end
            if (window_pass && !pass_done_seen) fail(where(), "release after the pass", "before");
            if (cmt_fold_apply != window_pass) begin
              fail(where(), $sformatf("fold apply %0b", window_pass), $sformatf(
                   "%0b", cmt_fold_apply));
            end
          end else begin
            if (!cmt_job_done || cmt_fold_apply) begin
              fail(where(), "error window released with the job end and no fold", $sformatf(
                   "job done %0b fold %0b", cmt_job_done, cmt_fold_apply));
            end
            if (window_abort && !abort_seen)
              fail(where(), "release after the aborted pass", "before");
          end
        end

        case (leg_state)
          L_IDLE: begin
            if (job_index < jobs.size()) begin
              if (delay > 0) begin
                delay <= delay - 1;
              end else begin
                start_job();
              end
            end else begin
              host_job_id   <= 16'($urandom);
              host_job_dump <= 1'($urandom);
            end
          end

          L_DECODE: begin
            if (delay > 0) begin
              delay <= delay - 1;
            end else begin
              window_error = window == job.error_win;
              window_last  = window == job.windows - 1;
              window_pass  = !window_error && !window_last && job.l_cm != 0;
              window_abort = window_pass && window == job.abort_win;
              if (!window_error && window_last) n_pass_skip_last++;
              if (!window_error && !window_last && job.l_cm == 0) n_pass_skip_lcm++;
              if (window_error) begin
                pass_seen = 1'b0;
                pass_done_seen = 1'b0;
                abort_seen = 1'b0;
                obs_reads = 0;
                release_seen = 1'b0;
                send_summary();
                leg_state <= L_JOB_END;
              end else begin
                leg_state <= L_CAPTURE;
              end
            end
          end

          // The capture waits while the previous record may still be read
          L_CAPTURE: begin
            if (!cmt_dump_busy) begin
              new_solution();
              delay <= pick(0, 12);
              leg_state <= L_FINISH;
            end
          end

          L_FINISH: begin
            if (delay > 0) begin
              delay <= delay - 1;
            end else begin
              pass_seen = 1'b0;
              pass_done_seen = 1'b0;
              abort_seen = 1'b0;
              obs_reads = 0;
              release_seen = 1'b0;
              send_summary();
              leg_state <= window_abort ? L_JOB_END : L_RELEASE;
            end
          end

          L_RELEASE: begin
            if (cmt_win_release) begin
              last_progress <= cycle;
              if (window_last) begin
                leg_state <= L_JOB_END;
              end else begin
                window++;
                delay <= ($urandom_range(2) == 0) ? 0 : pick(1, 30);
                leg_state <= L_DECODE;
              end
            end
          end

          L_JOB_END: begin
            if (cmt_job_done) begin
              bit job_error;
              int job_code;
              int dumps;
              if (records.size() != 0 || summaries.size() != 0) begin
                fail(where(), "job end after its last record", $sformatf(
                     "%0d records outstanding", records.size()));
              end
              job_error = window_error || window_abort;
              job_code  = window_error ? job.error_code : window_abort ? job.abort_code : 0;
              if (cmt_job_error != job_error || (job_error && int'(cmt_job_err_code) != job_code)) begin
                fail(where(), $sformatf("job end error %0b code %0d", job_error, job_code),
                     $sformatf("error %0b code %0d", cmt_job_error, cmt_job_err_code));
              end
              dumps = STEPS * (job_error ? window : window + 1);
              if (job.dump && dump_reads != dumps) begin
                fail(where(), $sformatf("%0d dump reads", dumps), $sformatf("%0d", dump_reads));
              end
              if (!release_seen) fail(where(), "a release of the last window", "none");
              n_jobs_done++;
              job_index++;
              last_progress <= cycle;
              delay <= pick(0, 6);
              leg_state <= L_IDLE;
            end
          end
          default: ;
        endcase

        if (cmt_job_done && leg_state != L_JOB_END) fail(where(), "no job end", "cmt_job_done");
      end
    end

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  function automatic void plan_jobs(input int count);
    jobs.delete();
    for (int index = 0; index < count; index++) begin
      job_t plan;
      plan.id = int'($urandom_range(65535));
      plan.dump = 1'($urandom);
      plan.windows = ($urandom_range(3) == 0) ? 1 : pick(2, 6);
      plan.error_win = ($urandom_range(3) == 0) ? pick(0, plan.windows - 1) : -1;
      plan.error_code = pick(1, 3);
      plan.l_cm = ($urandom_range(3) == 0) ? 0 : pick(1, 300);
      // A conflict or watchdog in the OUTPUT pass of a window before the last
      plan.abort_win = -1;
      plan.abort_code = pick(1, 2);
      if (plan.windows > 1 && plan.l_cm != 0 && $urandom_range(2) == 0) begin
        plan.abort_win = pick(0, plan.windows - 2);
        if (plan.error_win >= 0 && plan.error_win <= plan.abort_win) plan.abort_win = -1;
      end
      plan.all_commit = $urandom_range(5) == 0;
      plan.no_commit  = !plan.all_commit && $urandom_range(5) == 0;
      jobs.push_back(plan);
    end
    job_index = 0;
  endfunction

  // The next jobs are planned while the unit is in reset
  task automatic apply_reset(input int count);
    @(negedge clk);
    rst_n = 1'b0;
    n_resets++;
    records.delete();
    summaries.delete();
    plan_jobs(count);
    repeat (pick(1, 4)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin : p_main
    static int ready_rates[PHASES] = '{100, 50, 10, 90, 30, 0};
    seed_name = lbp_seed_name();
    process::self().srandom(lbp_seed_from_name(seed_name));
    $display("seed name %s, seed %08h", seed_name, lbp_seed_from_name(seed_name));

    for (phase = 0; phase < PHASES; phase++) begin
      ready_pct = ready_rates[phase];
      if (ready_pct == 0) ready_pct = 3;
      apply_reset(JOBS_PER_PHASE);
      running = 1'b1;
      last_progress = cycle;

      // A reset in mid-traffic abandons the rest of this phase
      if (phase == 3) begin
        repeat (pick(300, 1500)) @(negedge clk);
        $display("phase %0d: reset in mid-traffic after %0d jobs", phase, job_index);
        running = 1'b0;
        continue;
      end

      wait (job_index == jobs.size());
      running = 1'b0;
      $display("phase %0d: %0d jobs, TREADY rate %0d%%", phase, jobs.size(), ready_pct);
    end

    // A clean job after the last reset
    apply_reset(3);
    running = 1'b1;
    wait (job_index == jobs.size());

    if (n_converged == 0 || n_failed == 0 || n_error == 0) begin
      fail("record mix", "converged, failed and error records", $sformatf(
           "%0d, %0d, %0d", n_converged, n_failed, n_error));
    end
    if (n_dump_records == 0) fail("dump jobs", "records with dumps", "0");
    foreach (n_osd_codes[code]) begin
      if (n_osd_codes[code] == 0) fail("outcome mix", $sformatf("records with OSD %0d", code), "0");
    end
    if (n_osd_dropped == 0) fail("outcome of an aborted OUTPUT pass", "dropped outcomes", "0");
    if (n_pass == 0 || n_pass_skip_last == 0 || n_pass_skip_lcm == 0) begin
      fail("OUTPUT pass rules", "passes and both skips", $sformatf(
           "%0d passes, %0d last, %0d L_CM zero", n_pass, n_pass_skip_last, n_pass_skip_lcm));
    end
    if (n_last_flag_differs == 0) begin
      fail("last-window rule", "a last window whose flips depend on it", "0");
    end
    if (n_stall_cycles == 0) fail("backpressure", "stalled result cycles", "0");
    if (n_first_cycle_starts != n_resets) begin
      fail("resets", $sformatf("%0d job starts in the first cycle after reset", n_resets),
           $sformatf("%0d", n_first_cycle_starts));
    end
    if (n_error_behind_record == 0) begin
      fail("error windows", "an error summary while a record leaves", "0");
    end
    if (n_abort_mid_sweep == 0 || n_abort_after_sweep == 0 || n_stray_pass_ends == 0) begin
      fail("aborted OUTPUT passes", "aborts during and after the sweep, and stray pass ends",
           $sformatf("%0d, %0d, %0d", n_abort_mid_sweep, n_abort_after_sweep, n_stray_pass_ends));
    end

    $display("records: %0d converged, %0d failed, %0d error, %0d with dump", n_converged, n_failed,
             n_error, n_dump_records);
    $display("OUTPUT passes %0d, skipped on last %0d, skipped on L_CM 0 %0d", n_pass,
             n_pass_skip_last, n_pass_skip_lcm);
    $display("aborted OUTPUT passes %0d (%0d during the sweep, %0d after), stray pass ends %0d",
             n_abort, n_abort_mid_sweep, n_abort_after_sweep, n_stray_pass_ends);
    $display("shortest time from a summary to its first record beat %0d cycles (%0d steps)",
             record_latency_min, STEPS);
    $display("stall cycles %0d, last windows with a differing flip word %0d, resets %0d",
             n_stall_cycles, n_last_flag_differs, n_resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
