// ============================================================================
// lbp_osd.v : localized OSD post-processor, step sequencer
// ============================================================================

module lbp_osd (
    clk,
    rst_n,
    host_cfg_osd_enable,
    host_cfg_osd_radius2,
    host_cfg_osd_order,
    host_cfg_osd_max_unsat,
    leg_osd_start,
    osd_done,
    osd_abort,
    osd_code,
    sel_best_unsat,
    sel_done,
    sel_flip,
    osd_pass_req,
    osd_pass_mode,
    sch_pass_done,
    sch_pass_abort,
    chk_unsat,
    chk_row_flag,
    sch_stall_iter,
    sch_stall_scan,
    vpu_hazard_hz,
    sch_valid_pc,
    sch_ctl_pc,
    sch_valid_hz,
    sch_ctl_hz,
    sch_valid_rx,
    sch_ctl_rx,
    vpu_scan_cn1,
    osd_hold_hz,
    osd_sweep_valid_sw0,
    osd_sweep_op_sw0,
    osd_sweep_step_sw0,
    osd_sweep_last_sw0,
    vpu_key_sw1,
    ctx_prior_sw1,
    cmt_dump_busy,
    osd_index_wr,
    osd_index_wr_id,
    osd_index_wr_col,
    osd_apply_d,
    osd_sel_req,
    osd_sel_unsat
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer LANES = LBP_LANES;
  localparam integer SLOTS = LBP_SLOTS;
  localparam integer FIELD_W = LBP_OSD_FIELD_W;
  localparam integer COLS = LBP_OSD_COLS;
  localparam integer COL_W = LBP_OSD_COL_W;
  localparam integer NCOL_W = LBP_OSD_NCOL_W;
  localparam integer ROW_W = LBP_OSD_ROW_W;
  localparam integer ORDER_W = LBP_OSD_ORDER_W;
  localparam integer CAND_W = LBP_OSD_CAND_W;
  localparam integer DW_W = LBP_OSD_DW_W;
  localparam integer KEY_W = LBP_OSD_KEY_W;
  localparam integer PRIOR_W = LBP_OSD_PRIOR_W;
  localparam integer POSITIONS = LBP_SWEEP_VARS;
  localparam integer VAR_W = LBP_VAR_W;
  localparam integer UNSAT_W = LBP_UNSAT_W;
  localparam integer CTL_W = LBP_CTL_W;
  localparam integer MODE_W = LBP_CTL_MODE_W;
  localparam integer OP_W = LBP_SWEEP_OP_W;
  localparam integer STEP_W = LBP_SWEEP_W;
  localparam integer CODE_W = LBP_OSD_CODE_W;
  localparam integer MAX_W = 7;
  localparam integer LAST_STEP_INT = LBP_SWEEP_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INT[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_ONE = 1;

  // The EVAL request follows the last APPLY step by LBP_SWEEP_LAT cycles
  localparam integer WAIT_W = 3;
  localparam integer WAIT_INT = LBP_SWEEP_LAT - 1;
  localparam [WAIT_W-1:0] WAIT_LOAD = WAIT_INT[WAIT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_ONE = 1;

  // One state a step. Steps 4 to 6 run inside the column selector, and
  // steps 10 and 11 inside the solver.
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_NEAR = 4'd1;
  localparam [STATE_W-1:0] ST_FAR = 4'd2;
  localparam [STATE_W-1:0] ST_SELECT = 4'd3;
  localparam [STATE_W-1:0] ST_INDEX = 4'd4;
  localparam [STATE_W-1:0] ST_SCAN = 4'd5;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd6;
  localparam [STATE_W-1:0] ST_SOLVE = 4'd7;
  localparam [STATE_W-1:0] ST_METRIC = 4'd8;
  localparam [STATE_W-1:0] ST_APPLY = 4'd9;
  localparam [STATE_W-1:0] ST_EVAL = 4'd10;
  localparam [STATE_W-1:0] ST_CHOOSE = 4'd11;

  input wire clk;
  input wire rst_n;
  input wire host_cfg_osd_enable;
  input wire host_cfg_osd_radius2;
  input wire [ORDER_W-1:0] host_cfg_osd_order;
  input wire [MAX_W-1:0] host_cfg_osd_max_unsat;
  input wire leg_osd_start;
  output reg osd_done;
  output reg osd_abort;
  output reg [CODE_W-1:0] osd_code;
  input wire [UNSAT_W-1:0] sel_best_unsat;
  input wire sel_done;
  input wire sel_flip;
  output reg osd_pass_req;
  output reg [MODE_W-1:0] osd_pass_mode;
  input wire sch_pass_done;
  input wire sch_pass_abort;
  input wire [UNSAT_W-1:0] chk_unsat;
  input wire [LANES-1:0] chk_row_flag;
  input wire sch_stall_iter;
  input wire sch_stall_scan;
  input wire [LBP_PLANES-1:0] vpu_hazard_hz;
  input wire sch_valid_pc;
  input wire sch_valid_hz;
  input wire sch_valid_rx;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CTL_W-1:0] sch_ctl_pc;
  input wire [CTL_W-1:0] sch_ctl_hz;
  input wire [CTL_W-1:0] sch_ctl_rx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANES*SLOTS*FIELD_W-1:0] vpu_scan_cn1;
  output wire osd_hold_hz;
  output wire osd_sweep_valid_sw0;
  output wire [OP_W-1:0] osd_sweep_op_sw0;
  output wire [STEP_W-1:0] osd_sweep_step_sw0;
  output wire osd_sweep_last_sw0;
  input wire [POSITIONS*KEY_W-1:0] vpu_key_sw1;
  input wire [POSITIONS*PRIOR_W-1:0] ctx_prior_sw1;
  input wire cmt_dump_busy;
  output wire osd_index_wr;
  output wire [VAR_W-1:0] osd_index_wr_id;
  output wire [COL_W-1:0] osd_index_wr_col;
  output wire [COLS-1:0] osd_apply_d;
  output reg osd_sel_req;
  output reg [UNSAT_W-1:0] osd_sel_unsat;

  // ==========================================================================
  // Segment bits of SCAN passes
  // ==========================================================================
  wire seg_valid_pc;
  wire seg_valid_hz;
  wire seg_valid_rx;
  reg  seg_valid_c1_q;
  reg  seg_first_c1_q;
  reg  seg_last_c1_q;

  assign seg_valid_pc = sch_valid_pc & (sch_ctl_pc[LBP_CTL_MODE_LSB+:MODE_W] == LBP_MODE_SCAN);
  assign seg_valid_hz = sch_valid_hz & (sch_ctl_hz[LBP_CTL_MODE_LSB+:MODE_W] == LBP_MODE_SCAN);
  assign seg_valid_rx = sch_valid_rx & (sch_ctl_rx[LBP_CTL_MODE_LSB+:MODE_W] == LBP_MODE_SCAN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_c1_q <= 1'b0;
    end else begin
      seg_valid_c1_q <= seg_valid_rx;
    end
  end

  always @(posedge clk) begin
    seg_first_c1_q <= sch_ctl_rx[LBP_CTL_GRP_FIRST];
    seg_last_c1_q  <= sch_ctl_rx[LBP_CTL_GRP_LAST];
  end

  // ==========================================================================
  // Submodules
  // ==========================================================================
  reg                     clear_q;
  reg                     select_start_q;
  reg                     solve_start_q;
  reg  [     STATE_W-1:0] state_q;

  wire                    sch_stall;
  wire                    index_start;
  wire                    csel_key_valid_sw0;
  wire [      STEP_W-1:0] csel_key_step_sw0;
  wire                    csel_busy;
  wire                    csel_done;
  wire [      NCOL_W-1:0] csel_count;
  wire [  COLS*VAR_W-1:0] csel_index;
  wire [        COLS-1:0] csel_flip;
  wire [COLS*PRIOR_W-1:0] csel_prior;
  wire                    idx_busy;
  wire                    idx_done;
  wire                    col_row_valid_e0;
  wire [       ROW_W-1:0] col_row_e0;
  wire                    col_empty;
  wire [        COLS-1:0] elim_pivots;
  wire [  COLS*ROW_W-1:0] elim_basis;
  wire                    elim_inconsistent;
  wire                    elim_busy;
  wire                    sol_busy;
  wire [      CAND_W-1:0] sol_free_count;
  wire                    sol_cand_valid;
  wire [      CAND_W-1:0] sol_cand_index;
  wire                    sol_cand_last;
  wire [        COLS-1:0] sol_cand_x;
  wire                    met_done;
  wire [      CAND_W-1:0] met_choice;
  wire [        DW_W-1:0] met_dw;

  // The index writes follow the selector's done pulse, which is a register
  assign index_start = (state_q == ST_SELECT) & csel_done;

  lbp_osd_select u_select (
      .clk               (clk),
      .rst_n             (rst_n),
      .csel_start        (select_start_q),
      .osd_radius2       (host_cfg_osd_radius2),
      .csel_key_valid_sw0(csel_key_valid_sw0),
      .csel_key_step_sw0 (csel_key_step_sw0),
      .vpu_key_sw1       (vpu_key_sw1),
      .ctx_prior_sw1     (ctx_prior_sw1),
      .csel_busy         (csel_busy),
      .csel_done         (csel_done),
      .csel_count        (csel_count),
      .csel_index        (csel_index),
      .csel_flip         (csel_flip),
      .csel_prior        (csel_prior)
  );

  lbp_osd_index u_index (
      .clk             (clk),
      .rst_n           (rst_n),
      .idx_start       (index_start),
      .csel_count      (csel_count),
      .csel_index      (csel_index),
      .osd_index_wr    (osd_index_wr),
      .osd_index_wr_id (osd_index_wr_id),
      .osd_index_wr_col(osd_index_wr_col),
      .idx_busy        (idx_busy),
      .idx_done        (idx_done)
  );

  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  lbp_osd_collect u_collect (
      .clk             (clk),
      .rst_n           (rst_n),
      .col_start       (clear_q),
      .sch_stall       (sch_stall),
      .seg_valid_pc    (seg_valid_pc),
      .seg_last_pc     (sch_ctl_pc[LBP_CTL_GRP_LAST]),
      .seg_valid_hz    (seg_valid_hz),
      .seg_last_hz     (sch_ctl_hz[LBP_CTL_GRP_LAST]),
      .seg_valid_rx    (seg_valid_rx),
      .seg_last_rx     (sch_ctl_rx[LBP_CTL_GRP_LAST]),
      .seg_valid_c1    (seg_valid_c1_q),
      .seg_first_c1    (seg_first_c1_q),
      .seg_last_c1     (seg_last_c1_q),
      .vpu_scan_cn1    (vpu_scan_cn1),
      .chk_row_flag    (chk_row_flag),
      .col_hold_hz     (osd_hold_hz),
      .col_row_valid_e0(col_row_valid_e0),
      .col_row_e0      (col_row_e0),
      .col_empty       (col_empty)
  );

  lbp_osd_eliminate u_eliminate (
      .clk              (clk),
      .rst_n            (rst_n),
      .elim_start       (clear_q),
      .row_valid_e0     (col_row_valid_e0),
      .row_e0           (col_row_e0),
      .elim_pivots      (elim_pivots),
      .elim_basis       (elim_basis),
      .elim_inconsistent(elim_inconsistent),
      .elim_busy        (elim_busy)
  );

  lbp_osd_solve u_solve (
      .clk           (clk),
      .rst_n         (rst_n),
      .sol_start     (solve_start_q),
      .sol_cols      (csel_count),
      .sol_order     (host_cfg_osd_order),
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
      .met_start     (solve_start_q),
      .met_prior     (csel_prior),
      .met_flip      (csel_flip),
      .sol_cand_valid(sol_cand_valid),
      .sol_cand_index(sol_cand_index),
      .sol_cand_last (sol_cand_last),
      .sol_cand_x    (sol_cand_x),
      .met_done      (met_done),
      .met_choice    (met_choice),
      .met_dw        (met_dw),
      .met_d         (osd_apply_d)
  );

  // Busy flags, the free count, the choice and dw are read by the bound
  // checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status;
  assign unused_status = ^{csel_busy, idx_busy, sol_busy, sol_free_count, met_choice, met_dw};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // APPLY sweep
  // ==========================================================================
  reg               apply_active_q;
  reg               apply_started_q;
  reg  [STEP_W-1:0] apply_step_q;
  reg  [WAIT_W-1:0] apply_wait_q;
  reg               apply_go;
  wire              apply_last;

  assign apply_last = apply_step_q == LAST_STEP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_active_q <= 1'b0;
      apply_step_q   <= {STEP_W{1'b0}};
      apply_wait_q   <= {WAIT_W{1'b0}};
    end else if (apply_go) begin
      apply_active_q <= 1'b1;
      apply_step_q   <= {STEP_W{1'b0}};
    end else if (apply_active_q) begin
      if (apply_last) begin
        apply_active_q <= 1'b0;
        apply_wait_q   <= WAIT_LOAD;
      end else begin
        apply_step_q <= apply_step_q + STEP_ONE;
      end
    end else if (apply_wait_q != {WAIT_W{1'b0}}) begin
      apply_wait_q <= apply_wait_q - WAIT_ONE;
    end
  end

  // KEY steps come from the selector, APPLY steps from this unit
  assign osd_sweep_valid_sw0 = csel_key_valid_sw0 | apply_active_q;
  assign osd_sweep_op_sw0 = apply_active_q ? LBP_SWEEP_APPLY :
      (csel_key_valid_sw0 ? LBP_SWEEP_KEY : LBP_SWEEP_NONE);
  assign osd_sweep_step_sw0 = apply_active_q ? apply_step_q : csel_key_step_sw0;
  assign osd_sweep_last_sw0 = apply_active_q & apply_last;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  reg                pass_open_q;
  reg  [STATE_W-1:0] state_next;
  reg                pass_go;
  reg  [ MODE_W-1:0] pass_go_mode;
  reg                clear_go;
  reg                select_go;
  reg                solve_go;
  reg                sel_go;
  reg                finish;
  reg                abort;
  reg  [ CODE_W-1:0] finish_code;

  wire               pass_end;
  wire               skip;
  wire               drained;

  assign pass_end = pass_open_q & sch_pass_done;
  assign skip = sel_best_unsat > {{(UNSAT_W - MAX_W) {1'b0}}, host_cfg_osd_max_unsat};
  assign drained = col_empty & ~elim_busy;

  always @(*) begin
    state_next   = state_q;
    pass_go      = 1'b0;
    pass_go_mode = LBP_MODE_EVAL;
    clear_go     = 1'b0;
    select_go    = 1'b0;
    solve_go     = 1'b0;
    apply_go     = 1'b0;
    sel_go       = 1'b0;
    finish       = 1'b0;
    abort        = 1'b0;
    finish_code  = LBP_OSD_NOT_RUN;

    case (state_q)
      // Hand-over. A start with the post-processor disabled is handed back
      // as not run, so the leg controller never waits on it.
      ST_IDLE: begin
        if (leg_osd_start) begin
          if (!host_cfg_osd_enable) begin
            finish      = 1'b1;
            finish_code = LBP_OSD_NOT_RUN;
          end else if (skip) begin
            finish      = 1'b1;
            finish_code = LBP_OSD_SKIPPED;
          end else begin
            clear_go     = 1'b1;
            pass_go      = 1'b1;
            pass_go_mode = LBP_MODE_MARK_NEAR;
            state_next   = ST_NEAR;
          end
        end
      end

      ST_NEAR: begin
        if (pass_end) begin
          if (sch_pass_abort) begin
            abort = 1'b1;
          end else if (host_cfg_osd_radius2) begin
            pass_go      = 1'b1;
            pass_go_mode = LBP_MODE_MARK_FAR;
            state_next   = ST_FAR;
          end else begin
            select_go  = 1'b1;
            state_next = ST_SELECT;
          end
        end
      end

      ST_FAR: begin
        if (pass_end) begin
          if (sch_pass_abort) begin
            abort = 1'b1;
          end else begin
            select_go  = 1'b1;
            state_next = ST_SELECT;
          end
        end
      end

      ST_SELECT: begin
        if (csel_done) begin
          state_next = ST_INDEX;
        end
      end

      // The SCAN request follows the landing of the last index write
      ST_INDEX: begin
        if (idx_done) begin
          pass_go      = 1'b1;
          pass_go_mode = LBP_MODE_SCAN;
          state_next   = ST_SCAN;
        end
      end

      ST_SCAN: begin
        if (pass_end) begin
          if (sch_pass_abort) begin
            abort = 1'b1;
          end else begin
            state_next = ST_DRAIN;
          end
        end
      end

      ST_DRAIN: begin
        if (drained) begin
          if (elim_inconsistent) begin
            finish      = 1'b1;
            finish_code = LBP_OSD_INCONSIST;
          end else begin
            solve_go   = 1'b1;
            state_next = ST_SOLVE;
          end
        end
      end

      ST_SOLVE: begin
        if (sol_cand_valid) begin
          state_next = ST_METRIC;
        end
      end

      // APPLY writes the non-best array, which a dump may still be reading
      ST_METRIC: begin
        if (met_done) begin
          apply_go   = ~cmt_dump_busy;
          state_next = ST_APPLY;
        end
      end

      ST_APPLY: begin
        if (!apply_started_q) begin
          apply_go = ~cmt_dump_busy;
        end else if (apply_started_q && !apply_active_q && apply_wait_q == WAIT_ONE) begin
          pass_go      = 1'b1;
          pass_go_mode = LBP_MODE_EVAL;
          state_next   = ST_EVAL;
        end
      end

      ST_EVAL: begin
        if (pass_end) begin
          if (sch_pass_abort) begin
            abort = 1'b1;
          end else begin
            sel_go     = 1'b1;
            state_next = ST_CHOOSE;
          end
        end
      end

      ST_CHOOSE: begin
        if (sel_done) begin
          finish      = 1'b1;
          finish_code = sel_flip ? LBP_OSD_SOLVED : LBP_OSD_NOT_BETTER;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    if (finish || abort) begin
      state_next = ST_IDLE;
    end
  end

  // ==========================================================================
  // Sequencer state, requests and outcome
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      pass_open_q     <= 1'b0;
      osd_pass_req    <= 1'b0;
      osd_pass_mode   <= LBP_MODE_EVAL;
      clear_q         <= 1'b0;
      select_start_q  <= 1'b0;
      solve_start_q   <= 1'b0;
      apply_started_q <= 1'b0;
      osd_sel_req     <= 1'b0;
      osd_sel_unsat   <= {UNSAT_W{1'b0}};
      osd_done        <= 1'b0;
      osd_abort       <= 1'b0;
      osd_code        <= LBP_OSD_NOT_RUN;
    end else begin
      state_q        <= state_next;
      osd_pass_req   <= pass_go;
      clear_q        <= clear_go;
      select_start_q <= select_go;
      solve_start_q  <= solve_go;
      osd_sel_req    <= sel_go;
      osd_done       <= finish;
      osd_abort      <= abort;

      if (pass_go) begin
        osd_pass_mode <= pass_go_mode;
      end

      if (pass_go) begin
        pass_open_q <= 1'b1;
      end else if (sch_pass_done) begin
        pass_open_q <= 1'b0;
      end

      if (state_next != ST_APPLY) begin
        apply_started_q <= 1'b0;
      end else if (apply_go) begin
        apply_started_q <= 1'b1;
      end

      if (state_q == ST_EVAL && pass_end) begin
        osd_sel_unsat <= chk_unsat;
      end

      if (leg_osd_start && state_q == ST_IDLE) begin
        osd_code <= LBP_OSD_NOT_RUN;
      end
      if (finish) begin
        osd_code <= finish_code;
      end
      if (abort) begin
        osd_code <= LBP_OSD_NOT_RUN;
      end
    end
  end

endmodule
