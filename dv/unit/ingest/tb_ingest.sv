// ============================================================================
// tb_ingest.sv : unit testbench for lbp_ingest
// ============================================================================

`include "lbp_seed.svh"

module tb_ingest;

  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 1_500_000;
  localparam int STALL_CYCLES = 20_000;
  localparam int RD_CHOICES = 7;
  localparam int RD_LIST[RD_CHOICES] = '{1, 63, 64, 65, 100, 128, 256};
  localparam int ROUNDS = 12;

  // Leg controller and commit model states
  localparam int DEC_IDLE = 0;
  localparam int DEC_WAIT = 1;
  localparam int DEC_BUSY = 2;
  localparam int DEC_FINISH = 3;
  localparam int DEC_END = 4;

  typedef enum int {
    FRAME_NONE,
    FRAME_MISSING_TLAST,
    FRAME_EXTRA_TLAST,
    FRAME_TUSER_MID,
    FRAME_EXTRA_TUSER,
    FRAME_MISSING_TUSER,
    FRAME_FIRST_TLAST,
    FRAME_GARBAGE,
    FRAME_KINDS
  } frame_e;

  typedef enum int {
    END_NORMAL,
    END_FRAMING,
    END_ENGINE
  } end_e;

  typedef struct {
    logic [63:0] data;
    bit          user;
    bit          last;
  } beat_t;

  typedef struct {
    int     r_d;
    int     w;
    int     c;
    int     nw;
    int     engine_win;
    frame_e frame;
    int     start;
    int     offered;
    end_e   end_kind;
    int     complete_min;
    int     complete_max;
  } job_t;

  typedef struct {
    string  name;
    int     jobs_min;
    int     jobs_max;
    int     frame_pct;
    frame_e frame_only;
    int     engine_pct;
    int     valid_pct;
    int     take_delay_max;
    int     decode_min;
    int     decode_max;
    int     start_delay_min;
    int     start_delay_max;
    int     reset_at;
    int     rd_fixed;
    bit     one_beat;
    int     nw_max;
    int     restart_pct;
  } knobs_t;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                  clk;
  // The testbench drives the reset that the checker samples asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic                  rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic                  s_syn_tvalid = 1'b0;
  logic                  s_syn_tready;
  logic [          63:0] s_syn_tdata = '0;
  logic                  s_syn_tuser = 1'b0;
  logic                  s_syn_tlast = 1'b0;
  logic                  host_job_start = 1'b0;
  logic [          15:0] host_job_windows = '0;
  logic [          10:0] ctx_r_d = '0;
  logic [           7:0] ctx_w = '0;
  logic [           7:0] ctx_c = '0;
  logic                  leg_win_take = 1'b0;
  logic                  leg_take_ready;
  logic                  leg_take_error;
  logic                  host_swap_pending;
  logic                  host_job_running;
  logic                  ctx_geom_match;
  logic                  cmt_win_release = 1'b0;
  logic                  cmt_fold_apply = 1'b0;
  logic [LBP_CHECKS-1:0] chk_fold = '0;
  logic                  cmt_job_done = 1'b0;
  logic                  cmt_job_error = 1'b0;
  logic                  ing_win_ready;
  logic [          15:0] ing_win_index;
  logic                  ing_win_last;
  logic                  ing_win_error;
  logic [LBP_CHECKS-1:0] ing_syndrome;
  logic                  ing_win_complete;
  logic [          31:0] ing_win_age;
  logic                  ing_in_stall;
  logic [           6:0] ing_backlog;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  lbp_ingest u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_syn_tvalid    (s_syn_tvalid),
      .s_syn_tready    (s_syn_tready),
      .s_syn_tdata     (s_syn_tdata),
      .s_syn_tuser     (s_syn_tuser),
      .s_syn_tlast     (s_syn_tlast),
      .host_job_start  (host_job_start),
      .host_job_windows(host_job_windows),
      .ctx_r_d         (ctx_r_d),
      .ctx_w           (ctx_w),
      .ctx_c           (ctx_c),
      .leg_take_ready  (leg_take_ready),
      .leg_take_error  (leg_take_error),
      .host_swap_pending(host_swap_pending),
      .host_job_running(host_job_running),
      .ctx_geom_match  (ctx_geom_match),
      .cmt_win_release (cmt_win_release),
      .cmt_fold_apply  (cmt_fold_apply),
      .chk_fold        (chk_fold),
      .cmt_job_done    (cmt_job_done),
      .cmt_job_error   (cmt_job_error),
      .ing_win_ready   (ing_win_ready),
      .ing_win_index   (ing_win_index),
      .ing_win_last    (ing_win_last),
      .ing_win_error   (ing_win_error),
      .ing_syndrome    (ing_syndrome),
      .ing_win_complete(ing_win_complete),
      .ing_win_age     (ing_win_age),
      .ing_in_stall    (ing_in_stall),
      .ing_backlog     (ing_backlog)
  );

  bind lbp_ingest lbp_ingest_checker #(
      .CHECKS    (LBP_CHECKS),
      .RING_BEATS(LBP_RING_BEATS)
  ) u_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_syn_tvalid    (s_syn_tvalid),
      .s_syn_tready    (s_syn_tready),
      .s_syn_tdata     (s_syn_tdata),
      .s_syn_tuser     (s_syn_tuser),
      .s_syn_tlast     (s_syn_tlast),
      .host_job_start  (host_job_start),
      .host_job_windows(host_job_windows),
      .ctx_r_d         (ctx_r_d),
      .ctx_w           (ctx_w),
      .ctx_c           (ctx_c),
      .leg_win_take    (leg_win_take),
      .cmt_win_release (cmt_win_release),
      .cmt_job_done    (cmt_job_done),
      .ing_win_ready   (ing_win_ready),
      .ing_win_index   (ing_win_index),
      .ing_win_last    (ing_win_last),
      .ing_win_error   (ing_win_error),
      .ing_syndrome    (ing_syndrome),
      .ing_win_complete(ing_win_complete),
      .ing_in_stall    (ing_in_stall),
      .ing_backlog     (ing_backlog),
      .ring_wr_ptr     (ing_wr_ptr_q),
      .ring_tail       (ing_tail_q),
      .ring_tail_next  (ing_tail_next),
      .ring_rd_ptr     (ing_rd_ptr_q),
      .ring_read       (ing_rd_go_rr),
      .ring_rd_data    (ing_ring_data_aw)
  );

  // --------------------------------------------------------------------------
  // Scenario state
  // --------------------------------------------------------------------------
  beat_t                   stream                        [          $];
  job_t                    jobs                          [          $];
  logic   [LBP_CHECKS-1:0] expected_raw                  [int];
  int                      runnable;
  knobs_t                  knobs;
  string                   seed_name;
  int                      cycle;

  // Coverage
  int                      full_stall_cycles;
  int                      stall_cycles;
  int                      fold_races;
  int                      folds_applied;
  int                      first_cycle_accepts;
  int                      resets;
  int                      windows_checked;
  int                      error_windows;
  int                      engine_ends;
  int                      frame_hits                    [FRAME_KINDS];
  int                      rd_hits                       [ RD_CHOICES];
  int                      lost_tlast_followers;
  int                      first_tlast_followers;
  int                      restarts_in_flight;
  int                      ready_latency_min = 1_000_000;
  int                      age_min = 1_000_000;
  int                      ages_checked;
  int                      ages_waited;

  // The ingest forms the take from the leg controller's state terms and the
  // swap request. A clean window is taken through the READY term and one
  // with a framing error through the PREP term. Between takes, even cycles
  // hold both terms up against a swap request and odd cycles hold them low
  // with the swap request off.
  assign leg_take_ready    = leg_win_take ? !ing_win_error : !cycle[0];
  assign leg_take_error    = leg_win_take ? ing_win_error : !cycle[0];
  assign host_swap_pending = 1'b1;
  assign host_job_running  = leg_win_take | cycle[0];
  assign ctx_geom_match    = !(leg_win_take | cycle[0]);

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int beats_per_round(input int r_d);
    return (r_d + 63) / 64;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [LBP_CHECKS-1:0] random_checks(input int bits);
    logic [LBP_CHECKS-1:0] value;
    value = '0;
    for (int index = 0; index < bits; index++) value[index] = 1'($urandom);
    return value;
  endfunction

  function automatic string frame_name(input int kind);
    case (kind)
      FRAME_MISSING_TLAST: return "missing_tlast";
      FRAME_EXTRA_TLAST:   return "extra_tlast";
      FRAME_TUSER_MID:     return "tuser_mid";
      FRAME_EXTRA_TUSER:   return "extra_tuser";
      FRAME_MISSING_TUSER: return "missing_tuser";
      FRAME_FIRST_TLAST:   return "first_tlast";
      FRAME_GARBAGE:       return "garbage";
      default:             return "none";
    endcase
  endfunction

  function automatic int pick(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic fail(input string stimulus, input string expected, input string seen);
    $display("TEST FAILED: seed %s, %s, expected %s, seen %s", seed_name, stimulus, expected, seen);
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && ing_in_stall) stall_cycles <= stall_cycles + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      fail("cycle watchdog", $sformatf("finish within %0d cycles", WATCHDOG_CYCLES), "timeout");
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus generation
  // --------------------------------------------------------------------------
  function automatic void pick_geometry(ref job_t job);
    int beats;
    int w_max;
    job.r_d = (knobs.rd_fixed != 0) ? knobs.rd_fixed : RD_LIST[$urandom_range(RD_CHOICES-1)];
    if (knobs.one_beat) job.r_d = RD_LIST[$urandom_range(2)];
    for (int index = 0; index < RD_CHOICES; index++) begin
      if (RD_LIST[index] == job.r_d) rd_hits[index]++;
    end
    beats = beats_per_round(job.r_d);
    w_max = LBP_CHECKS / job.r_d;
    if (w_max > LBP_WINDOW_BEATS / beats) w_max = LBP_WINDOW_BEATS / beats;
    job.w  = pick(1, w_max);
    job.c  = pick(1, job.w);
    job.nw = ($urandom_range(7) == 0) ? 1 : pick(2, knobs.nw_max);
  endfunction

  function automatic void append_job(ref job_t job, input bit last_job);
    int    beats;
    int    total;
    int    first;
    int    cut;
    int    place;
    frame_e kind;
    beats = beats_per_round(job.r_d);
    total = ((job.nw - 1) * job.c + job.w) * beats;
    first = stream.size();

    for (int index = 0; index < total; index++) begin
      beat_t beat;
      beat.data = random_word();
      beat.user = index == 0;
      beat.last = (index % beats) == beats - 1;
      stream.push_back(beat);
    end

    // Framing fault
    kind = FRAME_NONE;
    if (int'($urandom_range(99)) < knobs.frame_pct) begin
      kind = (knobs.frame_only != FRAME_NONE) ? knobs.frame_only :
          frame_e'(pick(int'(FRAME_MISSING_TLAST), int'(FRAME_GARBAGE)));
    end
    if (kind == FRAME_EXTRA_TLAST && beats == 1) kind = FRAME_MISSING_TLAST;
    if ((kind == FRAME_TUSER_MID || kind == FRAME_EXTRA_TUSER) && total == 1) begin
      kind = FRAME_MISSING_TLAST;
    end
    if (kind == FRAME_TUSER_MID && last_job) kind = FRAME_EXTRA_TUSER;
    job.frame = kind;

    case (kind)
      FRAME_MISSING_TLAST: begin
        place = pick(0, total / beats - 1) * beats + beats - 1;
        stream[first+place].last = 1'b0;
      end
      FRAME_EXTRA_TLAST: begin
        place = pick(0, total / beats - 1) * beats + pick(0, beats - 2);
        stream[first+place].last = 1'b1;
      end
      FRAME_TUSER_MID: begin
        cut = pick(1, total - 1);
        while (stream.size() > first + cut) void'(stream.pop_back());
      end
      FRAME_EXTRA_TUSER: begin
        place = pick(1, total - 1);
        stream[first+place].user = 1'b1;
      end
      FRAME_MISSING_TUSER: begin
        stream[first].user = 1'b0;
      end
      FRAME_FIRST_TLAST: begin
        stream[first].last = ~stream[first].last;
      end
      FRAME_GARBAGE: begin
        repeat (pick(
            1, 5
        )) begin
          beat_t beat;
          beat.data = random_word();
          beat.user = 1'b0;
          beat.last = 1'($urandom);
          stream.push_back(beat);
        end
      end
      default: ;
    endcase
    if (kind != FRAME_NONE) frame_hits[kind]++;

    job.engine_win = (int'($urandom_range(99)) < knobs.engine_pct) ? pick(0, job.nw - 1) : -1;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model of the stream rules
  // --------------------------------------------------------------------------
  // Each job reads its beats in order from where the previous one left off.
  // After an error the next job starts at the next TUSER beat. A faulty beat
  // belongs to the failed job unless it is a TUSER beat after the first, so
  // the search starts past a faulty first beat and at a faulty later one.
  function automatic void run_model();
    int pos;
    bit discard;
    pos = 0;
    discard = 1'b0;
    runnable = 0;
    expected_raw.delete();

    for (int job_index = 0; job_index < jobs.size(); job_index++) begin
      int beats;
      int total;
      int error_at;
      int error_win;
      int normal;
      bit short_stream;

      if (discard) begin
        while (pos < stream.size() && !stream[pos].user) pos++;
      end
      if (pos >= stream.size()) break;
      jobs[job_index].start = pos;

      beats = beats_per_round(jobs[job_index].r_d);
      total = ((jobs[job_index].nw - 1) * jobs[job_index].c + jobs[job_index].w) * beats;
      error_at = -1;
      short_stream = 1'b0;
      for (int index = 0; index < total; index++) begin
        if (pos + index >= stream.size()) begin
          short_stream = 1'b1;
          break;
        end
        if (stream[pos+index].user != (index == 0) ||
            stream[pos+index].last != ((index % beats) == beats - 1)) begin
          error_at = index;
          break;
        end
      end
      if (short_stream) break;

      // First window that holds the faulty beat
      error_win = -1;
      if (error_at >= 0) begin
        error_win = 0;
        while ((error_win * jobs[job_index].c + jobs[job_index].w) * beats <= error_at) begin
          error_win++;
        end
      end
      normal = (error_at >= 0) ? error_win : jobs[job_index].nw;

      if (jobs[job_index].engine_win >= 0 && jobs[job_index].engine_win < normal) begin
        jobs[job_index].end_kind = END_ENGINE;
        jobs[job_index].offered = jobs[job_index].engine_win + 1;
        jobs[job_index].complete_min = jobs[job_index].engine_win + 1;
        jobs[job_index].complete_max = jobs[job_index].engine_win + 2;
        if (jobs[job_index].complete_max > normal) jobs[job_index].complete_max = normal;
        discard = 1'b1;
        pos = pos + 1;
      end else if (error_at >= 0) begin
        jobs[job_index].end_kind = END_FRAMING;
        jobs[job_index].offered = error_win + 1;
        jobs[job_index].complete_min = error_win;
        jobs[job_index].complete_max = error_win;
        discard = 1'b1;
        pos = pos + error_at;
        if (error_at == 0) pos++;
      end else begin
        jobs[job_index].end_kind = END_NORMAL;
        jobs[job_index].offered = jobs[job_index].nw;
        jobs[job_index].complete_min = jobs[job_index].nw;
        jobs[job_index].complete_max = jobs[job_index].nw;
        discard = 1'b0;
      end

      // Window syndromes before any fold
      for (int window = 0; window < normal && window < jobs[job_index].nw; window++) begin
        logic [LBP_CHECKS-1:0] raw;
        raw = '0;
        for (int round = 0; round < jobs[job_index].w; round++) begin
          for (int detector = 0; detector < jobs[job_index].r_d; detector++) begin
            int beat_index;
            beat_index = jobs[job_index].start +
                (window * jobs[job_index].c + round) * beats + detector / 64;
            raw[round*jobs[job_index].r_d+detector] = stream[beat_index].data[detector%64];
          end
        end
        expected_raw[job_index*65536+window] = raw;
      end

      if (jobs[job_index].end_kind == END_NORMAL) pos = pos + total;
      runnable = job_index + 1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // One scenario
  // --------------------------------------------------------------------------
  task automatic run_scenario(input knobs_t scenario);
    int    job_count;
    int    sent;
    bit    presenting;
    int    since_reset;
    int    scenario_cycle;
    int    last_progress;
    // Host
    bit    host_running;
    int    host_wait;
    int    next_job;
    int    current;
    // Decoder
    int    decoder_state;
    int    expected_win;
    int    wait_left;
    int    busy_left;
    int    finish_left;
    bit    check_ready_low;
    bit    taken_error;
    bit    taken_last;
    logic  [LBP_CHECKS-1:0] previous_fold;
    int    completes;
    bit    ready_seen;
    int    accept_cycle [int];
    int    release_cycle [int];
    int    limit;

    knobs = scenario;
    stream.delete();
    jobs.delete();
    job_count = pick(knobs.jobs_min, knobs.jobs_max);
    for (int index = 0; index < job_count; index++) begin
      job_t job;
      pick_geometry(job);
      append_job(job, index == job_count - 1);
      jobs.push_back(job);
    end
    run_model();
    if (runnable == 0) begin
      fail($sformatf("scenario %s", knobs.name), "at least one runnable job", "none");
    end

    // Lost TLAST at R_d = 128: the job after it must be read from its own
    // first beat, so it decodes normally unless it has its own fault.
    if (knobs.rd_fixed == 128 && knobs.frame_only == FRAME_MISSING_TLAST) begin
      for (int index = 0; index + 1 < runnable; index++) begin
        if (jobs[index].frame == FRAME_MISSING_TLAST && jobs[index + 1].frame == FRAME_NONE &&
            jobs[index + 1].engine_win < 0) begin
          lost_tlast_followers++;
          if (jobs[index+1].end_kind != END_NORMAL) begin
            fail($sformatf("scenario %s model, job %0d", knobs.name, index + 1),
                 "a clean job after a lost TLAST", "an error ending");
          end
        end
      end
    end

    // Faulty first beat of one-beat rounds: that beat carries TUSER but
    // belongs to the failed job, so the next job still starts at its own.
    if (knobs.one_beat && knobs.frame_only == FRAME_FIRST_TLAST) begin
      for (int index = 0; index + 1 < runnable; index++) begin
        if (jobs[index].frame == FRAME_FIRST_TLAST && jobs[index + 1].frame == FRAME_NONE &&
            jobs[index + 1].engine_win < 0) begin
          first_tlast_followers++;
          if (jobs[index+1].end_kind != END_NORMAL) begin
            fail($sformatf("scenario %s model, job %0d", knobs.name, index + 1),
                 "a clean job after a first beat without TLAST", "an error ending");
          end
        end
      end
    end

    // Reset, with a beat offered during reset and in the first cycle after.
    // The reset clears a stall flag that the edge before it set, so that
    // flag is counted here.
    @(negedge clk);
    if (rst_n && ing_in_stall) stall_cycles++;
    rst_n = 1'b0;
    resets++;
    s_syn_tvalid = 1'b1;
    s_syn_tdata = stream[0].data;
    s_syn_tuser = stream[0].user;
    s_syn_tlast = stream[0].last;
    host_job_start = 1'b0;
    leg_win_take = 1'b0;
    cmt_win_release = 1'b0;
    cmt_fold_apply = 1'b0;
    cmt_job_done = 1'b0;
    cmt_job_error = 1'b0;
    repeat (pick(
        1, 4
    )) begin
      @(negedge clk);
      #1;
      if (s_syn_tready) fail($sformatf("scenario %s reset", knobs.name), "TREADY low", "high");
    end
    @(negedge clk);
    rst_n = 1'b1;

    sent = 0;
    presenting = 1'b1;
    since_reset = 0;
    scenario_cycle = 0;
    last_progress = 0;
    host_running = 1'b0;
    host_wait = pick(knobs.start_delay_min, knobs.start_delay_max);
    next_job = 0;
    current = -1;
    decoder_state = DEC_IDLE;
    expected_win = 0;
    wait_left = 0;
    busy_left = 0;
    finish_left = 0;
    check_ready_low = 1'b0;
    taken_error = 1'b0;
    taken_last = 1'b0;
    previous_fold = '0;
    completes = 0;
    ready_seen = 1'b0;

    forever begin
      #1;

      // ----------------------------------------------------------------------
      // Mid-traffic reset ends the scenario here
      // ----------------------------------------------------------------------
      if (knobs.reset_at != 0 && scenario_cycle == knobs.reset_at) begin
        host_job_start = 1'b0;
        leg_win_take = 1'b0;
        cmt_win_release = 1'b0;
        cmt_fold_apply = 1'b0;
        cmt_job_done = 1'b0;
        cmt_job_error = 1'b0;
        $display("scenario %s: reset at cycle %0d with %0d beats sent, job %0d", knobs.name,
                 scenario_cycle, sent, current);
        return;
      end

      // ----------------------------------------------------------------------
      // Checks on the state left by the last edge
      // ----------------------------------------------------------------------
      if (check_ready_low && ing_win_ready) begin
        fail($sformatf("scenario %s, job %0d window %0d taken", knobs.name, current, expected_win),
             "ing_win_ready low after the take", "high");
      end
      check_ready_low = 1'b0;

      // Age of the window's last beat, counted from its acceptance on the
      // port, whatever time it then spent in the ring
      if (ing_win_complete) begin
        int last_beat;
        int age;
        int blocker;
        last_beat = jobs[current].start + ((completes * jobs[current].c + jobs[current].w) *
            beats_per_round(jobs[current].r_d)) - 1;
        if (!accept_cycle.exists(last_beat)) begin
          fail($sformatf("scenario %s, job %0d window %0d", knobs.name, current, completes),
               "no complete pulse before the last beat is accepted", "a pulse");
        end
        age = scenario_cycle - accept_cycle[last_beat];
        if (int'(ing_win_age) != age) begin
          fail($sformatf("scenario %s, job %0d window %0d", knobs.name, current, completes),
               $sformatf("ing_win_age %0d", age), $sformatf("%0d", ing_win_age));
        end
        if (age < age_min) age_min = age;
        // Both buffers were busy: the beat came in before the window two
        // places earlier was released
        blocker = completes - 2;
        if (blocker >= 0 && release_cycle.exists(blocker)) begin
          if (accept_cycle[last_beat] < release_cycle[blocker]) ages_waited++;
        end
        ages_checked++;
      end
      if (ing_win_complete) completes++;

      // ----------------------------------------------------------------------
      // Syndrome source
      // ----------------------------------------------------------------------
      if (!presenting && sent < stream.size() && int'($urandom_range(99)) < knobs.valid_pct) begin
        presenting = 1'b1;
      end
      s_syn_tvalid = presenting;
      if (presenting) begin
        s_syn_tdata = stream[sent].data;
        s_syn_tuser = stream[sent].user;
        s_syn_tlast = stream[sent].last;
      end else begin
        s_syn_tdata = random_word();
        s_syn_tuser = 1'($urandom);
        s_syn_tlast = 1'($urandom);
      end
      if (since_reset == 0) begin
        if (!s_syn_tready) begin
          fail($sformatf("scenario %s, first cycle after reset", knobs.name), "TREADY high", "low");
        end
        first_cycle_accepts++;
      end
      if (presenting && !s_syn_tready && ing_backlog == 7'(LBP_RING_BEATS)) full_stall_cycles++;
      if (presenting && s_syn_tready) begin
        accept_cycle[sent] = scenario_cycle;
        sent++;
        presenting = 1'b0;
        last_progress = scenario_cycle;
      end

      // ----------------------------------------------------------------------
      // Leg controller and commit
      // ----------------------------------------------------------------------
      leg_win_take = 1'b0;
      cmt_win_release = 1'b0;
      cmt_fold_apply = 1'b0;
      cmt_job_done = 1'b0;
      cmt_job_error = 1'b0;
      chk_fold = random_checks(LBP_CHECKS);
      case (decoder_state)
        // Waiting for the next window
        DEC_WAIT: begin
          // Latency from the acceptance of the window's last beat to ready
          if (ing_win_ready && !ready_seen && jobs[current].end_kind != END_FRAMING) begin
            int last_beat;
            int latency;
            last_beat = jobs[current].start + ((expected_win * jobs[current].c + jobs[current].w) *
                beats_per_round(jobs[current].r_d)) - 1;
            latency = scenario_cycle - accept_cycle[last_beat];
            if (latency < ready_latency_min) ready_latency_min = latency;
            ready_seen = 1'b1;
          end
          if (ing_win_ready) begin
            if (wait_left > 0) begin
              wait_left--;
            end else begin
              logic  [LBP_CHECKS-1:0] expected;
              bit                     error_expected;
              bit                     last_expected;
              string                  stimulus;
              stimulus = $sformatf(
                  "scenario %s, job %0d (R_d %0d W %0d C %0d N_w %0d, fault %s, engine %0d)",
                  knobs.name,
                  current,
                  jobs[current].r_d,
                  jobs[current].w,
                  jobs[current].c,
                  jobs[current].nw,
                  frame_name(
                      jobs[current].frame
                  ),
                  jobs[current].engine_win
              );
              error_expected = jobs[current].end_kind == END_FRAMING &&
                  expected_win == jobs[current].offered - 1;
              last_expected = expected_win == jobs[current].nw - 1;
              if (expected_win >= jobs[current].offered) begin
                fail(stimulus, $sformatf("%0d windows", jobs[current].offered), $sformatf(
                     "window %0d offered", ing_win_index));
              end
              if (int'(ing_win_index) != expected_win) begin
                fail(stimulus, $sformatf("window index %0d", expected_win), $sformatf(
                     "%0d", ing_win_index));
              end
              if (ing_win_error != error_expected) begin
                fail(stimulus, $sformatf("window %0d error flag %0b", expected_win, error_expected),
                     $sformatf("%0b", ing_win_error));
              end
              if (ing_win_last != last_expected) begin
                fail(stimulus, $sformatf("window %0d last flag %0b", expected_win, last_expected),
                     $sformatf("%0b", ing_win_last));
              end
              if (!error_expected) begin
                expected = expected_raw[current*65536+expected_win] ^ previous_fold;
                if (ing_syndrome !== expected) begin
                  fail($sformatf("%s, window %0d", stimulus, expected_win), $sformatf(
                       "syndrome %h", expected), $sformatf(
                       "%h (diff %h)", ing_syndrome, ing_syndrome ^ expected));
                end
                windows_checked++;
              end else begin
                error_windows++;
              end
              leg_win_take = 1'b1;
              check_ready_low = 1'b1;
              taken_error = error_expected;
              taken_last = last_expected;
              busy_left = pick(knobs.decode_min, knobs.decode_max);
              decoder_state = DEC_BUSY;
              last_progress = scenario_cycle;
            end
          end
        end

        // Decoding the taken window
        DEC_BUSY: begin
          if (busy_left > 0) begin
            busy_left--;
          end else if (taken_error || (jobs[current].end_kind == END_ENGINE &&
                                       expected_win == jobs[current].engine_win)) begin
            // The commit unit releases an error window together with the job end
            cmt_win_release = 1'b1;
            cmt_job_done = 1'b1;
            cmt_job_error = 1'b1;
            if (!taken_error) engine_ends++;
            decoder_state = DEC_END;
          end else begin
            logic [LBP_CHECKS-1:0] fold;
            cmt_win_release = 1'b1;
            cmt_fold_apply = 1'($urandom_range(4) != 0);
            fold = random_checks(jobs[current].w * jobs[current].r_d);
            chk_fold = fold;
            if (cmt_fold_apply && !taken_last) begin
              folds_applied++;
              if (u_dut.ing_other_state == 2'd1) fold_races++;
            end
            previous_fold = cmt_fold_apply ? fold : '0;
            release_cycle[expected_win] = scenario_cycle;
            expected_win++;
            last_progress = scenario_cycle;
            if (taken_last) begin
              finish_left   = pick(0, 6);
              decoder_state = DEC_FINISH;
            end else begin
              wait_left = pick(0, knobs.take_delay_max);
              decoder_state = DEC_WAIT;
              ready_seen = 1'b0;
            end
          end
        end

        // Record of the last window leaving
        DEC_FINISH: begin
          if (finish_left > 0) begin
            finish_left--;
          end else begin
            cmt_job_done  = 1'b1;
            decoder_state = DEC_END;
          end
        end
        default: ;
      endcase

      // Job end bookkeeping
      if (decoder_state == DEC_END) begin
        if (completes < jobs[current].complete_min || completes > jobs[current].complete_max) begin
          fail($sformatf(
               "scenario %s, job %0d end %s", knobs.name, current, jobs[current].end_kind.name()),
               $sformatf(
               "%0d to %0d ing_win_complete pulses",
               jobs[current].complete_min,
               jobs[current].complete_max
               ), $sformatf("%0d", completes));
        end
        host_running = 1'b0;
        host_wait = pick(knobs.start_delay_min, knobs.start_delay_max);
        if (int'($urandom_range(99)) < knobs.restart_pct) host_wait = 0;
        else if (host_wait == 0) host_wait = 1;
        decoder_state = DEC_IDLE;
        last_progress = scenario_cycle;
      end

      // ----------------------------------------------------------------------
      // Host, which may start a job in the cycle that ends the previous one
      // ----------------------------------------------------------------------
      host_job_start = 1'b0;
      host_job_windows = 16'($urandom);
      ctx_r_d = 11'($urandom);
      ctx_w = 8'($urandom);
      ctx_c = 8'($urandom);
      if (!host_running && next_job < runnable) begin
        if (host_wait > 0) begin
          host_wait--;
        end else begin
          host_job_start = 1'b1;
          if (cmt_job_done && u_dut.ing_write_aw) restarts_in_flight++;
          host_job_windows = 16'(jobs[next_job].nw);
          ctx_r_d = 11'(jobs[next_job].r_d);
          ctx_w = 8'(jobs[next_job].w);
          ctx_c = 8'(jobs[next_job].c);
          current = next_job;
          next_job++;
          host_running = 1'b1;
          decoder_state = DEC_WAIT;
          ready_seen = 1'b0;
          expected_win = 0;
          wait_left = pick(0, knobs.take_delay_max);
          previous_fold = '0;
          completes = 0;
          release_cycle.delete();
          last_progress = scenario_cycle;
        end
      end

      // ----------------------------------------------------------------------
      // End and progress
      // ----------------------------------------------------------------------
      if (!host_running && next_job >= runnable && decoder_state == DEC_IDLE) begin
        $display("scenario %s: %0d jobs, %0d of %0d beats sent, %0d cycles", knobs.name, runnable,
                 sent, stream.size(), scenario_cycle);
        return;
      end
      limit = STALL_CYCLES + knobs.start_delay_max;
      if (scenario_cycle - last_progress > limit) begin
        fail($sformatf(
             "scenario %s, job %0d, decoder state %0d, window %0d",
             knobs.name,
             current,
             decoder_state,
             expected_win
             ), "progress", $sformatf("none for %0d cycles", limit));
      end

      @(negedge clk);
      since_reset++;
      scenario_cycle++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenario list
  // --------------------------------------------------------------------------
  function automatic knobs_t base_knobs(input string name);
    knobs_t value;
    value.name = name;
    value.jobs_min = 3;
    value.jobs_max = 6;
    value.frame_pct = 0;
    value.frame_only = FRAME_NONE;
    value.engine_pct = 0;
    value.valid_pct = 70;
    value.take_delay_max = 8;
    value.decode_min = 0;
    value.decode_max = 40;
    value.start_delay_min = 0;
    value.start_delay_max = 12;
    value.reset_at = 0;
    value.rd_fixed = 0;
    value.one_beat = 1'b0;
    value.nw_max = 6;
    value.restart_pct = 25;
    return value;
  endfunction

  initial begin : p_main
    knobs_t scenario;
    seed_name = lbp_seed_name();
    process::self().srandom(lbp_seed_from_name(seed_name));
    $display("seed name %s, seed %08h", seed_name, lbp_seed_from_name(seed_name));

    for (int round = 0; round < ROUNDS; round++) begin
      // Clean jobs over every R_d
      scenario = base_knobs("clean");
      scenario.jobs_min = 6;
      scenario.jobs_max = 10;
      run_scenario(scenario);

      // Full-rate stream and a fast decoder
      scenario = base_knobs("streaming");
      scenario.valid_pct = 100;
      scenario.take_delay_max = 1;
      scenario.decode_max = 3;
      scenario.start_delay_max = 1;
      scenario.nw_max = 12;
      run_scenario(scenario);

      // Slow stream and a fast decoder, so folds meet windows still filling
      scenario = base_knobs("fold_race");
      scenario.valid_pct = 12;
      scenario.take_delay_max = 0;
      scenario.decode_max = 2;
      run_scenario(scenario);

      // Late job starts and a slow decoder fill the ring
      scenario = base_knobs("ring_full");
      scenario.valid_pct = 100;
      scenario.decode_min = 100;
      scenario.decode_max = 300;
      scenario.start_delay_min = 200;
      scenario.start_delay_max = 400;
      run_scenario(scenario);

      // Every framing fault alone
      for (int kind = int'(FRAME_MISSING_TLAST); kind <= int'(FRAME_GARBAGE); kind++) begin
        scenario = base_knobs($sformatf("framing_%s", frame_name(kind)));
        scenario.frame_pct = 50;
        scenario.frame_only = frame_e'(kind);
        scenario.jobs_min = 4;
        scenario.jobs_max = 8;
        run_scenario(scenario);
      end

      // Lost TLAST at R_d = 128, the case found in the plan review
      scenario = base_knobs("lost_tlast_128");
      scenario.rd_fixed = 128;
      scenario.frame_pct = 50;
      scenario.frame_only = FRAME_MISSING_TLAST;
      scenario.jobs_min = 4;
      scenario.jobs_max = 8;
      run_scenario(scenario);

      // TLAST lost on the first beat of one-beat rounds
      scenario = base_knobs("first_tlast_one_beat");
      scenario.one_beat = 1'b1;
      scenario.frame_pct = 50;
      scenario.frame_only = FRAME_FIRST_TLAST;
      scenario.jobs_min = 4;
      scenario.jobs_max = 8;
      run_scenario(scenario);

      // Engine errors that end a job early
      scenario = base_knobs("engine_error");
      scenario.engine_pct = 60;
      scenario.jobs_min = 4;
      scenario.jobs_max = 8;
      run_scenario(scenario);

      // Engine errors with the next job started in the same cycle, often
      // while a beat of the ended job is still being written
      scenario = base_knobs("engine_restart");
      scenario.engine_pct = 100;
      scenario.valid_pct = 100;
      scenario.decode_max = 4;
      scenario.take_delay_max = 2;
      scenario.restart_pct = 100;
      scenario.jobs_min = 8;
      scenario.jobs_max = 12;
      run_scenario(scenario);

      // Everything at once
      scenario = base_knobs("mixed");
      scenario.frame_pct = 30;
      scenario.engine_pct = 20;
      scenario.valid_pct = 50;
      scenario.jobs_min = 8;
      scenario.jobs_max = 14;
      run_scenario(scenario);

      // Resets in mid-traffic
      scenario = base_knobs("reset_mid");
      scenario.frame_pct = 20;
      scenario.jobs_min = 6;
      scenario.jobs_max = 10;
      scenario.reset_at = pick(20, 600);
      run_scenario(scenario);
      scenario.reset_at = pick(1, 8);
      run_scenario(scenario);
    end

    // Coverage of the stated cases
    if (full_stall_cycles == 0) fail("ring_full scenarios", "cycles stalled on a full ring", "0");
    if (stall_cycles < full_stall_cycles) begin
      fail("ring_full scenarios", $sformatf("at least %0d ing_in_stall cycles", full_stall_cycles),
           $sformatf("%0d", stall_cycles));
    end
    if (fold_races == 0) fail("fold_race scenarios", "a fold while the window fills", "0");
    if (lost_tlast_followers == 0) begin
      fail("lost_tlast_128 scenarios", "a clean job after a lost TLAST", "0");
    end
    if (first_tlast_followers == 0) begin
      fail("first_tlast_one_beat scenarios", "a clean job after a first beat without TLAST", "0");
    end
    if (engine_ends == 0) fail("engine_error scenarios", "an engine error ending", "0");
    if (ready_latency_min != 3) begin
      fail("window latency", "3 cycles from the last beat to ready at best", $sformatf(
           "%0d", ready_latency_min));
    end
    if (age_min != 2 || ages_waited == 0) begin
      fail("window age", "2 cycles at best, and last beats held while both buffers were busy",
           $sformatf("%0d at best, %0d waited", age_min, ages_waited));
    end
    if (restarts_in_flight == 0) begin
      fail("engine_restart scenarios", "a job start while a beat is written", "0");
    end
    if (first_cycle_accepts != resets) begin
      fail("resets", $sformatf("%0d beats in the first cycle after reset", resets), $sformatf(
           "%0d", first_cycle_accepts));
    end
    for (int kind = int'(FRAME_MISSING_TLAST); kind <= int'(FRAME_GARBAGE); kind++) begin
      if (frame_hits[kind] == 0) fail("framing scenarios", frame_name(kind), "not injected");
    end
    for (int index = 0; index < RD_CHOICES; index++) begin
      if (rd_hits[index] == 0) fail("geometry", $sformatf("R_d %0d", RD_LIST[index]), "not used");
    end

    $display(
        "windows checked %0d, error windows %0d, engine ends %0d, folds %0d (%0d while filling)",
        windows_checked, error_windows, engine_ends, folds_applied, fold_races);
    $display("full-ring stall cycles %0d, resets %0d, clean jobs after a lost TLAST %0d",
             full_stall_cycles, resets, lost_tlast_followers);
    $display("clean jobs after a first beat without TLAST %0d", first_tlast_followers);
    $display("job starts with a beat of the ended job in flight %0d", restarts_in_flight);
    $display("shortest latency from a window's last beat to ready %0d cycles", ready_latency_min);
    $display(
        "window ages checked %0d, shortest %0d cycles, %0d with the last beat held in the ring",
        ages_checked, age_min, ages_waited);
    $display("TEST PASSED");
    $finish;
  end

endmodule
