// ============================================================================
// tb_osd_seq.sv : unit testbench for the lbp_osd step sequencer
// ============================================================================

`include "lbp_seed.svh"

module tb_osd_seq;

  // Integer indices use only their low bits, and the scripted scheduler
  // changes its queues in clocked processes
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off BLKSEQ */

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int LANES = LBP_LANES;
  localparam int SLOTS = LBP_SLOTS;
  localparam int VARS = LBP_VARS;
  localparam int STEPS = LBP_SWEEP_STEPS;
  localparam int POSITIONS = LBP_SWEEP_VARS;
  localparam int COLS = LBP_OSD_COLS;
  localparam int ROW_W = LBP_OSD_ROW_W;
  localparam int FIELD_W = LBP_OSD_FIELD_W;
  localparam int FIELDS_W = LANES * SLOTS * FIELD_W;
  localparam int KEY_W = LBP_OSD_KEY_W;
  localparam int PRIOR_W = LBP_OSD_PRIOR_W;
  localparam int UNSAT_W = LBP_UNSAT_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int LAT = LBP_SWEEP_LAT;
  localparam int POST_MAX = LBP_POST_MAX;

  localparam int HALF_PERIOD = 5;
  localparam int WINDOWS = LANES > 8 ? 30 : 60;
  localparam int WINDOW_LIMIT = 20000;

  // Which pass of a window ends with sch_pass_abort
  typedef enum int {
    ABORT_NONE,
    ABORT_NEAR,
    ABORT_FAR,
    ABORT_SCAN,
    ABORT_EVAL
  } abort_t;

  // One segment of the SCAN pass
  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic                final_seg;
    logic [LANES-1:0]    flags;
    logic [FIELDS_W-1:0] fields;
  } segment_t;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic                          cfg_enable;
  logic                          cfg_radius2;
  logic [LBP_OSD_ORDER_W-1:0]    cfg_order;
  logic [6:0]                    cfg_max_unsat;
  logic                          leg_osd_start;
  logic [UNSAT_W-1:0]            sel_best_unsat;
  logic                          sel_done;
  logic                          sel_flip;
  logic                          sch_pass_done;
  logic                          sch_pass_abort;
  logic [UNSAT_W-1:0]            chk_unsat;
  logic                          cmt_dump_busy;
  logic [POSITIONS*KEY_W-1:0]    vpu_key_sw1;
  logic [POSITIONS*PRIOR_W-1:0]  ctx_prior_sw1;
  logic [CTL_W-1:0]              ctl_pc;
  logic [CTL_W-1:0]              ctl_hz;
  logic [CTL_W-1:0]              ctl_rx;

  segment_t                      seg_pc;
  segment_t                      seg_hz;
  segment_t                      seg_rx;
  segment_t                      seg_c1;
  logic [LANES-1:0]              row_flag;

  wire                           osd_done;
  wire                           osd_abort;
  wire  [LBP_OSD_CODE_W-1:0]     osd_code;
  wire                           osd_pass_req;
  wire  [LBP_CTL_MODE_W-1:0]     osd_pass_mode;
  wire                           osd_hold_hz;
  wire                           osd_sweep_valid_sw0;
  wire  [LBP_SWEEP_OP_W-1:0]     osd_sweep_op_sw0;
  wire  [LBP_SWEEP_W-1:0]        osd_sweep_step_sw0;
  wire                           osd_sweep_last_sw0;
  wire                           osd_index_wr;
  wire  [LBP_VAR_W-1:0]          osd_index_wr_id;
  wire  [LBP_OSD_COL_W-1:0]      osd_index_wr_col;
  wire  [COLS-1:0]               osd_apply_d;
  wire                           osd_sel_req;
  wire  [UNSAT_W-1:0]            osd_sel_unsat;

  function automatic logic [CTL_W-1:0] scan_ctl(input segment_t seg);
    logic [CTL_W-1:0] ctl;
    ctl = '0;
    ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] = LBP_MODE_SCAN;
    ctl[LBP_CTL_GRP_FIRST] = seg.first;
    ctl[LBP_CTL_GRP_LAST] = seg.last;
    return ctl;
  endfunction

  assign ctl_pc = scan_ctl(seg_pc);
  assign ctl_hz = scan_ctl(seg_hz);
  assign ctl_rx = scan_ctl(seg_rx);

  // r_c is valid only with the group's last segment
  assign row_flag = seg_c1.last ? seg_c1.flags : ~seg_c1.flags;

  lbp_osd u_osd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_cfg_osd_enable   (cfg_enable),
      .host_cfg_osd_radius2  (cfg_radius2),
      .host_cfg_osd_order    (cfg_order),
      .host_cfg_osd_max_unsat(cfg_max_unsat),
      .leg_osd_start         (leg_osd_start),
      .osd_done              (osd_done),
      .osd_abort             (osd_abort),
      .osd_code              (osd_code),
      .sel_best_unsat        (sel_best_unsat),
      .sel_done              (sel_done),
      .sel_flip              (sel_flip),
      .osd_pass_req          (osd_pass_req),
      .osd_pass_mode         (osd_pass_mode),
      .sch_pass_done         (sch_pass_done),
      .sch_pass_abort        (sch_pass_abort),
      .chk_unsat             (chk_unsat),
      .chk_row_flag          (row_flag),
      .sch_stall_iter        (1'b0),
      .sch_stall_scan        (1'b1),
      .vpu_hazard_hz         ({LBP_PLANES{1'b0}}),
      .sch_valid_pc          (seg_pc.valid),
      .sch_ctl_pc            (ctl_pc),
      .sch_valid_hz          (seg_hz.valid),
      .sch_ctl_hz            (ctl_hz),
      .sch_valid_rx          (seg_rx.valid),
      .sch_ctl_rx            (ctl_rx),
      .vpu_scan_cn1          (seg_c1.fields),
      .osd_hold_hz           (osd_hold_hz),
      .osd_sweep_valid_sw0   (osd_sweep_valid_sw0),
      .osd_sweep_op_sw0      (osd_sweep_op_sw0),
      .osd_sweep_step_sw0    (osd_sweep_step_sw0),
      .osd_sweep_last_sw0    (osd_sweep_last_sw0),
      .vpu_key_sw1           (vpu_key_sw1),
      .ctx_prior_sw1         (ctx_prior_sw1),
      .cmt_dump_busy         (cmt_dump_busy),
      .osd_index_wr          (osd_index_wr),
      .osd_index_wr_id       (osd_index_wr_id),
      .osd_index_wr_col      (osd_index_wr_col),
      .osd_apply_d           (osd_apply_d),
      .osd_sel_req           (osd_sel_req),
      .osd_sel_unsat         (osd_sel_unsat)
  );

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  string            seed_name;
  bit               failed;
  int               cycle;
  int               cov        [string];

  // Window script
  int               post       [VARS];
  bit               best       [VARS];
  bit               near       [VARS];
  bit               far        [VARS];
  int               prior      [VARS];
  abort_t           abort_at;
  int               eval_unsat;
  int               rows_min;
  int               rows_max;
  int               dump_cycles;
  logic [ROW_W-1:0] rows       [$];

  // What the environment saw
  string            events     [$];
  int               columns;
  int               apply_steps;
  int               pass_open;
  int               pass_left;
  logic [LBP_CTL_MODE_W-1:0] pass_kind;
  bit               scan_stop;
  bit               scan_final_c2;
  int               sel_wait;
  int               t_start;
  int               t_pass_end;
  int               t_last_apply;
  int               t_eval_end;
  int               t_sel_done;
  int               t_csel_done;
  int               t_idx_done;
  int               t_drain;
  int               t_met_done;
  int               t_end;
  int               gap_max    [string];

  segment_t         issue_q    [$];

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: seed=%s cycle %0d %s", seed_name, cycle, reason);
    end
    $finish;
  endtask

  function automatic int urange(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void hit(input string name);
    cov[name] = cov.exists(name) ? cov[name] + 1 : 1;
  endfunction

  function automatic void note(input string kind);
    if (events.size() == 0 || events[events.size()-1] != kind) events.push_back(kind);
  endfunction

  function automatic void gap(input string name, input int cycles);
    if (!gap_max.exists(name) || cycles > gap_max[name]) gap_max[name] = cycles;
  endfunction

  // --------------------------------------------------------------------------
  // KEY sweep: the step named at SW0 returns its keys and priors at SW1
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int pos = 0; pos < POSITIONS; pos++) begin
      if (osd_sweep_valid_sw0 && osd_sweep_op_sw0 == LBP_SWEEP_KEY) begin
        int var_index;
        var_index = int'(osd_sweep_step_sw0) * POSITIONS + pos;
        vpu_key_sw1[pos*KEY_W+:KEY_W] <= {far[var_index], near[var_index], best[var_index],
                                          12'(post[var_index])};
        ctx_prior_sw1[pos*PRIOR_W+:PRIOR_W] <= 8'(prior[var_index]);
      end else begin
        vpu_key_sw1[pos*KEY_W+:KEY_W] <= KEY_W'($urandom);
        ctx_prior_sw1[pos*PRIOR_W+:PRIOR_W] <= 8'($urandom);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scripted scheduler, selector and commit unit
  // --------------------------------------------------------------------------
  // A pass ends a random number of cycles after its request, except SCAN,
  // which ends as its last segment retires, two cycles after RX. A held HZ
  // keeps PC and HZ and sends a bubble to RX.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_pass_done  <= 1'b0;
      sch_pass_abort <= 1'b0;
      chk_unsat      <= '0;
      sel_done       <= 1'b0;
      sel_flip       <= 1'b0;
      seg_pc         <= '0;
      seg_hz         <= '0;
      seg_rx         <= '0;
      seg_c1         <= '0;
      scan_final_c2  <= 1'b0;
      pass_open      <= 0;
      pass_left      <= 0;
      sel_wait       <= 0;
    end else begin
      sch_pass_done  <= 1'b0;
      sch_pass_abort <= 1'b0;
      sel_done       <= 1'b0;

      // SCAN segments
      if (!osd_hold_hz) begin
        segment_t next;
        next = '0;
        if (issue_q.size() != 0 && !scan_stop && urange(0, 9) != 0) next = issue_q.pop_front();
        seg_pc <= next;
        seg_hz <= seg_pc;
        seg_rx <= seg_hz;
      end else begin
        seg_rx <= '0;
        hit("collector hold");
      end
      seg_c1 <= seg_rx;
      scan_final_c2 <= seg_c1.valid && seg_c1.final_seg;

      if (osd_pass_req) begin
        if (pass_open != 0) fail("pass request while a pass is open");
        pass_open <= 1;
        pass_kind <= osd_pass_mode;
        pass_left <= urange(3, 40);
        case (osd_pass_mode)
          LBP_MODE_MARK_NEAR: note("NEAR");
          LBP_MODE_MARK_FAR: note("FAR");
          LBP_MODE_SCAN: note("SCAN");
          LBP_MODE_EVAL: note("EVAL");
          default: fail($sformatf("pass mode %0d requested", osd_pass_mode));
        endcase
        if (osd_pass_mode == LBP_MODE_MARK_NEAR && cycle != t_start + 1) begin
          fail("MARK_NEAR not requested in the cycle after the start");
        end
        if (osd_pass_mode == LBP_MODE_MARK_FAR && cycle != t_pass_end + 1) begin
          fail("MARK_FAR not requested in the cycle after the MARK_NEAR end");
        end
      end else if (pass_open != 0) begin
        bit ends;
        bit aborts;
        if (pass_kind == LBP_MODE_SCAN) begin
          // An aborted SCAN stops issuing and ends once its flight is empty
          ends = abort_at == ABORT_SCAN ?
              (scan_stop && !seg_pc.valid && !seg_hz.valid && !seg_rx.valid && !seg_c1.valid) :
              scan_final_c2;
          if (abort_at == ABORT_SCAN && !scan_stop && issue_q.size() != 0 &&
              urange(0, 19) == 0) begin
            scan_stop <= 1'b1;
          end
          if (abort_at == ABORT_SCAN && issue_q.size() == 0) scan_stop <= 1'b1;
        end else begin
          ends = pass_left == 1;
          pass_left <= pass_left - 1;
        end
        aborts = (pass_kind == LBP_MODE_MARK_NEAR && abort_at == ABORT_NEAR) ||
            (pass_kind == LBP_MODE_MARK_FAR && abort_at == ABORT_FAR) ||
            (pass_kind == LBP_MODE_SCAN && abort_at == ABORT_SCAN) ||
            (pass_kind == LBP_MODE_EVAL && abort_at == ABORT_EVAL);
        if (ends) begin
          sch_pass_done  <= 1'b1;
          sch_pass_abort <= aborts;
          pass_open      <= 0;
          t_pass_end     <= cycle + 1;
          if (pass_kind == LBP_MODE_MARK_NEAR) chk_unsat <= sel_best_unsat;
          if (pass_kind == LBP_MODE_EVAL) begin
            chk_unsat  <= UNSAT_W'(eval_unsat);
            t_eval_end <= cycle + 1;
          end
          if (pass_kind == LBP_MODE_SCAN) chk_unsat <= UNSAT_W'($urandom_range(63));
        end
      end

      // Selection
      if (osd_sel_req) begin
        note("SEL");
        if (int'(osd_sel_unsat) != eval_unsat) begin
          fail($sformatf("selection with %0d unsatisfied, EVAL counted %0d", osd_sel_unsat,
                         eval_unsat));
        end
        if (cycle != t_eval_end + 1) fail("selection request not in the cycle after the EVAL end");
        sel_wait <= urange(1, 6);
      end else if (sel_wait != 0) begin
        sel_wait <= sel_wait - 1;
        if (sel_wait == 1) begin
          sel_done   <= 1'b1;
          sel_flip   <= eval_unsat == 0 ? 1'b1 : 1'($urandom);
          t_sel_done <= cycle + 1;
        end
      end

      // The dump of the previous window only ends during the post-processor
      if (dump_cycles != 0) dump_cycles <= dump_cycles - 1;
    end
  end

  assign cmt_dump_busy = dump_cycles != 0;

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (osd_sweep_valid_sw0 && osd_sweep_op_sw0 == LBP_SWEEP_KEY) note("KEY");
      if (osd_sweep_valid_sw0 && osd_sweep_op_sw0 == LBP_SWEEP_APPLY) begin
        note("APPLY");
        if (cmt_dump_busy) fail("APPLY step during the dump");
        if (apply_steps == 0) begin
          gap("metric to first APPLY step", cycle - t_met_done);
          if (cycle - t_met_done > 1) hit("APPLY held by the dump");
        end
        apply_steps++;
        if (osd_sweep_last_sw0) t_last_apply = cycle;
      end
      if (osd_index_wr) begin
        note("INDEX");
        if (int'(osd_index_wr_col) != columns) fail("index write out of column order");
        columns++;
      end
      if (u_osd.csel_done) t_csel_done = cycle;
      if (u_osd.idx_done) t_idx_done = cycle;
      if (u_osd.met_done) t_met_done = cycle;
      if (u_osd.state_q == 4'd6 && u_osd.drained) t_drain = cycle;
      if (u_osd.solve_start_q) gap("drain end to solver start", cycle - t_drain);
      if (u_osd.index_start) gap("selector done to index start", cycle - t_csel_done);
      if (osd_pass_req && osd_pass_mode == LBP_MODE_SCAN) begin
        gap("index done to SCAN request", cycle - t_idx_done);
      end
      if (osd_pass_req && osd_pass_mode == LBP_MODE_EVAL) begin
        if (cycle - t_last_apply != LAT) begin
          fail($sformatf("EVAL requested %0d cycles after the last APPLY step", cycle -
                         t_last_apply));
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Window script
  // --------------------------------------------------------------------------
  task automatic script_keys(input int density);
    for (int index = 0; index < VARS; index++) begin
      int roll;
      roll = urange(0, 999);
      post[index] = urange(0, 3) == 0 ? POST_MAX : urange(-POST_MAX, POST_MAX);
      best[index] = 1'($urandom);
      prior[index] = urange(-127, 127);
      case (density)
        0: near[index] = 1'b0;
        1: near[index] = roll < 5;
        2: near[index] = roll < 40;
        default: near[index] = roll < 200;
      endcase
      far[index] = urange(0, 999) < 30 * density;
    end
  endtask

  // Rows of the local system over the columns chosen by the selector
  task automatic script_rows(input int width);
    int              count;
    int              kind;
    logic [COLS-1:0] x;
    logic [COLS-1:0] span;
    rows = {};
    count = urange(rows_min, rows_max);
    kind = abort_at == ABORT_EVAL ? 0 : urange(0, 3);
    span = width == COLS ? '1 : ((COLS'(1) << width) - 1);
    x = {$urandom, $urandom} & span;
    for (int index = 0; index < count; index++) begin
      logic [COLS-1:0] mask;
      mask = {$urandom, $urandom} & span;
      if (urange(0, 2) == 0) mask &= {$urandom, $urandom};
      rows.push_back({^(mask & x), mask});
    end
    // Inconsistent by a flipped right-hand side, or by a row of U that
    // touches no local column
    if (kind == 1) begin
      int flipped = urange(0, count - 1);
      rows[flipped][COLS] ^= 1'b1;
    end
    if (kind == 2) rows.push_back({1'b1, {COLS{1'b0}}});
  endtask

  // Rows go to random lanes of row groups of random length, one slot for
  // each set column and non-local fields in the others
  task automatic build_segments();
    int next_row = 0;
    issue_q = {};
    while (next_row < rows.size()) begin
      int               perm       [LANES];
      bit               has        [LANES];
      logic [ROW_W-1:0] lane_rows  [LANES];
      logic [FIELD_W-1:0] fields   [LANES][LBP_MAX_ROW_SEGS*SLOTS];
      int               lanes_used;
      int               addrs;
      bit               last_group;

      for (int lane = 0; lane < LANES; lane++) begin
        perm[lane] = lane;
        has[lane]  = 1'b0;
      end
      for (int lane = LANES - 1; lane > 0; lane--) begin
        int other = urange(0, lane);
        int keep = perm[lane];
        perm[lane]  = perm[other];
        perm[other] = keep;
      end
      lanes_used = urange(0, 2) == 0 ? LANES : urange(1, LANES);
      for (int index = 0; index < lanes_used && next_row < rows.size(); index++) begin
        has[perm[index]] = 1'b1;
        lane_rows[perm[index]] = rows[next_row];
        next_row++;
      end
      last_group = next_row == rows.size();

      addrs = urange(1, 4);
      for (int lane = 0; lane < LANES; lane++) begin
        if (has[lane]) begin
          int need = ($countones(lane_rows[lane][COLS-1:0]) + SLOTS - 1) / SLOTS;
          if (need > addrs) addrs = need;
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < addrs * SLOTS; slot++) begin
          fields[lane][slot] = {1'b0, 6'(urange(0, COLS - 1))};
        end
        if (has[lane]) begin
          int free_slots[$];
          for (int slot = 0; slot < addrs * SLOTS; slot++) free_slots.push_back(slot);
          free_slots.shuffle();
          for (int col = 0; col < COLS; col++) begin
            if (lane_rows[lane][col]) fields[lane][free_slots.pop_front()] = {1'b1, 6'(col)};
          end
        end
      end

      for (int addr = 0; addr < addrs; addr++) begin
        segment_t seg;
        seg = '0;
        seg.valid = 1'b1;
        seg.first = addr == 0;
        seg.last = addr == addrs - 1;
        seg.final_seg = last_group && addr == addrs - 1;
        for (int lane = 0; lane < LANES; lane++) begin
          seg.flags[lane] = has[lane] && lane_rows[lane][COLS];
          for (int slot = 0; slot < SLOTS; slot++) begin
            seg.fields[(lane*SLOTS+slot)*FIELD_W+:FIELD_W] = fields[lane][addr*SLOTS+slot];
          end
        end
        issue_q.push_back(seg);
      end
    end
  endtask

  // Independent GF(2) elimination of the scripted rows
  function automatic bit consistent_rows();
    logic [ROW_W-1:0] basis[COLS];
    bit               taken[COLS];
    foreach (taken[col]) taken[col] = 1'b0;
    foreach (rows[index]) begin
      logic [ROW_W-1:0] row;
      bit               placed;
      row = rows[index];
      placed = 1'b0;
      for (int col = 0; col < COLS && !placed; col++) begin
        if (row[col]) begin
          if (taken[col]) begin
            row ^= basis[col];
          end else begin
            basis[col] = row;
            taken[col] = 1'b1;
            placed = 1'b1;
          end
        end
      end
      if (!placed && row[COLS]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit solves_rows(input logic [COLS-1:0] d);
    foreach (rows[index]) begin
      if ((^(rows[index][COLS-1:0] & d)) != rows[index][COLS]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // One window
  // --------------------------------------------------------------------------
  task automatic run_window(input int number);
    string   expected   [$];
    string   seen;
    string   wanted;
    bit      skip;
    bit      consistent;
    bit      rows_built;
    int      waited;
    int      marked;
    int      density;
    logic [LBP_OSD_CODE_W-1:0] code;

    // Script
    density = number < 4 ? number : urange(0, 3);
    script_keys(density);
    cfg_radius2 <= 1'($urandom);
    cfg_order <= LBP_OSD_ORDER_W'(urange(0, 2) == 0 ? 16 : urange(0, 16));
    cfg_max_unsat <= 7'(urange(1, 127));
    rows_min = number % 15 == 7 ? 250 : 1;
    rows_max = number % 15 == 7 ? 300 : 40;
    eval_unsat = urange(0, 2) == 0 ? 0 : urange(0, 20);
    abort_at = ABORT_NONE;
    if (number % 6 == 5) abort_at = abort_t'(1 + (number / 6) % 4);
    dump_cycles = urange(0, 3) == 0 ? urange(1, 1200) : 0;
    @(posedge clk);
    if (abort_at == ABORT_FAR) cfg_radius2 <= 1'b1;
    sel_best_unsat <= UNSAT_W'(number % 9 == 4 ? int'(cfg_max_unsat) + urange(1, 100) :
                               urange(1, int'(cfg_max_unsat)));
    @(posedge clk);
    skip = int'(sel_best_unsat) > int'(cfg_max_unsat);

    events = {};
    columns = 0;
    apply_steps = 0;
    scan_stop = 1'b0;
    rows_built = 1'b0;
    consistent = 1'b1;

    // Hand-over
    leg_osd_start <= 1'b1;
    t_start = cycle + 1;
    t_pass_end = cycle + 1;
    @(posedge clk);
    leg_osd_start <= 1'b0;

    waited = 0;
    while (!(osd_done || osd_abort)) begin
      @(posedge clk);
      waited++;
      if (waited > WINDOW_LIMIT) fail($sformatf("window %0d not handed back", number));
      // Rows are scripted once the local columns are known
      if (osd_pass_req && osd_pass_mode == LBP_MODE_SCAN) begin
        script_rows(columns);
        consistent = consistent_rows();
        build_segments();
        rows_built = 1'b1;
      end
    end
    t_end = cycle;
    if (osd_done) note("DONE");
    else note("ABORT");
    code = osd_code;

    // Expected order of the requests
    expected = {};
    if (!skip) begin
      expected.push_back("NEAR");
      if (abort_at != ABORT_NEAR) begin
        if (cfg_radius2) expected.push_back("FAR");
        if (abort_at != ABORT_FAR) begin
          expected.push_back("KEY");
          if (columns != 0) expected.push_back("INDEX");
          expected.push_back("SCAN");
          if (abort_at != ABORT_SCAN && consistent) begin
            expected.push_back("APPLY");
            expected.push_back("EVAL");
            if (abort_at != ABORT_EVAL) expected.push_back("SEL");
          end
        end
      end
    end
    expected.push_back(abort_at != ABORT_NONE && !skip &&
                       !(abort_at == ABORT_EVAL && !consistent) ? "ABORT" : "DONE");
    seen = "";
    wanted = "";
    foreach (events[index]) seen = {seen, " ", events[index]};
    foreach (expected[index]) wanted = {wanted, " ", expected[index]};
    if (seen != wanted) fail($sformatf("window %0d: order%s, expected%s", number, seen, wanted));

    // Outcome
    if (skip) begin
      if (code != LBP_OSD_SKIPPED || t_end != t_start + 1) fail("skip not handed back at once");
      hit("skipped");
    end else if (osd_abort) begin
      if (code != LBP_OSD_NOT_RUN || t_end != t_pass_end + 1) fail("abort not handed back at once");
      hit($sformatf("abort in pass %0d", abort_at));
    end else if (!consistent) begin
      if (code != LBP_OSD_INCONSIST) fail($sformatf("window %0d: code %0d, inconsistent",
                                                    number, code));
      hit("inconsistent");
    end else begin
      if (!solves_rows(osd_apply_d)) fail($sformatf("window %0d: d %h solves not every row",
                                                     number, osd_apply_d));
      if (columns < COLS && (osd_apply_d >> columns) != '0) fail("d outside the local columns");
      if (apply_steps != STEPS) fail($sformatf("%0d APPLY steps", apply_steps));
      if (t_end != t_sel_done + 1) fail("hand-back not in the cycle after the selection");
      if (code != (sel_flip ? LBP_OSD_SOLVED : LBP_OSD_NOT_BETTER)) begin
        fail($sformatf("window %0d: code %0d with flip %b", number, code, sel_flip));
      end
      hit(sel_flip ? "solved" : "not better");
    end

    marked = 0;
    for (int index = 0; index < VARS; index++) begin
      if (near[index] || (cfg_radius2 && far[index])) marked++;
    end
    if (!skip && abort_at == ABORT_NONE) begin
      if (marked == 0) hit("no marked variable");
      if (marked > COLS) hit("more than 64 marked");
      if (columns == COLS) hit("64 local columns");
      if (rows.size() > 200) hit("long SCAN");
      if (!cfg_radius2) hit("radius 1");
      if (cfg_order == 0) hit("order 0");
    end
    gap("window cycles", t_end - t_start + 1);

    // Idle cycles and any late output between windows
    repeat (urange(1, 4)) begin
      @(posedge clk);
      if (osd_pass_req || osd_sweep_valid_sw0 || osd_index_wr || osd_sel_req) begin
        fail("request after the hand-back");
      end
    end
    if (sch_pass_done || pass_open != 0) begin
      while (pass_open != 0) @(posedge clk);
    end
    issue_q = {};
    dump_cycles = 0;
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin : p_main
    string required[$];

    seed_name = lbp_seed_name();
    process::self().srandom(lbp_seed_from_name(seed_name));
    $display("seed name %s, seed %08h, lanes %0d, steps %0d", seed_name,
             lbp_seed_from_name(seed_name), LANES, STEPS);

    cfg_enable     = 1'b1;
    cfg_radius2    = 1'b0;
    cfg_order      = '0;
    cfg_max_unsat  = 7'd64;
    leg_osd_start  = 1'b0;
    sel_best_unsat = '0;
    dump_cycles    = 0;

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int number = 0; number < WINDOWS; number++) run_window(number);

    // A start with the post-processor disabled is handed back as not run
    cfg_enable <= 1'b0;
    sel_best_unsat <= UNSAT_W'(1);
    @(posedge clk);
    leg_osd_start <= 1'b1;
    @(posedge clk);
    leg_osd_start <= 1'b0;
    @(posedge clk);
    if (!osd_done || osd_code != LBP_OSD_NOT_RUN) fail("disabled start not handed back at once");
    repeat (4) begin
      @(posedge clk);
      if (osd_pass_req || osd_sweep_valid_sw0 || osd_done) fail("activity after a disabled start");
    end

    required = '{
        "skipped",
        "abort in pass 1",
        "abort in pass 2",
        "abort in pass 3",
        "abort in pass 4",
        "inconsistent",
        "solved",
        "not better",
        "no marked variable",
        "more than 64 marked",
        "64 local columns",
        "long SCAN",
        "radius 1",
        "collector hold",
        "APPLY held by the dump"
    };
    foreach (required[index]) begin
      if (!cov.exists(required[index])) fail($sformatf("coverage goal not reached: %s",
                                                       required[index]));
    end
    foreach (cov[name]) $display("cover %-36s %0d", name, cov[name]);
    foreach (gap_max[name]) $display("most cycles %-32s %0d", name, gap_max[name]);
    $display("windows %0d, cycles %0d", WINDOWS, cycle);
    $display("TEST PASSED");
    $finish;
  end

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
