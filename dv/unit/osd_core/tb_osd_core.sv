// ============================================================================
// tb_osd_core.sv : unit testbench for the OSD collector, array and solver
// ============================================================================

`include "lbp_seed.svh"

module tb_osd_core;

  // Integer indices use only their low bits, and the queues of the SCAN
  // emulation and the E0 lookup change in clocked processes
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
  localparam int COLS = LBP_OSD_COLS;
  localparam int ROW_W = LBP_OSD_ROW_W;
  localparam int FIELD_W = LBP_OSD_FIELD_W;
  localparam int PRIOR_W = LBP_OSD_PRIOR_W;
  localparam int CAND_W = LBP_OSD_CAND_W;
  localparam int DW_W = LBP_OSD_DW_W;
  localparam int FIELDS_W = LANES * SLOTS * FIELD_W;
  localparam int MAX_SEGS = LBP_MAX_ROW_SEGS;

  localparam int HALF_PERIOD = 5;
  localparam int DRAIN_LIMIT = 20000;
  localparam int SOLVE_LIMIT = 400;

  // One segment of the SCAN pass as the collector sees it
  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic                pause;
    logic                final_seg;
    logic [LANES-1:0]    flags;
    logic [FIELDS_W-1:0] fields;
  } segment_t;

  // One local system with its reference results
  class record_c;
    string           name;
    int              width;
    int              count;
    int              order;
    bit              consistent;
    logic [COLS-1:0] pivots;
    logic [COLS-1:0] osd0;
    int              chosen;
    logic [COLS-1:0] chosen_mask;
    int              dw;
    logic [COLS*PRIOR_W-1:0] priors;
    logic [COLS-1:0] flip;
    logic [ROW_W-1:0] rows[$];
  endclass

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic                    start;
  logic                    sol_start;
  logic [LBP_OSD_NCOL_W-1:0] sol_cols;
  logic [LBP_OSD_ORDER_W-1:0] sol_order;
  logic [COLS*PRIOR_W-1:0] met_prior;
  logic [COLS-1:0]         met_flip;
  logic                    use_collector;
  logic                    tb_valid_e0;
  logic [ROW_W-1:0]        tb_row_e0;

  segment_t                seg_pc;
  segment_t                seg_hz;
  segment_t                seg_rx;
  segment_t                seg_c1;
  logic [LANES-1:0]        row_flag_c1;

  wire                     col_hold_hz;
  wire                     col_row_valid_e0;
  wire  [ROW_W-1:0]        col_row_e0;
  wire                     col_empty;
  wire                     row_valid_e0;
  wire  [ROW_W-1:0]        row_e0;
  wire  [COLS-1:0]         elim_pivots;
  wire  [COLS*ROW_W-1:0]   elim_basis;
  wire                     elim_inconsistent;
  wire                     elim_busy;
  wire                     sol_busy;
  wire  [CAND_W-1:0]       sol_free_count;
  wire                     sol_cand_valid;
  wire  [CAND_W-1:0]       sol_cand_index;
  wire                     sol_cand_last;
  wire  [COLS-1:0]         sol_cand_x;
  wire                     met_done;
  wire  [CAND_W-1:0]       met_choice;
  wire  [DW_W-1:0]         met_dw;
  wire  [COLS-1:0]         met_d;

  lbp_osd_collect u_collect (
      .clk             (clk),
      .rst_n           (rst_n),
      .col_start       (start),
      .sch_stall       (col_hold_hz),
      .seg_valid_pc    (seg_pc.valid),
      .seg_last_pc     (seg_pc.last),
      .seg_valid_hz    (seg_hz.valid),
      .seg_last_hz     (seg_hz.last),
      .seg_valid_rx    (seg_rx.valid),
      .seg_last_rx     (seg_rx.last),
      .seg_valid_c1    (seg_c1.valid),
      .seg_first_c1    (seg_c1.first),
      .seg_last_c1     (seg_c1.last),
      .vpu_scan_cn1    (seg_c1.fields),
      .chk_row_flag    (row_flag_c1),
      .col_hold_hz     (col_hold_hz),
      .col_row_valid_e0(col_row_valid_e0),
      .col_row_e0      (col_row_e0),
      .col_empty       (col_empty)
  );

  // E0 comes from the collector or straight from the testbench
  assign row_valid_e0 = use_collector ? col_row_valid_e0 : tb_valid_e0;
  assign row_e0       = use_collector ? col_row_e0 : tb_row_e0;

  lbp_osd_eliminate u_eliminate (
      .clk              (clk),
      .rst_n            (rst_n),
      .elim_start       (start),
      .row_valid_e0     (row_valid_e0),
      .row_e0           (row_e0),
      .elim_pivots      (elim_pivots),
      .elim_basis       (elim_basis),
      .elim_inconsistent(elim_inconsistent),
      .elim_busy        (elim_busy)
  );

  lbp_osd_solve u_solve (
      .clk           (clk),
      .rst_n         (rst_n),
      .sol_start     (sol_start),
      .sol_cols      (sol_cols),
      .sol_order     (sol_order),
      .elim_pivots   (elim_pivots),
      .elim_basis    (elim_basis),
      .sol_busy      (sol_busy),
      .sol_free_count(sol_free_count),
      .sol_cand_valid(sol_cand_valid),
      .sol_cand_index(sol_cand_index),
      .sol_cand_last (sol_cand_last),
      .sol_cand_x    (sol_cand_x)
  );

  lbp_osd_metric u_metric (
      .clk           (clk),
      .rst_n         (rst_n),
      .met_start     (sol_start),
      .met_prior     (met_prior),
      .met_flip      (met_flip),
      .sol_cand_valid(sol_cand_valid),
      .sol_cand_index(sol_cand_index),
      .sol_cand_last (sol_cand_last),
      .sol_cand_x    (sol_cand_x),
      .met_done      (met_done),
      .met_choice    (met_choice),
      .met_dw        (met_dw),
      .met_d         (met_d)
  );

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------
  bind lbp_osd_collect lbp_osd_collect_checker #(
      .LANES (LBP_LANES),
      .ROW_W (LBP_OSD_ROW_W),
      .PEND_W(LBP_OSD_PEND_W)
  ) u_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .col_start       (col_start),
      .seg_valid_c1    (seg_valid_c1),
      .end_c2          (end_c2_q),
      .push            (push),
      .pop             (pop),
      .row_valid       (row_valid_q),
      .pending         (pending_q),
      .push_row        (lane_row),
      .col_hold_hz     (col_hold_hz),
      .col_row_valid_e0(col_row_valid_e0),
      .col_row_e0      (col_row_e0),
      .col_empty       (col_empty)
  );

  bind lbp_osd_eliminate lbp_osd_eliminate_checker #(
      .COLS (LBP_OSD_COLS),
      .ROW_W(LBP_OSD_ROW_W)
  ) u_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .elim_start       (elim_start),
      .row_valid_e0     (row_valid_e0),
      .link_valid       (link_valid),
      .last_out_valid   (last_out_valid),
      .last_out_r       (last_out_r),
      .elim_pivots      (elim_pivots),
      .elim_basis       (elim_basis),
      .elim_inconsistent(elim_inconsistent),
      .elim_busy        (elim_busy)
  );

  bind lbp_osd_solve lbp_osd_solve_checker #(
      .COLS   (LBP_OSD_COLS),
      .ROW_W  (LBP_OSD_ROW_W),
      .ORDER_W(LBP_OSD_ORDER_W),
      .CAND_W (LBP_OSD_CAND_W)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .sol_start     (sol_start),
      .sol_order     (sol_order),
      .elim_pivots   (elim_pivots),
      .elim_basis    (elim_basis),
      .sol_busy      (sol_busy),
      .sol_free_count(sol_free_count),
      .sol_cand_valid(sol_cand_valid),
      .sol_cand_index(sol_cand_index),
      .sol_cand_last (sol_cand_last),
      .sol_cand_x    (sol_cand_x)
  );

  bind lbp_osd_metric lbp_osd_metric_checker #(
      .COLS   (LBP_OSD_COLS),
      .PRIOR_W(LBP_OSD_PRIOR_W),
      .CAND_W (LBP_OSD_CAND_W),
      .DW_W   (LBP_OSD_DW_W)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .met_start     (met_start),
      .met_prior     (met_prior),
      .met_flip      (met_flip),
      .sol_cand_valid(sol_cand_valid),
      .sol_cand_index(sol_cand_index),
      .sol_cand_last (sol_cand_last),
      .sol_cand_x    (sol_cand_x),
      .met_done      (met_done),
      .met_choice    (met_choice),
      .met_dw        (met_dw),
      .met_d         (met_d)
  );

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  string    seed_name;
  bit       failed;
  int       cycle;
  int       cov       [string];
  record_c  records   [$];

  // SCAN pass emulation
  segment_t issue_q   [$];
  segment_t issue_next;
  int       issue_pct = 100;
  bit       scan_ended;
  int       hold_run;

  // Rows expected at E0 from the collector, by value
  int       e0_expected[logic [ROW_W-1:0]];
  int       e0_seen;
  bit       e0_check;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: seed=%s %s", seed_name, reason);
    end
    $finish;
  endtask

  function automatic int urange(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void hit(input string name);
    cov[name] = cov.exists(name) ? cov[name] + 1 : 1;
  endfunction

  function automatic int weight_of(input record_c rec, input logic [COLS-1:0] x);
    int sum = 0;
    for (int col = 0; col < COLS; col++) begin
      if (x[col]) begin
        int prior;
        prior = int'($signed(rec.priors[col*PRIOR_W+:PRIOR_W]));
        sum += rec.flip[col] ? -prior : prior;
      end
    end
    return sum;
  endfunction

  // --------------------------------------------------------------------------
  // Vector file
  // --------------------------------------------------------------------------
  function automatic void split(input string line, ref string tokens[$]);
    int begin_at = -1;
    tokens.delete();
    for (int index = 0; index <= line.len(); index++) begin
      bit blank;
      blank = index == line.len() || line[index] == " " || line[index] == "\n" ||
          line[index] == 8'd13;
      if (blank && begin_at >= 0) begin
        tokens.push_back(line.substr(begin_at, index - 1));
        begin_at = -1;
      end else if (!blank && begin_at < 0) begin
        begin_at = index;
      end
    end
  endfunction

  task automatic read_records(input string path);
    int          handle;
    int          line_number = 0;
    string       line;
    string       tokens[$];
    logic [63:0] value;
    logic [15:0] dw_bits;
    logic [ROW_W-1:0] row;

    handle = $fopen(path, "r");
    if (handle == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(line, handle) > 0) begin
      record_c rec;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() < 11) fail($sformatf("%s:%0d has %0d fields", path, line_number,
                                             tokens.size()));
      rec = new();
      rec.name = $sformatf("record %0d", line_number);
      void'($sscanf(tokens[0], "%h", value));
      rec.width = int'(value);
      void'($sscanf(tokens[1], "%h", value));
      rec.count = int'(value);
      void'($sscanf(tokens[2], "%h", value));
      rec.order = int'(value);
      void'($sscanf(tokens[3], "%h", value));
      rec.consistent = value[0];
      void'($sscanf(tokens[4], "%h", rec.pivots));
      void'($sscanf(tokens[5], "%h", rec.osd0));
      void'($sscanf(tokens[6], "%h", value));
      rec.chosen = int'(value);
      void'($sscanf(tokens[7], "%h", rec.chosen_mask));
      void'($sscanf(tokens[8], "%h", dw_bits));
      rec.dw = int'($signed(dw_bits));
      void'($sscanf(tokens[9], "%h", rec.priors));
      void'($sscanf(tokens[10], "%h", rec.flip));
      if (tokens.size() != 11 + rec.count) begin
        fail($sformatf("%s:%0d holds %0d rows, count %0d", path, line_number, tokens.size() - 11,
                       rec.count));
      end
      for (int index = 0; index < rec.count; index++) begin
        void'($sscanf(tokens[11+index], "%h", row));
        rec.rows.push_back(row);
      end
      if (rec.width < 1 || rec.width > COLS || rec.order > LBP_OSD_MAX_ORDER) begin
        fail($sformatf("%s:%0d has width %0d, order %0d", path, line_number, rec.width,
                       rec.order));
      end
      records.push_back(rec);
    end
    $fclose(handle);
    if (records.size() == 0) fail($sformatf("no records in %s", path));
  endtask

  // --------------------------------------------------------------------------
  // SCAN pass: PC, HZ, RX and C1 as the scheduler moves them
  // --------------------------------------------------------------------------
  // A held HZ keeps PC and HZ and sends a bubble to RX. A segment marked
  // pause is issued only once the collector and the array are empty.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_pc      <= '0;
      seg_hz      <= '0;
      seg_rx      <= '0;
      seg_c1      <= '0;
      scan_ended  <= 1'b0;
      hold_run    <= 0;
    end else begin
      if (!col_hold_hz) begin
        issue_next = '0;
        if (issue_q.size() != 0 && urange(1, 100) <= issue_pct) begin
          if (!issue_q[0].pause ||
              (col_empty && !elim_busy && !seg_pc.valid && !seg_hz.valid && !seg_rx.valid)) begin
            issue_next = issue_q.pop_front();
            if (issue_next.pause) hit("last row after an idle collector");
          end
        end
        seg_pc <= issue_next;
        seg_hz <= seg_pc;
        seg_rx <= seg_hz;
      end else begin
        seg_rx <= '0;
      end
      seg_c1 <= seg_rx;

      // The pass ends as its last segment retires, two cycles after RX
      if (start) scan_ended <= 1'b0;
      else if (seg_c1.valid && seg_c1.final_seg) scan_ended <= 1'b1;

      hold_run <= col_hold_hz ? hold_run + 1 : 0;
      if (col_hold_hz) hit("collector hold");
      if (hold_run == 3) hit("hold of four cycles");
      if (!col_hold_hz && hold_run != 0 && u_collect.pending_q != '0) hit("release with rows waiting");
    end
  end

  // r_c is valid only with the group's last segment
  always @(*) begin
    row_flag_c1 = seg_c1.last ? seg_c1.flags : ~seg_c1.flags;
  end

  // Rows at E0 from the collector are looked up by value
  always @(posedge clk) begin
    if (rst_n && e0_check && !start && col_row_valid_e0) begin
      if (!e0_expected.exists(col_row_e0) || e0_expected[col_row_e0] == 0) begin
        fail($sformatf("unexpected row %h at E0, %0d seen", col_row_e0, e0_seen));
      end else begin
        e0_expected[col_row_e0]--;
        e0_seen++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Segments of one system
  // --------------------------------------------------------------------------
  // Rows go to random lanes of row groups of random length. Each set column
  // gets its own slot, and other slots hold non-local fields. A duplicate of
  // a column in a second slot must still give a single 1.
  task automatic build_segments(input record_c rec, input bit pause_last);
    int next_row = 0;
    while (next_row < rec.count) begin
      int               lanes_used;
      int               perm       [LANES];
      bit               has        [LANES];
      logic [ROW_W-1:0] lane_rows  [LANES];
      int               addrs;
      int               group_rows = 0;
      logic [FIELD_W-1:0] fields   [LANES][MAX_SEGS*SLOTS];
      bit               last_group;

      lanes_used = urange(1, LANES);
      if (urange(0, 3) == 0) lanes_used = LANES;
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

      // The last row goes alone into its own group when it is to arrive last
      if (pause_last && next_row == rec.count - 1) lanes_used = 1;
      for (int index = 0; index < lanes_used && next_row < rec.count; index++) begin
        if (pause_last && next_row == rec.count - 1 && group_rows != 0) break;
        has[perm[index]] = 1'b1;
        lane_rows[perm[index]] = rec.rows[next_row];
        next_row++;
        group_rows++;
      end
      last_group = next_row == rec.count;

      addrs = urange(1, 4);
      if (urange(0, 9) == 0) addrs = urange(5, 12);
      for (int lane = 0; lane < LANES; lane++) begin
        if (has[lane]) begin
          int need = ($countones(lane_rows[lane][COLS-1:0]) + 1 + SLOTS - 1) / SLOTS;
          if (need > addrs) addrs = need;
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < addrs * SLOTS; slot++) begin
          fields[lane][slot] = {1'b0, 6'(urange(0, COLS - 1))};
        end
        if (has[lane]) begin
          int free_slots[$];
          int last_col = -1;
          for (int slot = 0; slot < addrs * SLOTS; slot++) free_slots.push_back(slot);
          free_slots.shuffle();
          for (int col = 0; col < COLS; col++) begin
            if (lane_rows[lane][col]) begin
              fields[lane][free_slots.pop_front()] = {1'b1, 6'(col)};
              last_col = col;
            end
          end
          if (last_col >= 0 && free_slots.size() != 0 && urange(0, 3) == 0) begin
            fields[lane][free_slots.pop_front()] = {1'b1, 6'(last_col)};
            hit("duplicate slot in a row");
          end
        end
      end

      for (int addr = 0; addr < addrs; addr++) begin
        segment_t seg;
        seg = '0;
        seg.valid = 1'b1;
        seg.first = addr == 0;
        seg.last = addr == addrs - 1;
        seg.pause = pause_last && last_group && addr == 0;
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

  // --------------------------------------------------------------------------
  // One system through the array, the solver and the metric
  // --------------------------------------------------------------------------
  task automatic pulse_start();
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic feed_direct(input record_c rec);
    int gap_pct = urange(0, 2) == 0 ? 30 : 0;
    foreach (rec.rows[index]) begin
      @(posedge clk);
      while (urange(1, 100) <= gap_pct) begin
        tb_valid_e0 <= 1'b0;
        @(posedge clk);
      end
      tb_valid_e0 <= 1'b1;
      tb_row_e0   <= rec.rows[index];
    end
    @(posedge clk);
    tb_valid_e0 <= 1'b0;
    @(posedge clk);
    while (elim_busy) @(posedge clk);
  endtask

  task automatic feed_collector(input record_c rec, input bit pause_last);
    int waited = 0;
    int offered = 0;
    e0_expected.delete();
    foreach (rec.rows[index]) begin
      if (rec.rows[index] != '0) begin
        e0_expected[rec.rows[index]] = e0_expected.exists(rec.rows[index]) ?
            e0_expected[rec.rows[index]] + 1 : 1;
        offered++;
      end
    end
    e0_seen = 0;
    e0_check <= 1'b1;
    issue_pct = urange(0, 3) == 0 ? 60 : 100;
    build_segments(rec, pause_last);

    // Drain end: the pass has ended, the collector is empty and no stage
    // holds a row
    @(posedge clk);
    while (!(scan_ended && col_empty && !elim_busy)) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) fail($sformatf("%s: no drain end", rec.name));
    end
    e0_check <= 1'b0;
    if (e0_seen != offered) begin
      fail($sformatf("%s: drain end after %0d of %0d rows", rec.name, e0_seen, offered));
    end
  endtask

  task automatic solve_and_check(input record_c rec, input string how);
    logic [COLS-1:0] free_mask;
    int              free_total;
    int              expected_cands;
    int              cands = 0;
    int              waited = 0;
    int              dws[$];
    int              min_dw;

    if (elim_pivots !== rec.pivots) begin
      fail($sformatf("%s %s: pivots %h, expected %h", rec.name, how, elim_pivots, rec.pivots));
    end
    if (elim_inconsistent !== !rec.consistent) begin
      fail($sformatf("%s %s: inconsistent %b, expected %b", rec.name, how, elim_inconsistent,
                     !rec.consistent));
    end
    if (!rec.consistent) return;

    free_mask = ~rec.pivots & ~({COLS{1'b1}} << rec.width);
    free_total = $countones(free_mask);
    expected_cands = 1 + (rec.order < free_total ? rec.order : free_total);

    sol_cols  <= LBP_OSD_NCOL_W'(rec.width);
    sol_order <= LBP_OSD_ORDER_W'(rec.order);
    met_prior <= rec.priors;
    met_flip  <= rec.flip;
    @(posedge clk);
    sol_start <= 1'b1;
    @(posedge clk);
    sol_start <= 1'b0;
    while (!met_done) begin
      @(posedge clk);
      if (sol_cand_valid) begin
        if (sol_cand_index == 0 && sol_cand_x !== rec.osd0) begin
          fail($sformatf("%s %s: OSD-0 %h, expected %h", rec.name, how, sol_cand_x, rec.osd0));
        end
        dws.push_back(weight_of(rec, sol_cand_x));
        cands++;
      end
      waited++;
      if (waited > SOLVE_LIMIT) fail($sformatf("%s %s: no metric result", rec.name, how));
    end
    // met_done comes 2m + 72 cycles after the cycle of sol_start
    if (waited != 2 * (expected_cands - 1) + 72) begin
      fail($sformatf("%s %s: met_done after %0d cycles, m = %0d", rec.name, how, waited,
                     expected_cands - 1));
    end
    if (cands != expected_cands) begin
      fail($sformatf("%s %s: %0d candidates, expected %0d", rec.name, how, cands,
                     expected_cands));
    end
    if (int'(met_choice) != rec.chosen || met_d !== rec.chosen_mask ||
        int'($signed(met_dw)) != rec.dw) begin
      fail($sformatf("%s %s: chose %0d d %h dw %0d, expected %0d d %h dw %0d", rec.name, how,
                     met_choice, met_d, $signed(met_dw), rec.chosen, rec.chosen_mask, rec.dw));
    end

    // Tie-breaks seen
    min_dw = dws[0];
    foreach (dws[index]) if (dws[index] < min_dw) min_dw = dws[index];
    if (rec.chosen == 0 && dws.size() > 1) begin
      foreach (dws[index]) if (index > 0 && dws[index] == dws[0]) hit("tie kept OSD-0");
    end
    if (rec.chosen > 0) begin
      hit("order-1 candidate chosen");
      foreach (dws[index]) begin
        if (index > rec.chosen && dws[index] == min_dw) hit("tie kept the lower t");
      end
    end
    if (rec.order == 0) hit("order 0");
    if (free_total < rec.order) hit("fewer free columns than the order");
  endtask

  task automatic run_record(input record_c rec, input bit through_collector,
                            input bit pause_last);
    string how;
    how = through_collector ? "collector" : "direct";
    use_collector <= through_collector;
    pulse_start();
    if (through_collector) feed_collector(rec, pause_last);
    else feed_direct(rec);
    solve_and_check(rec, how);
  endtask

  // A start with rows still queued must leave no trace in the next system
  task automatic run_aborted(input record_c rec, input record_c next);
    use_collector <= 1'b1;
    pulse_start();
    e0_check <= 1'b0;
    build_segments(rec, 1'b0);
    while (!(issue_q.size() == 0 && !seg_pc.valid && !seg_hz.valid && !seg_rx.valid &&
             !seg_c1.valid)) begin
      @(posedge clk);
    end
    if (|u_collect.row_valid_q) hit("start with rows queued");
    if (elim_busy) hit("start with rows in the array");
    if (elim_inconsistent || elim_pivots != '0) hit("start with a used array");
    run_record(next, 1'b1, 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin : p_main
    string build_dir;
    string required[$];

    seed_name = lbp_seed_name();
    if (!$value$plusargs("build_dir=%s", build_dir)) fail("no +build_dir");
    process::self().srandom(lbp_seed_from_name(seed_name));
    $display("seed name %s, seed %08h, lanes %0d", seed_name, lbp_seed_from_name(seed_name),
             LANES);

    start         = 1'b0;
    sol_start     = 1'b0;
    sol_cols      = '0;
    sol_order     = '0;
    met_prior     = '0;
    met_flip      = '0;
    use_collector = 1'b0;
    tb_valid_e0   = 1'b0;
    tb_row_e0     = '0;
    e0_check      = 1'b0;

    read_records($sformatf("%s/%s.vectors", build_dir, seed_name));
    $display("%0d systems read", records.size());

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (records[index]) begin
      record_c rec;
      int rank_limit;
      rec = records[index];
      rank_limit = rec.width < rec.count ? rec.width : rec.count;
      if (rec.consistent) hit("consistent");
      else hit("inconsistent");
      if ($countones(rec.pivots) < rank_limit) hit("rank deficient");
      if (rec.count == 1) hit("one row");
      if (rec.count == 768) hit("768 rows");
      if (rec.width == COLS) hit("64 columns");
      else hit("fewer than 64 columns");
      foreach (rec.rows[row]) if (rec.rows[row] == {1'b1, {COLS{1'b0}}}) hit("zero row with r = 1");

      run_record(rec, 1'b0, 1'b0);
      run_record(rec, 1'b1, urange(0, 3) == 0);
      if (index % 10 == 3 && index + 1 < records.size()) run_aborted(rec, records[index+1]);
    end

    required = '{
        "consistent",
        "inconsistent",
        "rank deficient",
        "one row",
        "768 rows",
        "64 columns",
        "fewer than 64 columns",
        "zero row with r = 1",
        "collector hold",
        "hold of four cycles",
        "release with rows waiting",
        "last row after an idle collector",
        "duplicate slot in a row",
        "start with rows queued",
        "start with a used array",
        "tie kept OSD-0",
        "tie kept the lower t",
        "order-1 candidate chosen",
        "order 0",
        "fewer free columns than the order"
    };
    foreach (required[index]) begin
      if (!cov.exists(required[index])) fail($sformatf("coverage goal not reached: %s",
                                                       required[index]));
    end
    foreach (cov[name]) $display("cover %-36s %0d", name, cov[name]);
    $display("systems %0d, cycles %0d", records.size(), cycle);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
