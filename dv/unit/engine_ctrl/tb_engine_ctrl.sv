// ============================================================================
// tb_engine_ctrl.sv : unit testbench for the engine control units
// ============================================================================

`include "lbp_seed.svh"

module tb_engine_ctrl;

  // The models compute in int and use the low bits of indices, Verilator
  // reports class members as unused, and the monitors update model state
  // with blocking assignments. Stimulus tasks and stand-ins share a few
  // control variables that start from declared values.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVEN */
  /* verilator lint_off PROCASSINIT */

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
  localparam int SEG_W = LBP_SEG_W;
  localparam int SEGS_W = LANES * SEG_W;
  localparam int VARS = LBP_VARS;
  localparam int CHECKS = LBP_CHECKS;
  localparam int BANKS = LBP_BANKS;
  localparam int ENTRIES = LBP_ENTRIES;
  localparam int STEPS = LBP_SWEEP_STEPS;
  localparam int POSITIONS = LBP_SWEEP_VARS;
  localparam int ADDRS = LBP_SEG_ADDRS;
  localparam int GAMMA_W = LBP_GAMMA_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int FLIGHT = LBP_FLIGHT_DEPTH;
  localparam int LAT = LBP_SWEEP_LAT;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int PASS_TIMEOUT = 4000;
  localparam int JOB_TIMEOUT = 400_000;
  localparam int MAX_ERRORS = 20;

  localparam logic [CTL_W-1:0] END_MARK = (1 << LBP_CTL_GRP_LAST) | (1 << LBP_CTL_PASS_LAST);

  // Pass kinds, as the testbench sees them
  typedef enum int {
    KIND_NONE,
    KIND_TB,
    KIND_LEG,
    KIND_CMT
  } pass_kind_e;

  // One stage occupancy seen by the monitor
  typedef struct {
    longint           cycle;
    int               addr;
    logic [CTL_W-1:0] ctl;
  } stage_t;

  // Row of the table: its check and its variables
  typedef struct {
    int check;
    int group;
    int vars[$];
  } row_t;

  // Job settings
  typedef struct {
    string name;
    int    windows;
    int    legs;
    int    target;
    int    gamma_min;
    int    gamma_max;
    int    caps[16];
    int    seed;
    int    abandon_after;
    bit    layered;
  } job_t;

  // Script of one window: per leg, the hard decisions that the posterior
  // stand-in shows in each iteration, and the events around it
  class window_plan;
    bit              framing_error;
    int              abort_leg;
    int              abort_iter;
    int              abort_addr;
    int              ready_delay;
    int              release_delay;
    bit              release_with_pass;
    int              dump_cycles;
    bit              swap_at_release;
    bit              swap_in_ready;
    bit [CHECKS-1:0] syndrome;
    bit [  VARS-1:0] error_bits;
    bit [  VARS-1:0] decision        [16][$];

    function new();
      abort_leg     = -1;
      abort_iter    = -1;
      abort_addr    = 0;
      ready_delay   = 0;
      release_delay = 2;
      dump_cycles   = 0;
    endfunction
  endclass

  // Expected outcome of one window
  typedef struct {
    string         events[$];
    bit            error;
    int            code;
    int            legs;
    int            iters;
    int            best_unsat;
    int            best_weight;
    int            found;
    bit [VARS-1:0] best_bits;
    int            osd;
  } window_expect_t;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic                      clk;
  // The testbench samples the reset it drives into asynchronous reset pins
  /* verilator lint_off SYNCASYNCNET */
  logic                      rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  logic                      host_job_start = 1'b0;
  logic [              31:0] host_job_seed = '0;
  logic                      host_cfg_flooding = 1'b1;
  logic [     LBP_LEG_W-1:0] host_cfg_legs = 5'd1;
  logic [     LBP_LEG_W-1:0] host_cfg_sol_target = 5'd1;
  logic [       GAMMA_W-1:0] host_cfg_gamma_min = '0;
  logic [       GAMMA_W-1:0] host_cfg_gamma_max = '0;
  logic [  16*LBP_CAP_W-1:0] host_cfg_caps = '0;
  logic                      host_swap_req = 1'b0;

  logic [               8:0] ctx_l_it = 9'd1;
  logic [               8:0] ctx_l_cm = 9'd0;
  logic [        SEGS_W-1:0] ctx_seg_dec = '0;
  logic [    LBP_DESC_W-1:0] ctx_desc_dec = '0;
  logic [             511:0] ctx_prior_sw1 = '0;

  logic                      ing_win_ready = 1'b0;
  logic [              15:0] ing_win_index = '0;
  logic                      ing_win_last = 1'b0;
  logic                      ing_win_error = 1'b0;
  logic [        CHECKS-1:0] ing_syndrome = '0;

  logic                      emem_conflict;
  logic [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx = '0;
  logic [LBP_LANE_SLOTS-1:0] vpu_bit_rx = '0;
  logic [    LBP_PLANES-1:0] vpu_hazard_hz;
  logic [              63:0] vpu_cand_sw1 = '0;

  // Post-processor stand-in, idle unless a test enables it
  logic                      host_cfg_osd_enable = 1'b0;
  wire  [               2:0] leg_win_osd;
  wire                       leg_osd_start;
  wire                       leg_osd_active;
  logic                      osd_done = 1'b0;
  logic                      osd_abort = 1'b0;
  logic [               2:0] osd_code = '0;
  logic                      osd_pass_req = 1'b0;
  logic [               2:0] osd_pass_mode = '0;
  logic                      osd_sweep_valid_sw0 = 1'b0;
  logic [               2:0] osd_sweep_op_sw0 = '0;
  logic [   LBP_SWEEP_W-1:0] osd_sweep_step_sw0 = '0;
  logic                      osd_sweep_last_sw0 = 1'b0;
  logic                      osd_sel_req = 1'b0;
  logic [   LBP_UNSAT_W-1:0] osd_sel_unsat = '0;
  logic [              63:0] vpu_apply_sw3 = '0;

  // Stand-in script: per hand-over the candidate that its APPLY sweep
  // writes, or an abort, taken by the window model in the same order
  bit                        osd_stub_on = 1'b0;
  bit                        osd_abort_script[$];
  int                        osd_kind_script[$];
  bit                        osd_applied_abort[$];
  bit        [   VARS-1:0]   osd_applied_bits[$];
  int                        osd_handovers = 0;

  logic                      cmt_pass_req = 1'b0;
  logic                      cmt_win_release = 1'b0;
  logic                      cmt_dump_busy = 1'b0;
  logic                      cmt_job_done = 1'b0;
  logic                      cmt_ctx_busy = 1'b0;

  logic                      tb_pass_req = 1'b0;
  logic [LBP_CTL_MODE_W-1:0] tb_pass_mode = LBP_MODE_ITER;
  logic                      tb_pass_first = 1'b0;
  logic [     LBP_CAP_W-1:0] tb_pass_cap = 8'd1;

  wire                       sch_leg_req;
  wire  [LBP_CTL_MODE_W-1:0] sch_leg_mode;
  wire                       sch_leg_first;
  wire  [     LBP_CAP_W-1:0] sch_leg_cap;
  wire                       sch_pass_req;
  wire  [LBP_CTL_MODE_W-1:0] sch_pass_mode;
  wire                       leg_req;
  wire  [LBP_CTL_MODE_W-1:0] leg_mode;

  wire                       sch_issue_free;
  wire                       sch_issue_decide;
  wire  [               1:0] sch_issue_id;
  wire                       sch_ctx_rd_tf;
  wire  [LBP_SEG_ADDR_W-1:0] sch_addr_tf;
  wire                       sch_stall_iter;
  wire                       sch_stall_scan;
  wire                       sch_stall;
  wire                       sch_pass_start;
  wire                       sch_valid_dec;
  wire  [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  wire  [         CTL_W-1:0] sch_ctl_dec;
  wire                       sch_valid_pc;
  wire  [         CTL_W-1:0] sch_ctl_pc;
  wire                       sch_valid_hz;
  wire  [         CTL_W-1:0] sch_ctl_hz;
  wire  [LBP_SEG_ADDR_W-1:0] sch_addr_pc;
  logic [LBP_SEG_ADDR_W-1:0] sch_addr_hz;
  wire                       sch_valid_rx;
  wire  [         CTL_W-1:0] sch_ctl_rx;
  wire                       sch_valid_cn1;
  wire  [         CTL_W-1:0] sch_ctl_cn1;
  wire                       sch_valid_cn2;
  wire  [         CTL_W-1:0] sch_ctl_cn2;
  wire                       sch_valid_fn;
  wire  [         CTL_W-1:0] sch_ctl_fn;
  wire                       sch_valid_out_early;
  wire                       sch_valid_out;
  wire  [         CTL_W-1:0] sch_ctl_out;
  wire                       sch_valid_wx;
  wire  [         CTL_W-1:0] sch_ctl_wx;
  wire                       sch_valid_wb;
  wire  [         CTL_W-1:0] sch_ctl_wb;
  wire  [LBP_SEG_ADDR_W-1:0] sch_addr_wx;
  logic [LBP_SEG_ADDR_W-1:0] sch_addr_wb;
  wire                       sch_busy;
  wire                       sch_pass_done;
  wire                       sch_pass_abort;
  wire  [LBP_ERR_CODE_W-1:0] sch_abort_code;
  wire  [     LBP_CAP_W-1:0] sch_run_iters;
  wire                       sch_run_converged;
  wire                       sch_hold_cycle;

  wire  [         LANES-1:0] chk_syn_bit_rx;
  wire  [   LBP_UNSAT_W-1:0] chk_unsat;
  wire  [        CHECKS-1:0] chk_fold;
  wire                       chk_iter_fail;
  wire  [               1:0] chk_iter_id;
  wire  [         LANES-1:0] chk_row_flag;
  logic                      osd_hold_hz;

  wire                       leg_take_ready;
  wire                       leg_take_error;
  wire                       leg_win_take;
  wire                       leg_ctx_busy;
  wire                       leg_pass_req;
  wire  [LBP_CTL_MODE_W-1:0] leg_pass_mode;
  wire                       leg_pass_first_iter;
  wire  [     LBP_CAP_W-1:0] leg_pass_cap;
  wire                       leg_capture_arm;
  wire                       leg_capture_snap;
  wire                       leg_sweep_valid_sw0;
  wire  [LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  wire  [   LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  wire                       leg_sweep_mix_sw0;
  wire                       leg_sweep_last_sw0;
  wire                       sweep_valid_sw0;
  wire  [LBP_SWEEP_OP_W-1:0] sweep_op_sw0;
  wire  [   LBP_SWEEP_W-1:0] sweep_step_sw0;
  wire                       sweep_last_sw0;
  wire  [64*LBP_GAMMA_W-1:0] leg_gamma_sw1;
  wire                       leg_win_start;
  wire                       leg_sel_req;
  wire  [   LBP_UNSAT_W-1:0] leg_sel_unsat;
  wire                       leg_win_done;
  wire  [              15:0] leg_win_index;
  wire                       leg_win_last;
  wire                       leg_win_error;
  wire  [LBP_ERR_CODE_W-1:0] leg_win_err_code;
  wire  [     LBP_LEG_W-1:0] leg_win_legs;
  wire  [LBP_ITER_CNT_W-1:0] leg_win_iters;

  wire                       sel_done;
  wire                       sel_flip;
  wire  [     LBP_LEG_W-1:0] sel_found;
  wire  [   LBP_UNSAT_W-1:0] sel_best_unsat;
  wire  [  LBP_WEIGHT_W-1:0] sel_best_weight;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Scheduler-only tests drive the leg request port directly while the leg
  // controller is idle
  assign sch_leg_req   = leg_pass_req | tb_pass_req;
  assign sch_leg_mode  = tb_pass_req ? tb_pass_mode : leg_pass_mode;
  assign sch_leg_first = tb_pass_req ? tb_pass_first : leg_pass_first_iter;
  assign sch_leg_cap   = tb_pass_req ? tb_pass_cap : leg_pass_cap;

  // Requests and sweeps as the engine units merge them with those of the
  // post-processor stand-in, for the monitors
  assign sch_pass_req    = sch_leg_req | (leg_osd_active & osd_pass_req);
  assign sch_pass_mode   = leg_osd_active ? osd_pass_mode : sch_leg_mode;
  assign leg_req         = leg_pass_req | (leg_osd_active & osd_pass_req);
  assign leg_mode        = leg_osd_active ? osd_pass_mode : leg_pass_mode;
  assign sweep_valid_sw0 = leg_sweep_valid_sw0 | (leg_osd_active & osd_sweep_valid_sw0);
  assign sweep_op_sw0    = leg_osd_active ?
      (osd_sweep_valid_sw0 ? osd_sweep_op_sw0 : LBP_SWEEP_NONE) : leg_sweep_op_sw0;
  assign sweep_step_sw0  = leg_osd_active ? osd_sweep_step_sw0 : leg_sweep_step_sw0;
  assign sweep_last_sw0  = leg_sweep_last_sw0 |
      (leg_osd_active & osd_sweep_valid_sw0 & osd_sweep_last_sw0);

  lbp_sched u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_cfg_flooding  (host_cfg_flooding),
      .ctx_l_it           (ctx_l_it),
      .ctx_l_cm           (ctx_l_cm),
      .leg_pass_req       (sch_leg_req),
      .leg_pass_mode      (sch_leg_mode),
      .leg_pass_first_iter(sch_leg_first),
      .leg_pass_cap       (sch_leg_cap),
      .leg_osd_active     (leg_osd_active),
      .osd_pass_req       (osd_pass_req),
      .osd_pass_mode      (osd_pass_mode),
      .cmt_pass_req       (cmt_pass_req),
      .ctx_desc_dec       (ctx_desc_dec),
      .emem_conflict      (emem_conflict),
      .vpu_hazard_hz      (vpu_hazard_hz),
      .osd_hold_hz        (osd_hold_hz),
      .chk_iter_fail      (chk_iter_fail),
      .chk_iter_id        (chk_iter_id),
      .sch_issue_free     (sch_issue_free),
      .sch_issue_decide   (sch_issue_decide),
      .sch_issue_id       (sch_issue_id),
      .sch_addr_tf        (sch_addr_tf),
      .sch_stall_iter     (sch_stall_iter),
      .sch_stall_scan     (sch_stall_scan),
      .sch_pass_start     (sch_pass_start),
      .sch_valid_dec      (sch_valid_dec),
      .sch_mode_dec       (sch_mode_dec),
      .sch_valid_pc       (sch_valid_pc),
      .sch_ctl_pc         (sch_ctl_pc),
      .sch_addr_pc        (sch_addr_pc),
      .sch_valid_hz       (sch_valid_hz),
      .sch_ctl_hz         (sch_ctl_hz),
      .sch_valid_rx       (sch_valid_rx),
      .sch_ctl_rx         (sch_ctl_rx),
      .sch_valid_cn1      (sch_valid_cn1),
      .sch_ctl_cn1        (sch_ctl_cn1),
      .sch_valid_cn2      (sch_valid_cn2),
      .sch_ctl_cn2        (sch_ctl_cn2),
      .sch_valid_fn       (sch_valid_fn),
      .sch_ctl_fn         (sch_ctl_fn),
      .sch_valid_out_early(sch_valid_out_early),
      .sch_valid_out      (sch_valid_out),
      .sch_ctl_out        (sch_ctl_out),
      .sch_valid_wx       (sch_valid_wx),
      .sch_ctl_wx         (sch_ctl_wx),
      .sch_addr_wx        (sch_addr_wx),
      .sch_valid_wb       (sch_valid_wb),
      .sch_ctl_wb         (sch_ctl_wb),
      .sch_busy           (sch_busy),
      .sch_pass_done      (sch_pass_done),
      .sch_pass_abort     (sch_pass_abort),
      .sch_abort_code     (sch_abort_code),
      .sch_run_iters      (sch_run_iters),
      .sch_run_converged  (sch_run_converged),
      .sch_hold_cycle     (sch_hold_cycle)
  );

  // Stall and TF read as the context store and the other units form them.
  // The monitors also take the full DEC control word from inside.
  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  assign sch_ctx_rd_tf = (sch_issue_free | (sch_issue_decide & chk_iter_fail &
      (chk_iter_id == sch_issue_id))) & ~sch_stall;
  assign sch_ctl_dec = u_sched.sch_ctl_dec;

  // The scheduler keeps no HZ or WB address, so the testbench rebuilds them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_addr_hz <= '0;
      sch_addr_wb <= '0;
    end else begin
      if (!sch_stall) sch_addr_hz <= sch_addr_pc;
      sch_addr_wb <= sch_addr_wx;
    end
  end

  lbp_synd_check u_synd_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .sch_stall_iter    (sch_stall_iter),
      .sch_stall_scan    (sch_stall_scan),
      .vpu_hazard_hz     (vpu_hazard_hz),
      .osd_hold_hz       (osd_hold_hz),
      .sch_pass_start    (sch_pass_start),
      .sch_valid_dec     (sch_valid_dec),
      .sch_mode_dec      (sch_mode_dec),
      .sch_valid_rx      (sch_valid_rx),
      .sch_ctl_rx        (sch_ctl_rx),
      .ctx_seg_dec       (ctx_seg_dec),
      .ing_syndrome      (ing_syndrome),
      .emem_slot_valid_rx(emem_slot_valid_rx),
      .vpu_bit_rx        (vpu_bit_rx),
      .chk_syn_bit_rx    (chk_syn_bit_rx),
      .chk_unsat         (chk_unsat),
      .chk_fold          (chk_fold),
      .chk_iter_fail     (chk_iter_fail),
      .chk_iter_id       (chk_iter_id),
      .chk_row_flag      (chk_row_flag)
  );

  lbp_leg_ctrl u_leg_ctrl (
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
      .host_cfg_osd_enable(host_cfg_osd_enable),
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
      .osd_done           (osd_done),
      .osd_abort          (osd_abort),
      .osd_code           (osd_code)
  );

  // Take and snapshot capture as the ingest and posterior units form them.
  // The swap request goes to the leg controller as a pending swap outside
  // a running job.
  assign leg_win_take = ~host_swap_req & ing_win_ready &
      (leg_take_ready | (leg_take_error & ing_win_error));
  assign leg_capture_snap = leg_capture_arm & ~host_cfg_flooding;

  lbp_sol_select u_sol_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .leg_win_start      (leg_win_start),
      .leg_sweep_valid_sw0(leg_sweep_valid_sw0),
      .leg_sweep_op_sw0   (leg_sweep_op_sw0),
      .leg_sweep_last_sw0 (leg_sweep_last_sw0),
      .ctx_prior_sw1      (ctx_prior_sw1),
      .vpu_cand_sw1       (vpu_cand_sw1),
      .vpu_apply_sw3      (vpu_apply_sw3),
      .leg_sel_req        (leg_sel_req),
      .leg_sel_unsat      (leg_sel_unsat),
      .leg_osd_active     (leg_osd_active),
      .osd_sel_req        (osd_sel_req),
      .osd_sel_unsat      (osd_sel_unsat),
      .osd_sweep_valid_sw0(osd_sweep_valid_sw0),
      .osd_sweep_op_sw0   (osd_sweep_op_sw0),
      .osd_sweep_last_sw0 (osd_sweep_last_sw0),
      .sel_done           (sel_done),
      .sel_flip           (sel_flip),
      .sel_found          (sel_found),
      .sel_best_unsat     (sel_best_unsat),
      .sel_best_weight    (sel_best_weight)
  );

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------
  bind lbp_sched lbp_sched_checker #(
      .CTL_W       (LBP_CTL_W),
      .ADDR_W      (LBP_SEG_ADDR_W),
      .CODE_W      (LBP_ERR_CODE_W),
      .PLANES      (LBP_PLANES),
      .FLIGHT_DEPTH(LBP_FLIGHT_DEPTH),
      .CAP_W       (LBP_CAP_W),
      .SECT_W      (9),
      .HOLD_LIMIT  (LBP_WATCHDOG_HOLD)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .host_cfg_flooding(host_cfg_flooding),
      .ctx_l_it      (ctx_l_it),
      .ctx_l_cm      (ctx_l_cm),
      .leg_pass_req  (leg_pass_req),
      .leg_pass_mode (leg_pass_mode),
      .leg_pass_cap  (leg_pass_cap),
      .leg_osd_active(leg_osd_active),
      .osd_pass_req  (osd_pass_req),
      .osd_pass_mode (osd_pass_mode),
      .cmt_pass_req  (cmt_pass_req),
      .emem_conflict (emem_conflict),
      .vpu_hazard_hz (vpu_hazard_hz),
      .osd_hold_hz   (osd_hold_hz),
      .chk_iter_fail (chk_iter_fail),
      .chk_iter_id   (chk_iter_id),
      .sch_issue_free(sch_issue_free),
      .sch_issue_decide(sch_issue_decide),
      .sch_issue_id  (sch_issue_id),
      .sch_addr_tf   (sch_addr_tf),
      .sch_stall_iter(sch_stall_iter),
      .sch_stall_scan(sch_stall_scan),
      .sch_stall     (sch_stall),
      .sch_pass_start(sch_pass_start),
      .sch_valid_dec (sch_valid_dec),
      .sch_valid_pc  (sch_valid_pc),
      .sch_addr_pc   (sch_addr_pc),
      .sch_valid_hz  (sch_valid_hz),
      .sch_ctl_hz    (sch_ctl_hz),
      .sch_valid_rx  (sch_valid_rx),
      .sch_ctl_rx    (sch_ctl_rx),
      .sch_valid_cn1 (sch_valid_cn1),
      .sch_valid_cn2 (sch_valid_cn2),
      .sch_ctl_cn2   (sch_ctl_cn2),
      .sch_valid_fn  (sch_valid_fn),
      .sch_valid_out_early(sch_valid_out_early),
      .sch_valid_out (sch_valid_out),
      .sch_ctl_out   (sch_ctl_out),
      .sch_valid_wx  (sch_valid_wx),
      .sch_addr_wx   (sch_addr_wx),
      .sch_valid_wb  (sch_valid_wb),
      .sch_ctl_wb    (sch_ctl_wb),
      .sch_busy      (sch_busy),
      .sch_pass_done (sch_pass_done),
      .sch_pass_abort(sch_pass_abort),
      .sch_abort_code(sch_abort_code),
      .sch_run_iters (sch_run_iters),
      .sch_run_converged(sch_run_converged),
      .sch_hold_cycle(sch_hold_cycle),
      .sch_aborting  (pass_abort_q | fatal_now),
      .hold_count_q  (hold_count_q),
      .flight_full   (flight_full),
      .issue_go      (issue_go),
      .pass_flood_q  (pass_flood_q),
      .pass_mode_q   (pass_mode_q),
      .pass_abort_q  (pass_abort_q)
  );

  bind lbp_synd_check lbp_synd_check_checker #(
      .LANES    (LBP_LANES),
      .CHECKS   (LBP_CHECKS),
      .UNSAT_W  (LBP_UNSAT_W),
      .SLOTS    (LBP_SLOTS),
      .CHECK_W  (LBP_CHECK_W),
      .SEG_W    (LBP_SEG_W),
      .CHECK_LSB(LBP_SEG_CHECK_LSB),
      .ROW_BIT  (LBP_SEG_ROW_VALID),
      .CTL_W    (LBP_CTL_W)
  ) u_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .sch_stall         (sch_stall),
      .sch_pass_start    (sch_pass_start),
      .sch_valid_dec     (sch_valid_dec),
      .sch_mode_dec      (sch_mode_dec),
      .sch_valid_rx      (sch_valid_rx),
      .sch_ctl_rx        (sch_ctl_rx),
      .ctx_seg_dec       (ctx_seg_dec),
      .ing_syndrome      (ing_syndrome),
      .emem_slot_valid_rx(emem_slot_valid_rx),
      .vpu_bit_rx        (vpu_bit_rx),
      .chk_syn_bit_rx    (chk_syn_bit_rx),
      .chk_unsat         (chk_unsat),
      .chk_fold          (chk_fold),
      .chk_iter_fail     (chk_iter_fail),
      .chk_iter_id       (chk_iter_id),
      .chk_row_flag      (chk_row_flag)
  );

  bind lbp_leg_ctrl lbp_leg_ctrl_checker #(
      .OP_W      (LBP_SWEEP_OP_W),
      .STEP_W    (LBP_SWEEP_W),
      .SWEEP_LAT (LBP_SWEEP_LAT),
      .LAST_STEP (LBP_SWEEP_STEPS - 1),
      .LAST_ENTRY(LBP_ENTRIES - 1),
      .LEG_W     (LBP_LEG_W),
      .CAP_W     (LBP_CAP_W),
      .MAX_LEGS  (LBP_MAX_LEGS),
      .UNSAT_W   (LBP_UNSAT_W),
      .GAMMA_W   (LBP_GAMMA_W),
      .LANES     (LBP_SWEEP_VARS)
  ) u_checker (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_job_start     (host_job_start),
      .host_swap_req      (host_swap_req),
      .host_cfg_flooding  (host_cfg_flooding),
      .host_cfg_legs      (host_cfg_legs),
      .host_cfg_sol_target(host_cfg_sol_target),
      .host_cfg_caps      (host_cfg_caps),
      .host_cfg_gamma_min (host_cfg_gamma_min),
      .host_cfg_gamma_max (host_cfg_gamma_max),
      .ing_win_ready      (ing_win_ready),
      .ing_win_error      (ing_win_error),
      .leg_win_take       (leg_win_take),
      .leg_take_ready     (leg_take_ready),
      .leg_take_error     (leg_take_error),
      .leg_ctx_busy       (leg_ctx_busy),
      .leg_pass_req       (leg_pass_req),
      .leg_pass_mode      (leg_pass_mode),
      .leg_pass_cap       (leg_pass_cap),
      .sch_busy           (sch_busy),
      .sch_pass_done      (sch_pass_done),
      .sch_pass_abort     (sch_pass_abort),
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
      .cmt_dump_busy      (cmt_dump_busy),
      .cmt_job_done       (cmt_job_done),
      .leg_win_done       (leg_win_done),
      .leg_win_error      (leg_win_error),
      .leg_win_legs       (leg_win_legs),
      .host_cfg_osd_enable(host_cfg_osd_enable),
      .leg_pass_first_iter(leg_pass_first_iter),
      .leg_osd_start      (leg_osd_start),
      .leg_win_osd        (leg_win_osd),
      .osd_active         (osd_active_q),
      .osd_done           (osd_done),
      .osd_abort          (osd_abort),
      .osd_code           (osd_code)
  );

  bind lbp_sol_select lbp_sol_select_checker #(
      .LEG_W    (LBP_LEG_W),
      .UNSAT_W  (LBP_UNSAT_W),
      .WEIGHT_W (LBP_WEIGHT_W),
      .MAX_LEGS (LBP_MAX_LEGS),
      .POSITIONS(LBP_SWEEP_VARS),
      .PRIOR_W  (LBP_MSG_W),
      .OP_W     (LBP_SWEEP_OP_W),
      .LEG_END  (LBP_SWEEP_LEG_END),
      .APPLY    (LBP_SWEEP_APPLY)
  ) u_checker (
      .clk                (clk),
      .rst_n              (rst_n),
      .leg_win_start      (leg_win_start),
      .leg_sweep_valid_sw0(leg_sweep_valid_sw0),
      .leg_sweep_op_sw0   (leg_sweep_op_sw0),
      .leg_sweep_last_sw0 (leg_sweep_last_sw0),
      .ctx_prior_sw1      (ctx_prior_sw1),
      .vpu_cand_sw1       (vpu_cand_sw1),
      .vpu_apply_sw3      (vpu_apply_sw3),
      .leg_sel_req        (leg_sel_req),
      .leg_sel_unsat      (leg_sel_unsat),
      .leg_osd_active     (leg_osd_active),
      .osd_sel_req        (osd_sel_req),
      .osd_sel_unsat      (osd_sel_unsat),
      .osd_sweep_valid_sw0(osd_sweep_valid_sw0),
      .osd_sweep_op_sw0   (osd_sweep_op_sw0),
      .osd_sweep_last_sw0 (osd_sweep_last_sw0),
      .sel_done           (sel_done),
      .sel_flip           (sel_flip),
      .sel_found          (sel_found),
      .sel_best_unsat     (sel_best_unsat),
      .sel_best_weight    (sel_best_weight)
  );

  // ==========================================================================
  // Reporting
  // ==========================================================================
  string       seed_name;
  string       test_name = "setup";
  int unsigned errors = 0;
  longint      cycle = 0;

  function automatic void fail(string stimulus, string expected, string seen);
    errors++;
    $display("TEST FAILED: seed=%s test=%s stimulus=%s expected=%s seen=%s", seed_name, test_name,
             stimulus, expected, seen);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: seed=%s too many errors", seed_name);
      $finish;
    end
  endfunction

  function automatic void start_test(string name);
    test_name = name;
    $display("test %s from cycle %0d", name, cycle);
  endfunction

  function automatic void expect_int(string stimulus, longint expected, longint seen);
    if (expected != seen) begin
      fail(stimulus, $sformatf("%0d", expected), $sformatf("%0d", seen));
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: seed=%s test=%s cycle watchdog expired at %0d", seed_name, test_name,
               cycle);
      $finish;
    end
  end

  // ==========================================================================
  // Code table and its model
  // ==========================================================================
  class code_table;
    logic [     SEG_W-1:0] seg_mem     [ADDRS] [LANES];
    logic [LBP_DESC_W-1:0] desc_mem    [ADDRS];
    byte                   prior_mem   [ VARS];
    row_t                  iter_rows   [    $];
    row_t                  commit_rows [    $];
    bit                    row_var     [ VARS];
    int                    row_var_list[    $];
    int                    group_end   [    $];
    int                    l_it;
    int                    l_cm;

    static function int var_id(int plane, int bank, int entry);
      return plane * BANKS * ENTRIES + bank * ENTRIES + entry;
    endfunction

    // Variable at position k of sweep step s
    static function int sweep_var(int step, int position);
      return var_id(position / 8, (step / 16) * 8 + position % 8, step % 16);
    endfunction

    static function int slot_var(logic [SEG_W-1:0] word, int slot);
      logic [LBP_SLOT_W-1:0] field;
      field = word[slot*LBP_SLOT_W+:LBP_SLOT_W];
      return var_id(slot, int'(field[LBP_SLOT_BANK_LSB+:LBP_BANK_W]), int'(field[LBP_ENTRY_W-1:0]));
    endfunction

    static function bit slot_valid(logic [SEG_W-1:0] word, int slot);
      return word[slot*LBP_SLOT_W+LBP_SLOT_VALID];
    endfunction

    static function int word_check(logic [SEG_W-1:0] word);
      return int'(word[LBP_SEG_CHECK_LSB+:LBP_CHECK_W]);
    endfunction

    // Rows of one section: a group per run of lengths, a row per lane
    function void build_section(int base, int lengths[$], bit commit, int row_pct,
                                ref int checks[$]);
      int addr;
      addr = base;
      foreach (lengths[group]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          bit has_row;
          int check;
          has_row = ($urandom_range(99) < row_pct) || lane == 0;
          check   = commit ? $urandom_range(CHECKS - 1) : checks.pop_front();
          for (int seg = 0; seg < lengths[group]; seg++) begin
            logic [SEG_W-1:0] word;
            word = '0;
            for (int slot = 0; slot < SLOTS; slot++) begin
              logic [LBP_SLOT_W-1:0] field;
              bit                    valid;
              valid = has_row && ($urandom_range(99) < 55 || (seg == 0 && slot == lane % SLOTS));
              field = '0;
              field[LBP_ENTRY_W-1:0] = LBP_ENTRY_W'($urandom_range(ENTRIES - 1));
              field[LBP_SLOT_BANK_LSB+:LBP_BANK_W] = LBP_BANK_W'($urandom_range(BANKS - 1));
              field[LBP_SLOT_VALID] = valid;
              word[slot*LBP_SLOT_W+:LBP_SLOT_W] = field;
            end
            word[LBP_SEG_CHECK_LSB+:LBP_CHECK_W] =
                LBP_CHECK_W'(has_row ? check : $urandom_range(CHECKS - 1));
            word[LBP_SEG_ROW_VALID] = has_row;
            seg_mem[addr+seg][lane] = word;
          end
        end
        for (int seg = 0; seg < lengths[group]; seg++) begin
          desc_mem[addr+seg]                 = '0;
          desc_mem[addr+seg][LBP_DESC_FIRST] = seg == 0;
          desc_mem[addr+seg][LBP_DESC_LAST]  = seg == lengths[group] - 1;
          desc_mem[addr+seg][LBP_DESC_LAYER] = seg == lengths[group] - 1;
        end
        addr += lengths[group];
      end
    endfunction

    function void build(int iter_groups[$], int commit_groups[$], int row_pct);
      int checks[$];
      iter_rows.delete();
      commit_rows.delete();
      row_var_list.delete();
      foreach (row_var[index]) row_var[index] = 1'b0;
      for (int addr = 0; addr < ADDRS; addr++) begin
        desc_mem[addr] = '0;
        for (int lane = 0; lane < LANES; lane++) seg_mem[addr][lane] = '0;
      end
      for (int check = 0; check < CHECKS; check++) checks.push_back(check);
      checks.shuffle();
      l_it = iter_groups.sum();
      l_cm = commit_groups.sum();
      build_section(0, iter_groups, 1'b0, row_pct, checks);
      build_section(l_it, commit_groups, 1'b1, row_pct, checks);
      rows_from_table();
      for (int index = 0; index < VARS; index++) begin
        prior_mem[index] = byte'($urandom_range(254) - 127);
      end
    endfunction

    // Rows, groups and variables as the table holds them. A group ends at
    // GROUP_LAST or at the end of its section.
    function void rows_from_table();
      int addr;
      iter_rows.delete();
      commit_rows.delete();
      row_var_list.delete();
      group_end.delete();
      foreach (row_var[index]) row_var[index] = 1'b0;
      addr = 0;
      while (addr < l_it + l_cm) begin
        int first;
        int last;
        first = addr;
        last  = addr;
        while (!desc_mem[last][LBP_DESC_LAST] && last != l_it - 1 && last != l_it + l_cm - 1) last++;
        if (first < l_it) group_end.push_back(last);
        for (int lane = 0; lane < LANES; lane++) begin
          row_t row;
          if (!seg_mem[first][lane][LBP_SEG_ROW_VALID]) continue;
          row.check = word_check(seg_mem[first][lane]);
          row.group = (first < l_it) ? group_end.size() - 1 : -1;
          for (int seg = first; seg <= last; seg++) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (slot_valid(seg_mem[seg][lane], slot)) begin
                row.vars.push_back(slot_var(seg_mem[seg][lane], slot));
              end
            end
          end
          if (first >= l_it) begin
            commit_rows.push_back(row);
          end else begin
            iter_rows.push_back(row);
            foreach (row.vars[index]) begin
              if (!row_var[row.vars[index]]) begin
                row_var[row.vars[index]] = 1'b1;
                row_var_list.push_back(row.vars[index]);
              end
            end
          end
        end
        addr = last + 1;
      end
    endfunction

    // Variables read by one segment address, over every lane
    function void segment_vars(int addr, ref int vars[$]);
      vars.delete();
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot_valid(seg_mem[addr][lane], slot)) vars.push_back(slot_var(seg_mem[addr][lane], slot));
        end
      end
    endfunction

    // The layer boundaries as the specification states them: address 0, and
    // every address after one with LAYER_LAST and GROUP_LAST
    function bit layer_start(int addr);
      if (addr == 0) return 1'b1;
      return desc_mem[addr-1][LBP_DESC_LAYER] && desc_mem[addr-1][LBP_DESC_LAST];
    endfunction

    function bit group_fails(int group, bit [VARS-1:0] bits, bit [CHECKS-1:0] syndrome);
      foreach (iter_rows[index]) begin
        if (iter_rows[index].group == group &&
            parity(iter_rows[index], bits) != syndrome[iter_rows[index].check]) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void set_layer(int addr, bit value);
      desc_mem[addr][LBP_DESC_LAYER] = value;
    endfunction

    function bit parity(row_t row, bit [VARS-1:0] bits);
      bit value;
      value = 1'b0;
      foreach (row.vars[index]) value ^= bits[row.vars[index]];
      return value;
    endfunction

    function int unsat(bit [VARS-1:0] bits, bit [CHECKS-1:0] syndrome);
      int count;
      count = 0;
      foreach (iter_rows[index]) begin
        if (parity(iter_rows[index], bits) != syndrome[iter_rows[index].check]) count++;
      end
      return count;
    endfunction

    function bit [CHECKS-1:0] fold(bit [VARS-1:0] bits);
      bit [CHECKS-1:0] value;
      value = '0;
      foreach (commit_rows[index]) begin
        value[commit_rows[index].check] ^= parity(commit_rows[index], bits);
      end
      return value;
    endfunction

    // Syndrome of a decision, random on checks that no row names
    function bit [CHECKS-1:0] syndrome_of(bit [VARS-1:0] bits);
      bit [CHECKS-1:0] value;
      for (int check = 0; check < CHECKS; check++) value[check] = 1'($urandom_range(1));
      foreach (iter_rows[index]) value[iter_rows[index].check] = parity(iter_rows[index], bits);
      return value;
    endfunction

    function int weight(bit [VARS-1:0] bits);
      int value;
      value = 0;
      for (int index = 0; index < VARS; index++) begin
        if (bits[index]) value += int'(prior_mem[index]);
      end
      return value;
    endfunction

    // A decision with at least one unsatisfied check
    function bit [VARS-1:0] noisy(bit [VARS-1:0] base, bit [CHECKS-1:0] syndrome);
      bit [VARS-1:0] bits;
      do begin
        bits = base;
        repeat ($urandom_range(
            1, 3
        )) begin
          bits[row_var_list[$urandom_range(row_var_list.size()-1)]] ^= 1'b1;
        end
      end while (unsat(
          bits, syndrome
      ) == 0);
      return bits;
    endfunction

    // A satisfying decision: the base with some variables outside every row
    // flipped, which changes the weight and no parity
    function bit [VARS-1:0] satisfying(bit [VARS-1:0] base, int flips);
      bit [VARS-1:0] bits;
      bits = base;
      for (int index = 0; index < flips; index++) begin
        int id;
        do id = $urandom_range(VARS - 1); while (row_var[id]);
        bits[id] ^= 1'b1;
      end
      return bits;
    endfunction

    // A variable outside every row whose flip makes the decision lighter
    function int lighter_flip(bit [VARS-1:0] bits);
      int id;
      do
      id = $urandom_range(VARS - 1);
      while (row_var[id] || prior_mem[id] == 0 ||
             (bits[id] ? prior_mem[id] < 0 : prior_mem[id] > 0));
      return id;
    endfunction

    static function int cap_of(job_t settings, int leg);
      return (settings.caps[leg] == 0) ? 1 : settings.caps[leg];
    endfunction

    // Window script: per leg the iteration at which it converges (-1 never),
    // and for a leg that reaches its cap whether the last update satisfies
    function window_plan make_plan(job_t settings, int converge_at[$], bit cap_satisfies[$]);
      window_plan plan;
      plan = new();
      for (int index = 0; index < VARS; index++) begin
        plan.error_bits[index] = ($urandom_range(99) < 3);
      end
      plan.syndrome = syndrome_of(plan.error_bits);
      foreach (converge_at[leg]) begin
        bit [VARS-1:0] solution;
        solution = satisfying(plan.error_bits, $urandom_range(0, 3));
        for (int iter = 0; iter <= cap_of(settings, leg); iter++) begin
          if (converge_at[leg] >= 0 && iter >= converge_at[leg]) begin
            plan.decision[leg].push_back(solution);
          end else if (iter == cap_of(
                  settings, leg
              ) && cap_satisfies.size() > leg && cap_satisfies[leg]) begin
            plan.decision[leg].push_back(solution);
          end else begin
            plan.decision[leg].push_back(noisy(plan.error_bits, plan.syndrome));
          end
        end
      end
      return plan;
    endfunction

    // Expected events and results of one window
    function window_expect_t model_window(window_plan plan, job_t settings);
      window_expect_t outcome;
      int             legs_used;
      int             target_used;
      bit             have_best;

      legs_used = (settings.legs == 0) ? 1 : (settings.legs > 16) ? 16 : settings.legs;
      target_used = (settings.target == 0) ? 1 : (settings.target > 16) ? 16 : settings.target;
      outcome.error = plan.framing_error;
      outcome.code = plan.framing_error ? LBP_JOB_FRAMING : 0;
      outcome.legs = 0;
      outcome.iters = 0;
      outcome.best_unsat = 0;
      outcome.best_weight = 0;
      outcome.found = 0;
      outcome.best_bits = '0;
      outcome.osd = 0;
      if (plan.framing_error) return outcome;

      outcome.events.push_back("INIT");
      if (plan.swap_in_ready) outcome.events.push_back("INIT");
      have_best = 1'b0;
      for (int leg = 0; leg < legs_used; leg++) begin
        bit            converged;
        int            count;
        int            value;
        bit            better;
        bit [VARS-1:0] candidate;
        int            run;
        converged = 1'b0;
        run       = 0;
        for (int iter = 0; iter < cap_of(settings, leg); iter++) begin
          if (plan.abort_leg == leg && plan.abort_iter == iter) begin
            outcome.events.push_back(settings.layered ? "RUN abort" : "ITER abort");
            outcome.error = 1'b1;
            outcome.code  = LBP_JOB_CONFLICT;
            outcome.legs  = 0;
            outcome.iters = 0;
            return outcome;
          end
          count = unsat(plan.decision[leg][iter], plan.syndrome);
          if (!settings.layered) begin
            outcome.events.push_back($sformatf("ITER f=%0d u=%0d", iter == 0, count));
          end
          outcome.iters++;
          run++;
          if (count == 0) begin
            converged = 1'b1;
            candidate = plan.decision[leg][iter];
            break;
          end
          if (!settings.layered) outcome.events.push_back("UPDATE");
        end

        // A layered leg is one run, then the update sweep and the capture
        if (settings.layered) begin
          outcome.events.push_back($sformatf("RUN f=1 n=%0d c=%0d", run, converged));
          outcome.events.push_back("UPDATE");
          outcome.events.push_back($sformatf("CAPTURE s=%0d", converged));
        end else begin
          outcome.events.push_back("CAPTURE");
        end
        // The evaluation after a capped run starts with the leg-end sweep
        // and ends after its first step
        outcome.events.push_back($sformatf("LEG_END m=%0d", leg + 1 < legs_used));
        if (!converged) begin
          candidate = plan.decision[leg][cap_of(settings, leg)];
          count     = unsat(candidate, plan.syndrome);
          outcome.events.push_back($sformatf("EVAL u=%0d", count));
        end else begin
          count = 0;
        end
        value = weight(candidate);
        better = !have_best || count < outcome.best_unsat ||
            (count == outcome.best_unsat && value < outcome.best_weight);
        if (better) begin
          have_best           = 1'b1;
          outcome.best_unsat  = count;
          outcome.best_weight = value;
          outcome.best_bits   = candidate;
        end
        if (count == 0) outcome.found++;
        outcome.events.push_back($sformatf("SEL flip=%0d found=%0d", better, outcome.found));
        outcome.legs = leg + 1;
        if (outcome.found >= target_used) break;
      end

      // Post-processor stand-in after the last leg of a window with no
      // solution: the applied candidate is ranked as a leg and not counted
      if (osd_stub_on && outcome.found == 0 && osd_applied_bits.size() != 0) begin
        bit            aborted;
        bit [VARS-1:0] applied;
        bit            better;
        int            count;
        int            value;
        aborted = osd_applied_abort.pop_front();
        applied = osd_applied_bits.pop_front();
        if (aborted) begin
          outcome.error = 1'b1;
          outcome.code  = LBP_JOB_OK;
          outcome.legs  = 0;
          outcome.iters = 0;
          return outcome;
        end
        count  = unsat(applied, plan.syndrome);
        value  = weight(applied);
        better = count < outcome.best_unsat ||
            (count == outcome.best_unsat && value < outcome.best_weight);
        outcome.events.push_back("APPLY");
        outcome.events.push_back($sformatf("SEL flip=%0d found=%0d", better, outcome.found));
        if (better) begin
          outcome.best_unsat  = count;
          outcome.best_weight = value;
          outcome.best_bits   = applied;
        end
        outcome.osd = better ? LBP_OSD_SOLVED : LBP_OSD_NOT_BETTER;
      end
      return outcome;
    endfunction
  endclass

  code_table tbl = new();

  task automatic build_table(int iter_groups[$], int commit_groups[$], int row_pct);
    tbl.build(iter_groups, commit_groups, row_pct);
    ctx_l_it = 9'(tbl.l_it);
    ctx_l_cm = 9'(tbl.l_cm);
  endtask

  // ==========================================================================
  // Context store, edge memory and posterior stand-ins
  // ==========================================================================
  bit [VARS-1:0] decision_bits;
  bit [VARS-1:0] near_bits;
  bit [VARS-1:0] solution_bits         [2];
  bit            best_select = 1'b0;
  int            addr_dec;
  int            addr_pc;
  int            addr_rx;

  int            conflict_addr = -1;
  int            conflict_mode = -1;
  int            conflict_iter = -1;
  bit            conflict_armed = 1'b0;
  int            hazard_addr = -1;
  int            hazard_left = 0;

  // Snapshots of a layered run, one per iteration. The last one is reused
  // when a run is longer than the script.
  bit [VARS-1:0] run_bits              [$];
  int            hz_iter = 0;
  int            pc_iter = 0;
  int            pc_seg_iter;

  // Segment table reads, held while no read is issued
  always @(posedge clk) begin
    if (sch_ctx_rd_tf) begin
      for (int lane = 0; lane < LANES; lane++) begin
        ctx_seg_dec[lane*SEG_W+:SEG_W] <= tbl.seg_mem[sch_addr_tf][lane];
      end
      ctx_desc_dec <= tbl.desc_mem[sch_addr_tf];
    end
  end

  // Segment addresses at DEC, PC and RX
  always @(posedge clk) begin
    if (!sch_stall) begin
      addr_dec <= int'(sch_addr_tf);
      addr_pc  <= addr_dec;
    end
    if (sch_valid_hz && !sch_stall) begin
      addr_rx <= int'(sch_addr_hz);
    end
  end

  // Iteration of the segments at PC and HZ within a pass, from 0
  assign pc_seg_iter = pc_iter + int'(sch_ctl_pc[LBP_CTL_ITER_START]) - 1;

  always @(posedge clk) begin
    if (sch_pass_start) begin
      pc_iter <= 0;
      hz_iter <= 0;
    end else if (!sch_stall) begin
      if (sch_valid_pc && sch_ctl_pc[LBP_CTL_ITER_START]) pc_iter <= pc_iter + 1;
      if (sch_valid_hz && sch_ctl_hz[LBP_CTL_ITER_START]) hz_iter <= hz_iter + 1;
    end
  end

  // Conflict at PC, once per arming, optionally in one iteration of a run
  assign emem_conflict = conflict_armed && sch_valid_pc && addr_pc == conflict_addr &&
      (conflict_mode < 0 || int'(sch_ctl_pc[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]) == conflict_mode) &&
      (conflict_iter < 0 || pc_seg_iter == conflict_iter);

  // ==========================================================================
  // Pending-state model of the posterior interlock
  // ==========================================================================
  // Every variable keeps the reads whose write-back has not landed and
  // whether the layer now at HZ has read it. The layer boundaries come from
  // the table, not from the control words. The model drives the hazard
  // term in layered order; a forced term on one address is added for the
  // watchdog tests.
  int  pend_count       [VARS];
  bit  pend_open        [VARS];
  bit  model_busy = 1'b0;
  bit  model_on = 1'b1;
  bit  forced_hz;
  bit  tb_stopped = 1'b0;
  int  stall_run = 0;
  int  stall_run_max = 0;
  int  model_reads = 0;

  function automatic bit model_busy_of(int addr);
    int vars[$];
    bit start;
    start = tbl.layer_start(addr);
    tbl.segment_vars(addr, vars);
    foreach (vars[index]) begin
      if (pend_count[vars[index]] != 0 && (start || !pend_open[vars[index]])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_clear();
    foreach (pend_count[index]) begin
      pend_count[index] = 0;
      pend_open[index]  = 1'b0;
    end
  endfunction

  assign forced_hz = sch_valid_hz && int'(sch_addr_hz) == hazard_addr && hazard_left > 0;
  assign vpu_hazard_hz = (forced_hz || model_busy) ? 8'h01 : 8'h00;

  always @(posedge clk) begin
    if (forced_hz) begin
      hazard_left <= hazard_left - 1;
    end
  end

  // Collector hold stand-in: the term is raised while one address is at HZ,
  // in any pass, for a set number of cycles
  int osd_hold_addr = 0;
  int osd_hold_left = 0;

  assign osd_hold_hz = sch_valid_hz && int'(sch_addr_hz) == osd_hold_addr && osd_hold_left > 0;

  always @(posedge clk) begin
    if (osd_hold_hz) begin
      osd_hold_left <= osd_hold_left - 1;
    end
  end

  // The hazard of the segment at HZ, from the state after the last edge
  always @(negedge clk) begin
    model_busy <= rst_n && model_on && sch_valid_hz && sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER &&
        !sch_ctl_hz[LBP_CTL_FLOODING] && model_busy_of(int'(sch_addr_hz));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_clear();
      tb_stopped    <= 1'b0;
      stall_run     = 0;
      stall_run_max = 0;
    end else begin
      bit expect_stall;
      int vars[$];

      // The interlock holds exactly while the model or the forced term says
      // so, in layered ITER passes, and the collector hold in SCAN passes,
      // each up to the stop of the pass
      expect_stall = !tb_stopped && sch_valid_hz &&
          ((sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER &&
            !sch_ctl_hz[LBP_CTL_FLOODING] && (forced_hz || model_busy)) ||
           (sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_SCAN && osd_hold_hz));
      if (sch_stall !== expect_stall) begin
        fail($sformatf("stall at address %0d", sch_addr_hz), $sformatf("%0b", expect_stall),
             $sformatf("%0b", sch_stall));
      end
      stall_run = sch_stall ? stall_run + 1 : 0;
      if (stall_run > stall_run_max) stall_run_max = stall_run;

      // A conflict or a hold past the limit stops the pass from the next
      // cycle
      if (sch_pass_start) begin
        tb_stopped <= 1'b0;
      end else if ((emem_conflict && sch_valid_pc) || stall_run > LBP_WATCHDOG_HOLD) begin
        tb_stopped <= 1'b1;
      end

      // A read never passes a pending write of an earlier layer before the
      // stop
      if (sch_valid_hz && !sch_stall && sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER &&
          !sch_ctl_hz[LBP_CTL_FLOODING]) begin
        if (model_on && !tb_stopped && model_busy_of(int'(sch_addr_hz))) begin
          fail($sformatf("read of address %0d at HZ", sch_addr_hz), "held until the write",
               "read with a pending write of an earlier layer");
        end
        if (sch_ctl_hz[LBP_CTL_LAYER_START] != tbl.layer_start(int'(sch_addr_hz))) begin
          fail($sformatf("LAYER_START at address %0d", sch_addr_hz), $sformatf(
               "%0b", tbl.layer_start(int'(sch_addr_hz))), $sformatf(
               "%0b", sch_ctl_hz[LBP_CTL_LAYER_START]));
        end
      end

      // Write-back of this cycle, then the read
      if (sch_valid_wb && !sch_ctl_wb[LBP_CTL_FLOODING] &&
          sch_ctl_wb[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER) begin
        tbl.segment_vars(int'(sch_addr_wb), vars);
        foreach (vars[index]) begin
          if (pend_count[vars[index]] == 0) begin
            fail($sformatf("write-back of address %0d", sch_addr_wb), "a pending read",
                 $sformatf("none for variable %0d", vars[index]));
          end else begin
            pend_count[vars[index]]--;
          end
        end
      end
      if (sch_valid_hz && !sch_stall && sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER &&
          !sch_ctl_hz[LBP_CTL_FLOODING]) begin
        if (tbl.layer_start(int'(sch_addr_hz))) begin
          foreach (pend_open[index]) pend_open[index] = 1'b0;
        end
        tbl.segment_vars(int'(sch_addr_hz), vars);
        foreach (vars[index]) begin
          pend_open[vars[index]] = 1'b1;
          pend_count[vars[index]]++;
        end
        model_reads++;
      end
    end
  end

  // Slot valids and bits of the segment entering RX. Invalid slots carry a
  // one, so a parity that counts them is wrong. A layered run shows the
  // snapshot of the iteration at HZ.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_slot_valid_rx <= '0;
    end else if (sch_valid_hz && !sch_stall) begin
      int k;
      k = hz_iter + int'(sch_ctl_hz[LBP_CTL_ITER_START]) - 1;
      if (k >= run_bits.size()) k = run_bits.size() - 1;
      if (k < 0) k = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [SEG_W-1:0] word;
        word = tbl.seg_mem[sch_addr_hz][lane];
        for (int slot = 0; slot < SLOTS; slot++) begin
          int id;
          bit value;
          id = code_table::slot_var(word, slot);
          case (sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W])
            LBP_MODE_ITER: begin
              if (!sch_ctl_hz[LBP_CTL_FLOODING] && run_bits.size() > 0) value = run_bits[k][id];
              else value = decision_bits[id];
            end
            LBP_MODE_EVAL:     value = solution_bits[~best_select][id];
            LBP_MODE_MARK_FAR: value = near_bits[id];
            default:           value = solution_bits[best_select][id];
          endcase
          emem_slot_valid_rx[lane*SLOTS+slot] <= code_table::slot_valid(word, slot);
          vpu_bit_rx[lane*SLOTS+slot] <= code_table::slot_valid(word, slot) ? value : 1'b1;
        end
      end
    end else begin
      emem_slot_valid_rx <= '0;
    end
  end

  // Priors and candidate bits one cycle after SW0
  always @(posedge clk) begin
    if (sweep_valid_sw0) begin
      for (int position = 0; position < POSITIONS; position++) begin
        int id;
        id = code_table::sweep_var(int'(sweep_step_sw0), position);
        ctx_prior_sw1[position*8+:8] <= tbl.prior_mem[id];
        vpu_cand_sw1[position]       <= solution_bits[~best_select][id];
      end
    end
  end

  // Syndrome bit of every lane at RX
  always @(posedge clk) begin
    if (rst_n && sch_valid_rx) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int check;
        check = code_table::word_check(tbl.seg_mem[addr_rx][lane]);
        if (chk_syn_bit_rx[lane] !== ing_syndrome[check]) begin
          fail($sformatf("RX of address %0d lane %0d", addr_rx, lane), $sformatf(
               "%0b", ing_syndrome[check]), $sformatf("%0b", chk_syn_bit_rx[lane]));
        end
      end
    end
  end

  // Row flag of every lane one cycle after RX of a group's last segment,
  // from the table: r_c of the best bits in MARK_NEAR and SCAN, the OR of
  // the NEAR bits in MARK_FAR, and 0 for a lane without a row
  bit   [LANES-1:0] flag_expect;
  int               addr_flag = 0;
  bit               flag_due = 1'b0;
  bit               flag_near = 1'b0;
  int               flags_checked = 0;
  int               flags_set = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      flag_due  <= 1'b0;
      flag_near <= 1'b0;
    end else begin
      int mode;
      if (flag_due) begin
        flags_checked++;
        if (flag_near) flags_set += $countones(chk_row_flag);
        if (chk_row_flag !== flag_expect) begin
          fail($sformatf("row flag of the group ending at address %0d", addr_flag), $sformatf(
               "%h", flag_expect), $sformatf("%h", chk_row_flag));
        end
      end
      mode      = int'(sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);
      flag_due  <= sch_valid_rx && sch_ctl_rx[LBP_CTL_GRP_LAST] && !tb_stopped &&
          (mode == LBP_MODE_MARK_NEAR || mode == LBP_MODE_MARK_FAR || mode == LBP_MODE_SCAN);
      flag_near <= mode == LBP_MODE_MARK_NEAR;
      if (sch_valid_rx && sch_ctl_rx[LBP_CTL_GRP_LAST]) begin
        int first;
        first = addr_rx;
        while (first > 0 && !tbl.desc_mem[first][LBP_DESC_FIRST]) first--;
        addr_flag <= addr_rx;
        for (int lane = 0; lane < LANES; lane++) begin
          bit parity;
          bit any;
          parity = 1'b0;
          any    = 1'b0;
          for (int addr = first; addr <= addr_rx; addr++) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (code_table::slot_valid(tbl.seg_mem[addr][lane], slot)) begin
                int id;
                id = code_table::slot_var(tbl.seg_mem[addr][lane], slot);
                parity ^= solution_bits[best_select][id];
                any |= near_bits[id];
              end
            end
          end
          if (!tbl.seg_mem[first][lane][LBP_SEG_ROW_VALID]) flag_expect[lane] <= 1'b0;
          else if (mode == LBP_MODE_MARK_FAR) flag_expect[lane] <= any;
          else flag_expect[lane] <= parity ^ ing_syndrome[code_table::word_check(
              tbl.seg_mem[first][lane])];
        end
      end
    end
  end

  // ==========================================================================
  // Stage monitor
  // ==========================================================================
  stage_t     seen_tf               [$];
  stage_t     seen_dec              [$];
  stage_t     seen_pc               [$];
  stage_t     seen_hz               [$];
  stage_t     seen_rx               [$];
  stage_t     seen_cn1              [$];
  stage_t     seen_cn2              [$];
  stage_t     seen_fn               [$];
  stage_t     seen_out              [$];
  stage_t     seen_wx               [$];
  stage_t     seen_wb               [$];
  longint     seen_req              [$];
  longint     seen_start            [$];
  longint     seen_done             [$];
  bit         seen_abort            [$];
  int         seen_code             [$];
  int         seen_run_iters        [$];
  bit         seen_run_converged    [$];
  int         seen_holds = 0;
  int         seen_stalls = 0;
  int         flight_now = 0;
  int         flight_max = 0;
  pass_kind_e pass_kind = KIND_NONE;

  // Cycle-by-cycle stall and segments issued and not written, for the
  // decision model of a run
  bit         stall_at              [longint];
  int         issued_at             [longint];
  int         issued_now = 0;

  // The request of the pass being watched
  bit         run_layered = 1'b0;
  bit         run_first = 1'b0;
  int         run_cap = 1;
  int         runs_checked = 0;
  int         decisions_early = 0;
  int         decisions_wait = 0;
  int         ends_converged = 0;
  int         ends_capped = 0;

  task automatic clear_stages();
    seen_tf.delete();
    seen_dec.delete();
    seen_pc.delete();
    seen_hz.delete();
    seen_rx.delete();
    seen_cn1.delete();
    seen_cn2.delete();
    seen_fn.delete();
    seen_out.delete();
    seen_wx.delete();
    seen_wb.delete();
    seen_req.delete();
    seen_start.delete();
    seen_done.delete();
    seen_abort.delete();
    seen_code.delete();
    seen_run_iters.delete();
    seen_run_converged.delete();
    stall_at.delete();
    issued_at.delete();
    seen_holds  = 0;
    seen_stalls = 0;
    flight_max  = 0;
    issued_now  = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (sch_pass_req || cmt_pass_req) begin
        clear_stages();
        seen_req.push_back(cycle);
        pass_kind   <= tb_pass_req ? KIND_TB : leg_req ? KIND_LEG : KIND_CMT;
        run_layered = sch_pass_req && sch_pass_mode == LBP_MODE_ITER && !host_cfg_flooding;
        run_first   = sch_leg_first;
        run_cap     = (sch_leg_cap == 0) ? 1 : int'(sch_leg_cap);
      end
      stall_at[cycle]  = sch_stall;
      issued_at[cycle] = issued_now;
      issued_now += int'(sch_ctx_rd_tf) - int'(sch_valid_wb);
      if (sch_pass_start) seen_start.push_back(cycle);
      if (sch_pass_done) begin
        seen_done.push_back(cycle);
        seen_abort.push_back(sch_pass_abort);
        seen_code.push_back(int'(sch_abort_code));
        seen_run_iters.push_back(int'(sch_run_iters));
        seen_run_converged.push_back(sch_run_converged);
      end
      if (sch_ctx_rd_tf) seen_tf.push_back('{cycle, int'(sch_addr_tf), '0});
      if (sch_valid_dec && !sch_stall) seen_dec.push_back('{cycle, addr_dec, sch_ctl_dec});
      if (sch_valid_pc && !sch_stall) seen_pc.push_back('{cycle, int'(sch_addr_pc), sch_ctl_pc});
      if (sch_valid_hz && !sch_stall) seen_hz.push_back('{cycle, int'(sch_addr_hz), sch_ctl_hz});
      if (sch_valid_rx) seen_rx.push_back('{cycle, addr_rx, sch_ctl_rx});
      if (sch_valid_cn1) seen_cn1.push_back('{cycle, -1, sch_ctl_cn1});
      if (sch_valid_cn2) seen_cn2.push_back('{cycle, -1, sch_ctl_cn2});
      if (sch_valid_fn) seen_fn.push_back('{cycle, -1, sch_ctl_fn});
      if (sch_valid_out) seen_out.push_back('{cycle, -1, sch_ctl_out});
      if (sch_valid_wx) seen_wx.push_back('{cycle, int'(sch_addr_wx), sch_ctl_wx});
      if (sch_valid_wb) seen_wb.push_back('{cycle, int'(sch_addr_wb), sch_ctl_wb});
      if (sch_hold_cycle) seen_holds++;
      if (sch_stall) seen_stalls++;

      // ITER and MARK segments from HZ to WB
      flight_now <= flight_now + int'(sch_valid_hz && !sch_stall &&
          written_mode(int'(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]))) - int'(sch_valid_wb);
      if (flight_now + int'(sch_valid_hz &&
          written_mode(int'(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]))) > flight_max) begin
        flight_max <= flight_now + int'(sch_valid_hz &&
            written_mode(int'(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W])));
      end

      if (sch_pass_done && run_layered) check_run();
    end
  end

  // ==========================================================================
  // Run model
  // ==========================================================================
  // Control word of the segment at offset j of a layered run
  function automatic logic [CTL_W-1:0] run_ctl(int offset);
    logic [CTL_W-1:0] ctl;
    int               addr;
    int               iter;
    addr                     = offset % tbl.l_it;
    iter                     = offset / tbl.l_it;
    ctl                      = '0;
    ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]                 = LBP_MODE_ITER;
    ctl[LBP_CTL_FIRST_IT]    = run_first && iter == 0;
    ctl[LBP_CTL_GRP_FIRST]   = tbl.desc_mem[addr][LBP_DESC_FIRST];
    ctl[LBP_CTL_GRP_LAST]    = tbl.desc_mem[addr][LBP_DESC_LAST] || addr == tbl.l_it - 1;
    ctl[LBP_CTL_PASS_LAST]   = addr == tbl.l_it - 1;
    ctl[LBP_CTL_LAYER_END]   = tbl.desc_mem[addr][LBP_DESC_LAYER] &&
        tbl.desc_mem[addr][LBP_DESC_LAST];
    ctl[LBP_CTL_ITER_START]  = addr == 0;
    ctl[LBP_CTL_ITER_END]    = addr == tbl.l_it - 1;
    ctl[LBP_CTL_LAYER_START] = tbl.layer_start(addr);
    return ctl;
  endfunction

  // Group of the row that ends at an address of the iteration section
  function automatic int group_at(int addr);
    foreach (tbl.group_end[group]) begin
      if (tbl.group_end[group] == addr) return group;
    end
    return -1;
  endfunction

  // Compare a finished layered run with the decision rule: after ITER_END
  // of iteration i (TF in cycle T), address 0 of i + 1 follows in T + 1 when
  // a failed row of i is visible then (RX + 2 <= T + 1), otherwise at RX + 2
  // of ITER_END when a row failed, in both cases at the first cycle with
  // no stall and room in flight, while i is below the cap. Otherwise the run
  // ends, converged when no row of i failed.
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  function automatic void check_run();
    string  stimulus;
    int     length;
    int     iter;
    bit     aborted;
    longint fail_known[int];
    longint end_rx    [int];
    int     model_iters;
    bit     model_converged;
    int     rx_iter;

    stimulus = $sformatf("%s run cap %0d", test_name, run_cap);
    length   = tbl.l_it;
    aborted  = seen_abort.size() > 0 && seen_abort[0];
    runs_checked++;

    // Every issued segment is written, once, in read order
    expect_int({stimulus, " writes"}, seen_tf.size(), seen_wb.size());
    for (int index = 0; index < seen_wb.size() && index < seen_hz.size(); index++) begin
      if (seen_wb[index].addr != index % length || seen_hz[index].addr != index % length ||
          (seen_wb[index].ctl & ~END_MARK) != (run_ctl(index) & ~END_MARK) ||
          (seen_hz[index].ctl & ~END_MARK) != (run_ctl(index) & ~END_MARK)) begin
        fail($sformatf("%s segment %0d", stimulus, index), $sformatf(
             "address %0d ctl %03h", index % length, run_ctl(index)), $sformatf(
             "HZ %0d ctl %03h, WB %0d ctl %03h", seen_hz[index].addr, seen_hz[index].ctl,
             seen_wb[index].addr, seen_wb[index].ctl));
        break;
      end
    end
    if (seen_wb.size() > 0) expect_int({stimulus, " done after the last write"},
                                       seen_wb[$].cycle + 1, seen_done[0]);
    foreach (pend_count[index]) begin
      if (pend_count[index] != 0) begin
        fail({stimulus, " pending reads at the end"}, "0", $sformatf(
             "%0d on variable %0d", pend_count[index], index));
        break;
      end
    end
    if (aborted) return;

    // Row results by iteration, as the posterior stand-in showed them
    rx_iter = -1;
    foreach (seen_rx[index]) begin
      int group;
      if (seen_rx[index].ctl[LBP_CTL_ITER_START]) rx_iter++;
      group = group_at(seen_rx[index].addr);
      if (!fail_known.exists(rx_iter)) fail_known[rx_iter] = NEVER;
      if (group >= 0 && seen_rx[index].ctl[LBP_CTL_GRP_LAST] &&
          tbl.group_fails(group, run_bits[(rx_iter < run_bits.size()) ? rx_iter :
                                          run_bits.size() - 1], ing_syndrome) &&
          seen_rx[index].cycle + 2 < fail_known[rx_iter]) begin
        fail_known[rx_iter] = seen_rx[index].cycle + 2;
      end
      if (seen_rx[index].ctl[LBP_CTL_ITER_END]) end_rx[rx_iter] = seen_rx[index].cycle;
    end

    model_iters     = 0;
    model_converged = 1'b0;
    for (iter = 1; iter <= run_cap; iter++) begin
      longint last_tf;
      longint nominal;
      longint go;
      if (iter * length > seen_tf.size() || !end_rx.exists(iter - 1)) begin
        fail($sformatf("%s iteration %0d", stimulus, iter), "issued in full", $sformatf(
             "%0d segments issued", seen_tf.size()));
        return;
      end
      last_tf = seen_tf[iter*length-1].cycle;
      if (fail_known[iter-1] <= last_tf + 1 && iter < run_cap) begin
        nominal = last_tf + 1;
        decisions_early++;
      end else if (fail_known[iter-1] != NEVER && iter < run_cap) begin
        nominal = end_rx[iter-1] + 2;
        decisions_wait++;
      end else begin
        model_iters     = iter;
        model_converged = fail_known[iter-1] == NEVER;
        if (model_converged) ends_converged++;
        else ends_capped++;
        break;
      end
      go = nominal;
      while (stall_at.exists(go) && (stall_at[go] || issued_at[go] >= FLIGHT)) go++;
      if (iter * length >= seen_tf.size() || seen_tf[iter*length].cycle != go ||
          seen_tf[iter*length].addr != 0) begin
        fail($sformatf("%s address 0 of iteration %0d", stimulus, iter + 1), $sformatf(
             "cycle %0d (ITER_END at %0d, RX %0d, failure seen %0d)", go, last_tf, end_rx[iter-1],
             fail_known[iter-1]), (iter * length >= seen_tf.size()) ? "not issued" : $sformatf(
             "cycle %0d address %0d", seen_tf[iter*length].cycle, seen_tf[iter*length].addr));
        return;
      end
    end
    expect_int({stimulus, " segments issued"}, model_iters * length, seen_tf.size());
    expect_int({stimulus, " sch_run_iters"}, model_iters, seen_run_iters[0]);
    expect_int({stimulus, " sch_run_converged"}, longint'(model_converged),
               longint'(seen_run_converged[0]));
  endfunction

  // ==========================================================================
  // Reset and pass helpers
  // ==========================================================================
  int dump_left = 0;

  task automatic apply_reset();
    rst_n           <= 1'b0;
    tb_pass_req     <= 1'b0;
    cmt_pass_req    <= 1'b0;
    host_job_start  <= 1'b0;
    host_swap_req   <= 1'b0;
    ing_win_ready   <= 1'b0;
    cmt_win_release <= 1'b0;
    cmt_job_done    <= 1'b0;
    cmt_dump_busy   <= 1'b0;
    cmt_ctx_busy    <= 1'b0;
    conflict_armed  <= 1'b0;
    conflict_iter   <= -1;
    hazard_left     <= 0;
    issued_now      = 0;
    flight_now      <= 0;
    dump_left       <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic pulse_pass(int mode, bit first);
    if (mode == LBP_MODE_OUTPUT) begin
      cmt_pass_req <= 1'b1;
    end else begin
      tb_pass_req   <= 1'b1;
      tb_pass_mode  <= LBP_CTL_MODE_W'(mode);
      tb_pass_first <= first;
    end
    @(posedge clk);
    tb_pass_req  <= 1'b0;
    cmt_pass_req <= 1'b0;
  endtask

  // ==========================================================================
  // Scheduler timeline model
  // ==========================================================================
  // Expected cycles for a pass requested in cycle req: a segment at offset i
  // is at TF in req + 1 + i, and a stage is late by hold cycles from a given
  // offset on. The youngest issued segment is marked on a fatal stop.
  typedef struct {
    int base;
    int issued;
    int length;
    int mode;
    bit first;
    bit flood;
    int hold;
    int hold_from;
    bit aborted;
    int code;
  } timeline_t;

  function automatic logic [CTL_W-1:0] expected_ctl(timeline_t t, int offset, bit marked);
    logic [CTL_W-1:0] ctl;
    int               addr;
    bit               pass_last;
    addr                   = t.base + offset;
    pass_last              = offset == t.length - 1;
    ctl                    = '0;
    ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]               = LBP_CTL_MODE_W'(t.mode);
    ctl[LBP_CTL_FIRST_IT]  = t.first;
    ctl[LBP_CTL_GRP_FIRST] = tbl.desc_mem[addr][LBP_DESC_FIRST];
    ctl[LBP_CTL_GRP_LAST]  = tbl.desc_mem[addr][LBP_DESC_LAST] | pass_last;
    ctl[LBP_CTL_PASS_LAST] = pass_last;
    ctl[LBP_CTL_LAYER_END] = tbl.desc_mem[addr][LBP_DESC_LAYER] &&
        tbl.desc_mem[addr][LBP_DESC_LAST];
    ctl[LBP_CTL_FLOODING]  = t.flood;
    if (t.mode == LBP_MODE_ITER) begin
      ctl[LBP_CTL_ITER_START]  = offset == 0;
      ctl[LBP_CTL_ITER_END]    = pass_last;
      ctl[LBP_CTL_LAYER_START] = tbl.layer_start(addr);
    end
    if (marked) ctl |= END_MARK;
    return ctl;
  endfunction

  task automatic check_stage(string stage, ref stage_t seen[$], input longint first_cycle,
                             input timeline_t t, input int delay_from, input bit check_addr);
    if (seen.size() != t.issued) begin
      fail($sformatf("%s count, pass base %0d mode %0d", stage, t.base, t.mode), $sformatf(
           "%0d", t.issued), $sformatf("%0d", seen.size()));
      return;
    end
    for (int offset = 0; offset < t.issued; offset++) begin
      longint             want;
      logic   [CTL_W-1:0] ctl;
      want = first_cycle + offset + ((offset >= delay_from) ? t.hold : 0);
      ctl  = expected_ctl(t, offset, 1'b0) & ~END_MARK;
      if (seen[offset].cycle != want) begin
        fail($sformatf("%s cycle of offset %0d, pass base %0d", stage, offset, t.base), $sformatf(
             "%0d", want), $sformatf("%0d", seen[offset].cycle));
        return;
      end
      if (check_addr && seen[offset].addr != t.base + offset) begin
        fail($sformatf("%s address of offset %0d", stage, offset), $sformatf("%0d", t.base + offset
             ), $sformatf("%0d", seen[offset].addr));
        return;
      end
      if (stage != "TF" && (seen[offset].ctl & ~END_MARK) != ctl) begin
        fail($sformatf("%s control of offset %0d, pass base %0d", stage, offset, t.base), $sformatf(
             "%02h", ctl), $sformatf("%02h", seen[offset].ctl & ~END_MARK));
        return;
      end
    end
  endtask

  // Compare every stage of the last pass with the model
  task automatic check_timeline(string stimulus, timeline_t t);
    longint tf0;
    int     group_end[$];
    longint fn_cycle [$];
    longint pop_cycle[$];
    longint last_pop;

    if (seen_req.size() != 1 || seen_start.size() != 1 || seen_done.size() != 1) begin
      fail({stimulus, " pass events"}, "one request, start and done", $sformatf(
           "%0d, %0d, %0d", seen_req.size(), seen_start.size(), seen_done.size()));
      return;
    end
    tf0 = seen_req[0] + 1;
    expect_int({stimulus, " start cycle"}, tf0, seen_start[0]);

    // TF, DEC and PC are held with HZ, later stages follow HZ
    check_stage("TF", seen_tf, tf0, t, t.hold_from + 3, 1'b1);
    check_stage("DEC", seen_dec, tf0 + 1, t, t.hold_from + 2, 1'b1);
    check_stage("PC", seen_pc, tf0 + 2, t, t.hold_from + 1, 1'b1);
    check_stage("HZ", seen_hz, tf0 + 3, t, t.hold_from, 1'b1);
    check_stage("RX", seen_rx, tf0 + 4, t, t.hold_from, 1'b1);

    if (!written_mode(t.mode)) begin
      expect_int({stimulus, " bit-mode CN1 count"}, 0, seen_cn1.size());
      expect_int({stimulus, " bit-mode OUT count"}, 0, seen_out.size());
      if (seen_rx.size() > 0) begin
        expect_int({stimulus, " done cycle (last RX + 3)"}, seen_rx[$].cycle + 3, seen_done[0]);
      end
    end else begin
      check_stage("CN1", seen_cn1, tf0 + 5, t, t.hold_from, 1'b0);
      check_stage("CN2", seen_cn2, tf0 + 6, t, t.hold_from, 1'b0);

      // Groups as the scheduler closes them, FN the cycle after CN2 of the
      // last segment
      for (int offset = 0; offset < t.issued; offset++) begin
        logic [CTL_W-1:0] ctl;
        ctl = expected_ctl(t, offset, t.aborted && offset == t.issued - 1);
        if (ctl[LBP_CTL_GRP_LAST]) begin
          group_end.push_back(offset);
          fn_cycle.push_back(tf0 + 7 + offset + ((offset >= t.hold_from) ? t.hold : 0));
        end
      end

      // A segment leaves OUT once its group is past FN and the one before
      // it has left
      last_pop = 0;
      for (int offset = 0, group = 0; offset < t.issued; offset++) begin
        longint ready;
        while (group_end[group] < offset) group++;
        ready    = fn_cycle[group] + 1;
        last_pop = (ready > last_pop + 1) ? ready : last_pop + 1;
        pop_cycle.push_back(last_pop);
      end

      expect_int({stimulus, " FN count"}, group_end.size(), seen_fn.size());
      for (int index = 0; index < seen_fn.size() && index < fn_cycle.size(); index++) begin
        if (seen_fn[index].cycle != fn_cycle[index]) begin
          fail($sformatf("%s FN of group %0d", stimulus, index), $sformatf("%0d", fn_cycle[index]),
               $sformatf("%0d", seen_fn[index].cycle));
          break;
        end
      end
      expect_int({stimulus, " OUT count"}, t.issued, seen_out.size());
      expect_int({stimulus, " WB count"}, t.issued, seen_wb.size());
      for (int index = 0; index < seen_out.size() && index < pop_cycle.size(); index++) begin
        if (seen_out[index].cycle != pop_cycle[index]) begin
          fail($sformatf("%s OUT of offset %0d", stimulus, index), $sformatf("%0d", pop_cycle[index]
               ), $sformatf("%0d", seen_out[index].cycle));
          break;
        end
      end
      for (
          int index = 0;
          index < seen_wb.size() && index < seen_out.size() && index < seen_wx.size();
          index++
      ) begin
        logic [CTL_W-1:0] ctl;
        ctl = expected_ctl(t, index, t.aborted && index == t.issued - 1);
        if (seen_wx[index].cycle != seen_out[index].cycle + 1 ||
            seen_wb[index].cycle != seen_out[index].cycle + 2 ||
            seen_wx[index].addr != t.base + index || seen_wb[index].addr != t.base + index ||
            seen_wb[index].ctl != ctl ||
            seen_out[index].ctl != ctl) begin
          fail($sformatf("%s write of offset %0d", stimulus, index), $sformatf(
               "OUT+1, OUT+2, address %0d, ctl %02h", t.base + index, ctl), $sformatf(
               "%0d/%0d/%0d, address %0d/%0d, ctl %02h/%02h",
               seen_out[index].cycle,
               seen_wx[index].cycle,
               seen_wb[index].cycle,
               seen_wx[index].addr,
               seen_wb[index].addr,
               seen_out[index].ctl,
               seen_wb[index].ctl
               ));
          break;
        end
      end
      if (seen_wb.size() > 0) begin
        expect_int({stimulus, " done cycle (last WB + 1)"}, seen_wb[$].cycle + 1, seen_done[0]);
      end
    end

    expect_int({stimulus, " abort"}, longint'(t.aborted), longint'(seen_abort[0]));
    expect_int({stimulus, " abort code"}, t.aborted ? t.code : 0, seen_code[0]);
  endtask

  // ITER and MARK segments are written back, the others end at RX
  function automatic bit written_mode(int mode);
    return mode == LBP_MODE_ITER || mode == LBP_MODE_MARK_NEAR || mode == LBP_MODE_MARK_FAR;
  endfunction

  function automatic timeline_t plain_timeline(int mode, bit first);
    timeline_t t;
    t.base      = (mode == LBP_MODE_OUTPUT) ? int'(ctx_l_it) : 0;
    t.length    = (mode == LBP_MODE_OUTPUT) ? int'(ctx_l_cm) : int'(ctx_l_it);
    t.issued    = t.length;
    t.mode      = mode;
    t.first     = (mode == LBP_MODE_OUTPUT) ? 1'b0 : first;
    t.flood     = host_cfg_flooding;
    t.hold      = 0;
    t.hold_from = t.length + 8;
    t.aborted   = 1'b0;
    t.code      = 0;
    return t;
  endfunction

  // Random bits for every array the posterior stand-in shows
  task automatic randomize_bits();
    for (int index = 0; index < VARS; index++) begin
      decision_bits[index]    = 1'($urandom_range(1));
      solution_bits[0][index] = 1'($urandom_range(1));
      solution_bits[1][index] = 1'($urandom_range(1));
    end
    for (int check = 0; check < CHECKS; check++) ing_syndrome[check] = 1'($urandom_range(1));
    for (int index = 0; index < VARS; index++) near_bits[index] = 1'($urandom_range(3) == 0);
  endtask

  // ==========================================================================
  // Pass server
  // ==========================================================================
  // Every scheduler test pass runs here, so the checks are built once
  bit        pass_request = 1'b0;
  string     pass_stimulus;
  timeline_t pass_timeline;
  bit        pass_check_timeline;
  bit        pass_check_results;

  task automatic serve_pass(string stimulus, timeline_t t, bit with_timeline, bit with_results);
    pass_stimulus       = stimulus;
    pass_timeline       = t;
    pass_check_timeline = with_timeline;
    pass_check_results  = with_results;
    pass_request        = 1'b1;
    wait (!pass_request);
  endtask

  initial begin
    forever begin
      int              waited;
      int              unsat_before;
      bit [CHECKS-1:0] fold_before;
      bit [CHECKS-1:0] fold_model;
      wait (pass_request);
      unsat_before = int'(chk_unsat);
      fold_before  = chk_fold;
      clear_stages();
      while (sch_busy) @(posedge clk);
      pulse_pass(pass_timeline.mode, pass_timeline.first);
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!sch_pass_done && waited < PASS_TIMEOUT);
      if (waited >= PASS_TIMEOUT) fail(pass_stimulus, "sch_pass_done", "time-out");
      @(posedge clk);
      if (pass_check_timeline) check_timeline(pass_stimulus, pass_timeline);
      if (pass_check_results && pass_timeline.mode == LBP_MODE_MARK_FAR) begin
        expect_int({pass_stimulus, " count held over a MARK_FAR pass"}, unsat_before, chk_unsat);
        if (chk_fold !== fold_before) begin
          fail({pass_stimulus, " fold held over a MARK_FAR pass"}, $sformatf("%h", fold_before),
               $sformatf("%h", chk_fold));
        end
      end else if (pass_check_results && pass_timeline.mode == LBP_MODE_OUTPUT) begin
        fold_model = tbl.fold(solution_bits[best_select]);
        if (chk_fold !== fold_model) begin
          fail({pass_stimulus, " fold"}, $sformatf("%h", fold_model), $sformatf("%h", chk_fold));
        end
        expect_int({pass_stimulus, " count held over an OUTPUT pass"}, unsat_before, chk_unsat);
      end else if (pass_check_results) begin
        expect_int({pass_stimulus, " unsatisfied count"}, tbl.unsat(
                   pass_timeline.mode == LBP_MODE_ITER ? decision_bits :
                             pass_timeline.mode == LBP_MODE_EVAL ? solution_bits[~best_select] :
                             solution_bits[best_select],
                   ing_syndrome
                   ), chk_unsat);
        if (chk_fold !== fold_before) begin
          fail({pass_stimulus, " fold held over a counting pass"}, $sformatf("%h", fold_before),
               $sformatf("%h", chk_fold));
        end
      end
      pass_request = 1'b0;
    end
  end

  task automatic checked_pass(string stimulus, int mode, bit first);
    serve_pass(stimulus, plain_timeline(mode, first), 1'b1, 1'b1);
  endtask

  // ==========================================================================
  // Scheduler tests
  // ==========================================================================
  task automatic test_sched_modes();
    start_test("sched_modes");
    apply_reset();
    host_cfg_flooding = 1'b1;
    build_table('{4, 1, 4, 3, 2, 1}, '{2, 1, 3, 1, 4}, 80);
    randomize_bits();
    checked_pass("ITER first", LBP_MODE_ITER, 1'b1);
    checked_pass("ITER", LBP_MODE_ITER, 1'b0);
    randomize_bits();
    checked_pass("EVAL", LBP_MODE_EVAL, 1'b0);
    checked_pass("OUTPUT", LBP_MODE_OUTPUT, 1'b0);
    randomize_bits();
    checked_pass("ITER after OUTPUT", LBP_MODE_ITER, 1'b0);
    best_select = ~best_select;
    checked_pass("OUTPUT other array", LBP_MODE_OUTPUT, 1'b0);

    // A hazard term in flooding order never stalls
    hazard_addr = 5;
    hazard_left = 20;
    checked_pass("ITER with hazard in flooding", LBP_MODE_ITER, 1'b0);
    expect_int("stall cycles in flooding", 0, seen_stalls);
    hazard_left = 0;

    // One-address sections
    build_table('{1}, '{1}, 100);
    randomize_bits();
    checked_pass("single ITER", LBP_MODE_ITER, 1'b1);
    checked_pass("single EVAL", LBP_MODE_EVAL, 1'b0);
    checked_pass("single OUTPUT", LBP_MODE_OUTPUT, 1'b0);
  endtask

  task automatic test_sched_drain();
    start_test("sched_drain");
    apply_reset();
    host_cfg_flooding = 1'b1;
    build_table('{32, 1, 1, 4, 1, 4, 3, 2, 1, 32, 4, 3, 1}, '{3, 1}, 90);
    randomize_bits();
    checked_pass("mixed groups ITER", LBP_MODE_ITER, 1'b1);
    if (flight_max > FLIGHT || flight_max < 32) begin
      fail("segments between HZ and WB", $sformatf("32 to %0d", FLIGHT), $sformatf("%0d", flight_max
           ));
    end
    checked_pass("mixed groups EVAL", LBP_MODE_EVAL, 1'b0);
    checked_pass("mixed groups ITER again", LBP_MODE_ITER, 1'b0);
  endtask

  // Bank conflict at one address of a pass: the segments up to the one at
  // TF in the conflict cycle finish, the youngest closes its group
  task automatic conflict_case(int mode, int addr);
    timeline_t t;
    string     stimulus;
    stimulus       = $sformatf("conflict at address %0d mode %0d", addr, mode);
    t              = plain_timeline(mode, 1'b0);
    t.aborted      = 1'b1;
    t.code         = LBP_JOB_CONFLICT;
    t.issued       = (addr - t.base + 3 < t.length) ? addr - t.base + 3 : t.length;
    conflict_addr  = addr;
    conflict_mode  = mode;
    conflict_iter  = -1;
    conflict_armed = 1'b1;
    serve_pass(stimulus, t, 1'b1, 1'b0);
    conflict_armed = 1'b0;
    checked_pass({stimulus, ", clean pass after"}, LBP_MODE_ITER, 1'b0);
  endtask

  task automatic test_sched_conflict();
    start_test("sched_conflict");
    apply_reset();
    host_cfg_flooding = 1'b1;
    build_table('{4, 1, 4, 3, 2, 1}, '{2, 1, 3}, 80);
    randomize_bits();
    conflict_case(LBP_MODE_ITER, 1);
    conflict_case(LBP_MODE_ITER, 0);
    conflict_case(LBP_MODE_ITER, 4);
    conflict_case(LBP_MODE_ITER, 7);
    conflict_case(LBP_MODE_ITER, 13);
    conflict_case(LBP_MODE_ITER, 14);
    conflict_case(LBP_MODE_EVAL, 6);
    conflict_case(LBP_MODE_OUTPUT, int'(ctx_l_it) + 1);
    conflict_case(LBP_MODE_OUTPUT, int'(ctx_l_it + ctx_l_cm) - 1);
  endtask

  // Layered order: holds of 1 and 64 cycles, then one the watchdog ends
  int hold_lengths[2] = '{1, LBP_WATCHDOG_HOLD};

  task automatic test_sched_hold();
    timeline_t t;
    start_test("sched_hold");
    apply_reset();
    host_cfg_flooding = 1'b0;
    model_on          = 1'b0;
    tb_pass_cap       = 8'd1;
    build_table('{4, 1, 4, 3, 2, 1}, '{2}, 80);
    randomize_bits();

    foreach (hold_lengths[index]) begin
      int hold;
      hold        = hold_lengths[index];
      hazard_addr = 5;
      hazard_left = hold;
      t           = plain_timeline(LBP_MODE_ITER, 1'b0);
      t.hold      = hold;
      t.hold_from = 5;
      serve_pass($sformatf("hold of %0d cycles", hold), t, 1'b1, 1'b1);
      expect_int($sformatf("hold of %0d cycles, stall cycles", hold), hold, seen_stalls);
      expect_int($sformatf("hold of %0d cycles, hold statistics", hold), hold, seen_holds);
    end

    // A hazard one cycle past the limit: 128 stall cycles, the stop in the
    // 129th, then the segments at DEC, PC and HZ finish
    hazard_addr = 6;
    hazard_left = LBP_WATCHDOG_HOLD + 1;
    t           = plain_timeline(LBP_MODE_ITER, 1'b0);
    t.hold      = LBP_WATCHDOG_HOLD + 1;
    t.hold_from = 6;
    t.aborted   = 1'b1;
    t.code      = LBP_JOB_WATCHDOG;
    t.issued    = 6 + 3;
    serve_pass("watchdog", t, 1'b1, 1'b0);
    hazard_left = 0;
    expect_int("watchdog stall cycles", LBP_WATCHDOG_HOLD + 1, seen_stalls);
    checked_pass("clean pass after the watchdog", LBP_MODE_ITER, 1'b0);
    host_cfg_flooding = 1'b1;
    model_on          = 1'b1;
  endtask

  // Post-processor passes: MARK_NEAR and MARK_FAR are written back like
  // ITER, SCAN ends at RX, and only SCAN takes the collector hold
  task automatic test_sched_osd_passes();
    timeline_t t;
    start_test("sched_osd_passes");
    apply_reset();
    model_on    = 1'b0;
    tb_pass_cap = 8'd1;
    build_table('{4, 1, 4, 3, 2, 1}, '{2, 1, 3}, 80);

    for (int order = 0; order < 2; order++) begin
      host_cfg_flooding = order == 0;
      randomize_bits();
      checked_pass("EVAL before the marks", LBP_MODE_EVAL, 1'b0);
      flags_set = 0;
      checked_pass("MARK_NEAR", LBP_MODE_MARK_NEAR, 1'b0);
      expect_int("MARK_NEAR row flags set", tbl.unsat(solution_bits[best_select], ing_syndrome),
                 flags_set);
      checked_pass("MARK_FAR", LBP_MODE_MARK_FAR, 1'b0);
      checked_pass("SCAN", LBP_MODE_SCAN, 1'b0);
      checked_pass("OUTPUT after SCAN", LBP_MODE_OUTPUT, 1'b0);
      checked_pass("ITER after the post-processor passes", LBP_MODE_ITER, 1'b0);
    end

    // Neither an interlock term nor a collector hold stalls a MARK pass
    host_cfg_flooding = 1'b0;
    foreach (hold_lengths[index]) begin
      hazard_addr   = 5;
      hazard_left   = hold_lengths[index];
      osd_hold_addr = 3;
      osd_hold_left = hold_lengths[index];
      checked_pass($sformatf("MARK_NEAR with hazard and hold %0d", hold_lengths[index]),
                   LBP_MODE_MARK_NEAR, 1'b0);
      expect_int("stall cycles in MARK_NEAR", 0, seen_stalls);
    end
    hazard_left = 0;

    // A collector hold outside SCAN never stalls
    osd_hold_addr = 4;
    osd_hold_left = 9;
    checked_pass("EVAL with a collector hold", LBP_MODE_EVAL, 1'b0);
    expect_int("stall cycles in EVAL", 0, seen_stalls);
    osd_hold_left = 9;
    checked_pass("layered ITER with a collector hold", LBP_MODE_ITER, 1'b0);
    expect_int("stall cycles in ITER", 0, seen_stalls);
    osd_hold_left = 0;

    // SCAN holds HZ while the collector asks, and the interlock statistics
    // do not count it
    foreach (hold_lengths[index]) begin
      int hold;
      hold          = hold_lengths[index];
      osd_hold_addr = 5;
      osd_hold_left = hold;
      t             = plain_timeline(LBP_MODE_SCAN, 1'b0);
      t.hold        = hold;
      t.hold_from   = 5;
      serve_pass($sformatf("SCAN hold of %0d cycles", hold), t, 1'b1, 1'b1);
      expect_int($sformatf("SCAN hold of %0d cycles, stall cycles", hold), hold, seen_stalls);
      expect_int($sformatf("SCAN hold of %0d cycles, hold statistics", hold), 0, seen_holds);
    end

    // A SCAN hold past the watchdog limit: 128 stall cycles, the stop in the
    // 129th, and the stop ends the stall although the hold stays raised
    osd_hold_addr = 6;
    osd_hold_left = LBP_WATCHDOG_HOLD + 5;
    t             = plain_timeline(LBP_MODE_SCAN, 1'b0);
    t.hold        = LBP_WATCHDOG_HOLD + 1;
    t.hold_from   = 6;
    t.aborted     = 1'b1;
    t.code        = LBP_JOB_WATCHDOG;
    t.issued      = 6 + 3;
    serve_pass("SCAN watchdog", t, 1'b1, 1'b0);
    osd_hold_left = 0;
    expect_int("SCAN watchdog stall cycles", LBP_WATCHDOG_HOLD + 1, seen_stalls);
    expect_int("SCAN watchdog hold statistics", 0, seen_holds);
    checked_pass("clean SCAN after the watchdog", LBP_MODE_SCAN, 1'b0);
    if (flags_checked == 0) fail("row flags", "compared after MARK and SCAN groups", "none");

    // A bank conflict stops the post-processor passes as it stops a leg's
    conflict_case(LBP_MODE_MARK_NEAR, 4);
    conflict_case(LBP_MODE_MARK_FAR, 13);
    conflict_case(LBP_MODE_SCAN, 7);
    host_cfg_flooding = 1'b1;
    model_on          = 1'b1;
  endtask

  // A table whose group never closes fills the flight limit, and the
  // watchdog ends the throttled pass
  task automatic test_sched_throttle();
    start_test("sched_throttle");
    apply_reset();
    host_cfg_flooding = 1'b1;
    build_table('{100}, '{1}, 60);
    randomize_bits();
    serve_pass("throttle", plain_timeline(LBP_MODE_ITER, 1'b0), 1'b0, 1'b0);
    expect_int("throttle: segments issued", FLIGHT, seen_tf.size());
    expect_int("throttle: segments written", FLIGHT, seen_wb.size());
    expect_int("throttle: passes ended", 1, seen_done.size());
    if (seen_done.size() == 1) begin
      expect_int("throttle: abort", 1, longint'(seen_abort[0]));
      expect_int("throttle: code", LBP_JOB_WATCHDOG, seen_code[0]);
    end
    expect_int("throttle: FN count", 1, seen_fn.size());
    if (flight_max > FLIGHT) begin
      fail("throttle: segments between HZ and WB", $sformatf("at most %0d", FLIGHT), $sformatf(
           "%0d", flight_max));
    end
    if (seen_tf.size() == FLIGHT && seen_fn.size() == 1) begin
      // Throttled from the cycle after the last issue for 64 hold cycles,
      // stopped in the next one, marked in the one after, FN after that
      expect_int("throttle: FN cycle", seen_tf[FLIGHT-1].cycle + LBP_WATCHDOG_HOLD + 3,
                 seen_fn[0].cycle);
    end
    if (seen_wb.size() > 0 && (seen_wb[$].ctl & END_MARK) != END_MARK) begin
      fail("throttle: marks on the last write", $sformatf("%02h", END_MARK), $sformatf(
           "%02h", seen_wb[$].ctl));
    end
    build_table('{4, 1}, '{1}, 80);
    checked_pass("clean pass after the throttle", LBP_MODE_ITER, 1'b0);
  endtask

  // ==========================================================================
  // Layered runs
  // ==========================================================================
  // A satisfying decision for a fresh syndrome, and decisions that fail in
  // chosen groups only: each flips one variable that no row of another
  // group reads
  bit [VARS-1:0] good_bits;

  task automatic fresh_syndrome();
    for (int index = 0; index < VARS; index++) good_bits[index] = ($urandom_range(99) < 3);
    ing_syndrome = tbl.syndrome_of(good_bits);
  endtask

  function automatic bit [VARS-1:0] failing_in(int groups[$]);
    bit [VARS-1:0] bits;
    bits = good_bits;
    foreach (groups[index]) begin
      int group;
      int picked;
      group  = groups[index];
      picked = -1;
      foreach (tbl.iter_rows[row]) begin
        if (tbl.iter_rows[row].group != group || picked >= 0) continue;
        foreach (tbl.iter_rows[row].vars[slot]) begin
          int  id;
          bit  private_var;
          id          = tbl.iter_rows[row].vars[slot];
          private_var = 1'b1;
          foreach (tbl.iter_rows[other]) begin
            if (tbl.iter_rows[other].group != group &&
                tbl.iter_rows[other].vars.sum() with (int'(item == id)) != 0) begin
              private_var = 1'b0;
            end
          end
          if (private_var && picked < 0) picked = id;
        end
      end
      if (picked < 0) begin
        fail($sformatf("failing decision for group %0d", group), "a private variable", "none");
      end else begin
        bits[picked] ^= 1'b1;
      end
    end
    return bits;
  endfunction

  // Make a segment read a variable of another one (lane 0, slot 0), so a
  // layer boundary between them holds
  task automatic share_variable(int from_addr, int to_addr);
    logic [LBP_SLOT_W-1:0] field;
    field = tbl.seg_mem[from_addr][0][0+:LBP_SLOT_W];
    field[LBP_SLOT_VALID] = 1'b1;
    tbl.seg_mem[from_addr][0][0+:LBP_SLOT_W] = field;
    tbl.seg_mem[to_addr][0][0+:LBP_SLOT_W] = field;
    tbl.seg_mem[from_addr][0][LBP_SEG_ROW_VALID] = 1'b1;
    tbl.seg_mem[to_addr][0][LBP_SEG_ROW_VALID] = 1'b1;
    tbl.rows_from_table();
  endtask

  // One layer per group, as build_table leaves it, or none at all
  task automatic clear_layers();
    for (int addr = 0; addr < tbl.l_it; addr++) tbl.set_layer(addr, 1'b0);
  endtask

  // A layered run with one snapshot per iteration. check_run compares it
  // with the decision rule when it ends; the caller names the outcome too.
  task automatic layered_run(string stimulus, int cap, bit [VARS-1:0] bits[$], int iters,
                             bit converged);
    timeline_t t;
    run_bits    = bits;
    tb_pass_cap = 8'(cap);
    t           = plain_timeline(LBP_MODE_ITER, 1'b1);
    serve_pass(stimulus, t, 1'b0, 1'b0);
    if (seen_done.size() == 1) begin
      expect_int({stimulus, " abort"}, 0, longint'(seen_abort[0]));
      expect_int({stimulus, " iterations"}, iters, seen_run_iters[0]);
      expect_int({stimulus, " converged"}, longint'(converged), longint'(seen_run_converged[0]));
      if (seen_run_converged[0] && seen_run_iters[0] >= 1) begin
        int last;
        last = (seen_run_iters[0] <= bits.size()) ? seen_run_iters[0] - 1 : bits.size() - 1;
        expect_int({stimulus, " unsatisfied rows of the converged iteration"}, 0,
                   tbl.unsat(bits[last], ing_syndrome));
      end
    end
  endtask

  task automatic test_layered_runs();
    bit [VARS-1:0] bits[$];
    start_test("layered_runs");
    apply_reset();
    runs_checked = 0;
    host_cfg_flooding = 1'b0;

    // Continuous runs over one-group layers: early failures go on at once,
    // a failure in the last group only waits for the checker
    build_table('{2, 1, 3, 1, 2, 4, 1}, '{2}, 90);
    fresh_syndrome();
    bits = '{failing_in('{0}), failing_in('{1, 6}), failing_in('{6}), good_bits};
    layered_run("early, early, late, converged", 8, bits, 4, 1'b1);
    bits = '{good_bits};
    layered_run("converged in the first iteration", 8, bits, 1, 1'b1);
    bits = '{failing_in('{2}), failing_in('{3}), failing_in('{0, 4})};
    layered_run("cap reached", 3, bits, 3, 1'b0);
    bits = '{failing_in('{5})};
    layered_run("cap of 0", 0, bits, 1, 1'b0);
    bits = '{failing_in('{1}), failing_in('{6}), good_bits};
    layered_run("cap equals the converged iteration", 3, bits, 3, 1'b1);
    expect_int("iteration counts: runs checked", 5, runs_checked);

    // A table with every group in one layer: the wrap is the only boundary
    build_table('{3, 1, 2, 2, 1}, '{1}, 90);
    clear_layers();
    tbl.set_layer(tbl.l_it - 1, 1'b1);
    fresh_syndrome();
    bits = '{failing_in('{0}), failing_in('{4}), good_bits};
    layered_run("one layer", 6, bits, 3, 1'b1);

    // No LAYER_LAST anywhere, not even on the last address: address 0 still
    // starts a layer, so iteration i + 1 waits for the writes of iteration i
    clear_layers();
    bits = '{failing_in('{1}), failing_in('{2}), failing_in('{3}), failing_in('{0})};
    layered_run("wrap without LAYER_LAST", 4, bits, 4, 1'b0);
    if (seen_stalls == 0) fail("wrap without LAYER_LAST", "holds at the wrap", "none");

    // LAYER_LAST inside a group is ignored. The segment after it shares a
    // variable with it, so a boundary there would wait for a write that
    // needs the segment itself.
    build_table('{3, 2, 4}, '{1}, 90);
    tbl.set_layer(1, 1'b1);
    tbl.set_layer(6, 1'b1);
    share_variable(1, 2);
    share_variable(7, 8);
    fresh_syndrome();
    bits = '{failing_in('{0}), failing_in('{2}), good_bits};
    layered_run("LAYER_LAST inside a group", 5, bits, 3, 1'b1);
  endtask

  // Review findings on the iteration flag
  task automatic test_layered_flag();
    bit [VARS-1:0] bits[$];
    start_test("layered_flag");
    apply_reset();
    host_cfg_flooding = 1'b0;

    // A short run right after a failed one: the flag of the old run names
    // the same iteration, and the pass start must clear it
    build_table('{1, 1, 1}, '{1}, 90);
    fresh_syndrome();
    bits = '{failing_in('{2})};
    layered_run("failed run", 1, bits, 1, 1'b0);
    expect_int("flag after the failed run", 1, chk_iter_fail);
    build_table('{1}, '{1}, 100);
    fresh_syndrome();
    bits = '{good_bits};
    layered_run("short run after a failed run", 4, bits, 1, 1'b1);

    // A late failure of iteration i - 1 reaches the checker after the run
    // went on early to iteration i, which satisfies every row
    build_table('{1, 1, 1, 1, 1, 1, 1, 1}, '{1}, 90);
    clear_layers();
    fresh_syndrome();
    bits = '{failing_in('{0, 7}), good_bits};
    layered_run("late failure at the wrap", 4, bits, 2, 1'b1);
    bits = '{failing_in('{0, 7}), failing_in('{0, 7}), good_bits};
    layered_run("late failures, two wraps", 4, bits, 3, 1'b1);

  endtask

  // Every address of the iteration section reads variables of its own
  // (bank from the lane, entry from the address), and one address reads
  // none and checks no row
  task automatic private_variables(int empty_addr);
    for (int addr = 0; addr < tbl.l_it; addr++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          logic [LBP_SLOT_W-1:0] field;
          field = tbl.seg_mem[addr][lane][slot*LBP_SLOT_W+:LBP_SLOT_W];
          field[LBP_ENTRY_W-1:0] = LBP_ENTRY_W'(addr);
          field[LBP_SLOT_BANK_LSB+:LBP_BANK_W] = LBP_BANK_W'(lane);
          if (addr == empty_addr) field[LBP_SLOT_VALID] = 1'b0;
          tbl.seg_mem[addr][lane][slot*LBP_SLOT_W+:LBP_SLOT_W] = field;
        end
        if (addr == empty_addr) tbl.seg_mem[addr][lane][LBP_SEG_ROW_VALID] = 1'b0;
      end
    end
    tbl.rows_from_table();
  endtask

  // Five one-segment layers. A forced hold on address 1 keeps ITER_END of
  // iteration 1 at TF until the failed row at address 0 is on record, so
  // iteration 2 starts early and issues its own ITER_END before that of
  // iteration 1 has passed the checker. Address 1 reads no variable, so the
  // interlock holds no read of iteration 2 before its ITER_END. The end
  // marker of iteration 1 must not decide iteration 2, whose row at
  // address 0 fails too.
  task automatic test_layered_short_section();
    bit [VARS-1:0] bits[$];
    start_test("layered_short_section");
    apply_reset();
    host_cfg_flooding = 1'b0;
    build_table('{1, 1, 1, 1, 1}, '{1}, 90);
    private_variables(1);
    fresh_syndrome();
    hazard_addr = 1;
    hazard_left = 4;
    bits = '{failing_in('{0}), failing_in('{0}), good_bits};
    layered_run("early go past a held ITER_END", 4, bits, 3, 1'b1);
    expect_int("forced hold cycles left", 0, hazard_left);

    // The same run without the hold waits for the checker in iteration 1
    hazard_left = 0;
    layered_run("same run without the hold", 4, bits, 3, 1'b1);
    hazard_addr = -1;
  endtask

  // Abort in a layered run, in the middle of a group of iteration 2, and at
  // a layer start whose read would hold
  task automatic layered_abort(string stimulus, int addr, int iter);
    bit [VARS-1:0] bits[$];
    timeline_t     t;
    fresh_syndrome();
    bits           = '{failing_in('{0}), failing_in('{1}), failing_in('{2}), good_bits};
    run_bits       = bits;
    tb_pass_cap    = 8'd6;
    conflict_addr  = addr;
    conflict_mode  = LBP_MODE_ITER;
    conflict_iter  = iter;
    conflict_armed = 1'b1;
    t              = plain_timeline(LBP_MODE_ITER, 1'b1);
    serve_pass(stimulus, t, 1'b0, 1'b0);
    conflict_armed = 1'b0;
    conflict_iter  = -1;
    if (seen_done.size() != 1) return;
    expect_int({stimulus, " abort"}, 1, longint'(seen_abort[0]));
    expect_int({stimulus, " code"}, LBP_JOB_CONFLICT, seen_code[0]);
    if (seen_wb.size() == 0 || (seen_wb[$].ctl & END_MARK) != END_MARK) begin
      fail({stimulus, " marks on the youngest segment"}, "GRP_LAST and PASS_LAST", "missing");
    end
    if (seen_tf.size() < iter * tbl.l_it + (addr + 1)) begin
      fail({stimulus, " segments issued"}, $sformatf("at least %0d", iter * tbl.l_it + addr + 1),
           $sformatf("%0d", seen_tf.size()));
    end
  endtask

  task automatic test_layered_abort();
    bit [VARS-1:0] bits[$];
    start_test("layered_abort");
    apply_reset();
    host_cfg_flooding = 1'b0;
    build_table('{4, 3, 5}, '{1}, 90);
    share_variable(3, 4);
    share_variable(6, 7);
    layered_abort("conflict mid-group in iteration 2", 5, 1);
    layered_abort("conflict at a held layer start", 4, 1);
    layered_abort("conflict at address 0 of iteration 3", 0, 2);
    layered_abort("conflict at the last address", 11, 0);

    // A clean run afterwards
    fresh_syndrome();
    bits = '{failing_in('{1}), good_bits};
    layered_run("clean run after the aborts", 4, bits, 2, 1'b1);
  endtask

  // Holds behind long groups. A one-segment layer reads a variable of the
  // last segment before it. Behind two 32-segment groups the hold is n + 6
  // cycles. The flight limit is only reached with a group longer than a row
  // may be, and there the read holds at most 69 cycles. The watchdog stays
  // quiet in both.
  task automatic hold_bound_case(string stimulus, int groups[$], int hold_expected,
                                 int flight_expected);
    bit [VARS-1:0] bits[$];
    int            reader;
    build_table(groups, '{1}, 90);
    reader = tbl.l_it - 2;
    clear_layers();
    tbl.set_layer(reader - 1, 1'b1);
    tbl.set_layer(reader, 1'b1);
    tbl.set_layer(reader + 1, 1'b1);
    share_variable(reader - 1, reader);
    fresh_syndrome();
    bits = '{failing_in('{0}), good_bits};
    layered_run(stimulus, 2, bits, 2, 1'b1);
    $display("%s: longest hold %0d cycles, deepest flight %0d", stimulus, stall_run_max, flight_max);
    expect_int({stimulus, " longest hold"}, hold_expected, stall_run_max);
    if (stall_run_max > 69) fail({stimulus, " longest hold"}, "at most 69", $sformatf(
                                 "%0d", stall_run_max));
    expect_int({stimulus, " segments between HZ and WB"}, flight_expected, flight_max);
  endtask

  task automatic test_layered_hold_bound();
    start_test("layered_hold_bound");
    apply_reset();
    host_cfg_flooding = 1'b0;
    hold_bound_case("behind two 32-segment groups", '{32, 32, 1, 1}, 38, 39);
    stall_run_max = 0;
    hold_bound_case("at full flight depth", '{62, 1, 1, 1}, 68, FLIGHT);
  endtask

  // ==========================================================================
  // LFSR model
  // ==========================================================================
  int unsigned lfsr_state[POSITIONS];

  function automatic void lfsr_seed_model(int unsigned seed, int window);
    for (int lane = 0; lane < POSITIONS; lane++) begin
      lfsr_state[lane] = seed ^ (window << 16) ^ (lane << 8) ^ 32'h0000_00A5;
      if (lfsr_state[lane] == 0) lfsr_state[lane] = 1;
    end
  endfunction

  function automatic int lfsr_draw_model(int lane, int gamma_min, int gamma_max);
    int unsigned state;
    int          draw;
    state = lfsr_state[lane];
    draw  = 0;
    for (int step = 0; step < 8; step++) begin
      int unsigned out;
      out   = state & 1;
      state = (state >> 1) ^ (out != 0 ? 32'h8020_0003 : 32'h0);
      draw |= int'(out) << step;
    end
    lfsr_state[lane] = state;
    if (gamma_max < gamma_min) return gamma_min;
    return gamma_min + ((draw * (gamma_max - gamma_min + 1)) >> 8);
  endfunction

  // ==========================================================================
  // Job stand-ins and event log
  // ==========================================================================
  window_plan plans                    [        $];
  job_t       job;
  string      events                   [        $];
  int         vpu_window;
  int         vpu_leg;
  int         vpu_iter;
  int         releases = 0;
  int         inits_done = 0;
  bit         job_over = 1'b0;
  longint     last_swap_cycle = -1;
  longint     last_init_cycle = -1;
  longint     dump_drop_cycle = -1;
  longint     first_capture_cycle = -1;
  bit         gamma_check = 1'b0;
  int         last_run_iters = 1;
  int         eval_requests = 0;
  int         gamma_expected           [POSITIONS];
  int         gamma_draws = 0;

  function automatic string op_name(int op);
    case (op)
      LBP_SWEEP_INIT:    return "INIT";
      LBP_SWEEP_UPDATE:  return "UPDATE";
      LBP_SWEEP_CAPTURE: return "CAPTURE";
      LBP_SWEEP_LEG_END: return "LEG_END";
      LBP_SWEEP_APPLY:   return "APPLY";
      default:           return "NONE";
    endcase
  endfunction

  // Init sweep guard of the preparation state
  localparam logic [3:0] LEG_ST_PREP = 4'd1;
  localparam logic [3:0] LEG_ST_RELEASE = 4'd10;

  wire prep_wait = u_leg_ctrl.state_q == LEG_ST_PREP && !host_swap_req &&
      !(ing_win_ready && ing_win_error) && !u_leg_ctrl.can_sweep;

  c_prep_wait : cover property (@(posedge clk) disable iff (!rst_n) prep_wait);

  // Cycles around each preparation state entered from a release
  typedef struct {
    longint step;
    longint report;
    longint freed;
    longint prep;
    longint first_wait;
    longint pass_end;
    longint init;
    int     waits;
  } prep_timing_t;

  prep_timing_t prep_timings     [$];
  prep_timing_t prep_open;
  bit           prep_is_open = 1'b0;
  int           prep_wait_cycles = 0;
  longint       last_step_cycle = -1;
  longint       report_cycle = -1;
  longint       release_cycle = -1;
  logic   [3:0] leg_state_before = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_is_open     = 1'b0;
      leg_state_before = '0;
    end else begin
      if (u_leg_ctrl.state_q == LEG_ST_PREP && leg_state_before == LEG_ST_RELEASE) begin
        prep_open.step       = last_step_cycle;
        prep_open.report     = report_cycle;
        prep_open.freed      = release_cycle;
        prep_open.prep       = cycle;
        prep_open.first_wait = -1;
        prep_open.pass_end   = -1;
        prep_open.init       = -1;
        prep_open.waits      = 0;
        prep_is_open         = 1'b1;
      end
      if (prep_wait) begin
        prep_wait_cycles++;
        if (prep_is_open) begin
          if (prep_open.waits == 0) prep_open.first_wait = cycle;
          prep_open.waits++;
        end
      end
      if (prep_is_open && sch_pass_done) prep_open.pass_end = cycle;
      if (prep_is_open && sweep_valid_sw0 && sweep_op_sw0 == LBP_SWEEP_INIT &&
          sweep_step_sw0 == 0) begin
        prep_open.init = cycle;
        prep_timings.push_back(prep_open);
        prep_is_open = 1'b0;
      end
      if (sweep_valid_sw0 && sweep_last_sw0) last_step_cycle = cycle;
      if (leg_win_done) report_cycle = cycle;
      if (cmt_win_release) release_cycle = cycle;
      leg_state_before = u_leg_ctrl.state_q;
    end
  end

  // Memory strengths one cycle after each mixing step
  always @(posedge clk) begin
    if (rst_n && gamma_check) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        int seen;
        seen = int'($signed(leg_gamma_sw1[lane*GAMMA_W+:GAMMA_W]));
        if (seen != gamma_expected[lane]) begin
          fail($sformatf("memory strength of lane %0d, draw %0d", lane, gamma_draws), $sformatf(
               "%0d", gamma_expected[lane]), $sformatf("%0d", seen));
          break;
        end
      end
      gamma_draws++;
    end
    gamma_check <= 1'b0;
    if (rst_n && leg_sweep_mix_sw0) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        gamma_expected[lane] = lfsr_draw_model(lane, int'($signed(host_cfg_gamma_min)),
                                               int'($signed(host_cfg_gamma_max)));
      end
      gamma_check <= 1'b1;
    end
    if (rst_n && leg_win_take) begin
      lfsr_seed_model(host_job_seed, int'(ing_win_index));
    end
  end

  // Sweep effects on the posterior stand-in, passes and selection logged
  always @(posedge clk) begin
    if (rst_n) begin
      if (leg_win_take && !ing_win_error && last_init_cycle <= last_swap_cycle) begin
        fail($sformatf("take of window %0d", ing_win_index), $sformatf(
             "init after the swap in cycle %0d", last_swap_cycle), $sformatf(
             "init in cycle %0d", last_init_cycle));
      end

      if (sweep_valid_sw0) begin
        int op;
        op = int'(sweep_op_sw0);
        if (sweep_step_sw0 == 0) begin
          if (op == LBP_SWEEP_LEG_END) begin
            events.push_back($sformatf("LEG_END m=%0d", leg_sweep_mix_sw0));
          end else if (op == LBP_SWEEP_CAPTURE && !host_cfg_flooding) begin
            events.push_back($sformatf("CAPTURE s=%0d", leg_capture_snap));
          end else begin
            events.push_back(op_name(op));
          end
          if (op == LBP_SWEEP_INIT) last_init_cycle = cycle;
          if (op == LBP_SWEEP_CAPTURE && first_capture_cycle < 0) first_capture_cycle = cycle;
        end
        if (sweep_last_sw0 && vpu_window < plans.size()) begin
          case (op)
            LBP_SWEEP_INIT: begin
              vpu_leg       = 0;
              vpu_iter      = 0;
              decision_bits = plans[vpu_window].decision[0][0];
              run_bits      = plans[vpu_window].decision[0];
              inits_done++;
            end
            LBP_SWEEP_UPDATE: begin
              if (!host_cfg_flooding) begin
                vpu_iter = plans[vpu_window].decision[vpu_leg].size() - 1;
              end else begin
                vpu_iter++;
              end
              if (vpu_iter < plans[vpu_window].decision[vpu_leg].size()) begin
                decision_bits = plans[vpu_window].decision[vpu_leg][vpu_iter];
              end
            end

            // A converged layered run captures the snapshots of its last
            // iteration, any other run the posteriors after the update
            LBP_SWEEP_CAPTURE: begin
              if (leg_capture_snap) begin
                solution_bits[~best_select] = run_bits[(last_run_iters <= run_bits.size()) ?
                                                       last_run_iters - 1 : run_bits.size() - 1];
              end else begin
                solution_bits[~best_select] = decision_bits;
              end
            end
            LBP_SWEEP_LEG_END: begin
              vpu_leg++;
              vpu_iter = 0;
              if (vpu_leg < 16 && plans[vpu_window].decision[vpu_leg].size() > 0) begin
                decision_bits = plans[vpu_window].decision[vpu_leg][0];
                run_bits      = plans[vpu_window].decision[vpu_leg];
              end
            end
            default: ;
          endcase
        end
      end

      if (sch_pass_done && pass_kind == KIND_LEG) begin
        if (sch_pass_abort) begin
          events.push_back($sformatf("%s abort", u_sched.pass_mode_q != LBP_MODE_ITER ? "EVAL" :
                                     host_cfg_flooding ? "ITER" : "RUN"));
        end else if (u_sched.pass_mode_q == LBP_MODE_ITER && !host_cfg_flooding) begin
          events.push_back($sformatf("RUN f=%0d n=%0d c=%0d", run_first, sch_run_iters,
                                     sch_run_converged));
          last_run_iters = hz_iter;
        end else if (u_sched.pass_mode_q == LBP_MODE_ITER) begin
          events.push_back($sformatf("ITER f=%0d u=%0d", u_sched.pass_first_q, chk_unsat));
        end else begin
          events.push_back($sformatf("EVAL u=%0d", chk_unsat));
        end
      end

      // The evaluation pass starts with the first step of the leg-end sweep
      if (leg_req && leg_mode == LBP_MODE_EVAL && !(sweep_valid_sw0 &&
          sweep_op_sw0 == LBP_SWEEP_LEG_END && sweep_step_sw0 == 0)) begin
        fail("evaluation request", "with leg-end step 0", $sformatf(
             "sweep valid %0b op %0d step %0d", sweep_valid_sw0, sweep_op_sw0,
             sweep_step_sw0));
      end
      if (leg_req && leg_mode == LBP_MODE_EVAL) eval_requests++;

      if (sel_flip) best_select <= ~best_select;
      if (sel_done) events.push_back($sformatf("SEL flip=%0d found=%0d", sel_flip, sel_found));
      if (cmt_win_release) releases++;

      // Bank conflict in a chosen iteration of a chosen leg
      if (emem_conflict) begin
        conflict_armed <= 1'b0;
      end else if (leg_req && vpu_window < plans.size() && leg_mode == LBP_MODE_ITER &&
                   plans[vpu_window].abort_leg == vpu_leg &&
                   (!host_cfg_flooding || plans[vpu_window].abort_iter == vpu_iter)) begin
        conflict_addr  <= plans[vpu_window].abort_addr;
        conflict_mode  <= LBP_MODE_ITER;
        conflict_iter  <= host_cfg_flooding ? -1 : plans[vpu_window].abort_iter;
        conflict_armed <= 1'b1;
      end
    end
  end

  // Context swap: made after four cycles in which the request is high and
  // no unit reads the active context, so a read that starts while the
  // request is high is caught
  int swap_timer = 0;

  always @(posedge clk) begin
    if (rst_n && host_swap_req && !leg_ctx_busy && !cmt_ctx_busy) begin
      if (swap_timer == 3) begin
        host_swap_req   <= 1'b0;
        last_swap_cycle <= cycle;
        swap_timer      <= 0;
      end else begin
        swap_timer <= swap_timer + 1;
      end
    end else begin
      if (rst_n && host_swap_req && swap_timer != 0) begin
        fail("swap request", "context free until the swap", "context read started");
      end
      swap_timer <= 0;
    end
  end

  // Result backpressure: the dump keeps the arrays busy after a release
  always @(posedge clk) begin
    if (dump_left > 0) begin
      dump_left <= dump_left - 1;
      if (dump_left == 1) begin
        cmt_dump_busy   <= 1'b0;
        dump_drop_cycle <= cycle + 1;
      end
    end
  end

  // ==========================================================================
  // Job server
  // ==========================================================================
  // One-cycle pulses driven from the job server
  localparam int PULSE_JOB_START = 0;
  localparam int PULSE_PASS = 1;
  localparam int PULSE_RELEASE = 2;
  localparam int PULSE_JOB_DONE = 3;

  task automatic pulse(int which);
    case (which)
      PULSE_JOB_START: host_job_start <= 1'b1;
      PULSE_PASS:      cmt_pass_req <= 1'b1;
      PULSE_RELEASE:   cmt_win_release <= 1'b1;
      default:         cmt_job_done <= 1'b1;
    endcase
    @(posedge clk);
    host_job_start  <= 1'b0;
    cmt_pass_req    <= 1'b0;
    cmt_win_release <= 1'b0;
    cmt_job_done    <= 1'b0;
  endtask

  task automatic ingest_proc();
    for (int window = 0; window < job.windows; window++) begin
      window_plan plan;
      plan = plans[window];
      while (releases < window && !job_over) @(posedge clk);
      if (job_over) break;
      repeat (plan.ready_delay) @(posedge clk);
      ing_win_index <= 16'(window);
      ing_win_last  <= window == job.windows - 1;
      ing_win_error <= plan.framing_error;
      ing_syndrome  <= plan.syndrome;
      ing_win_ready <= 1'b1;
      do @(posedge clk); while (!(leg_win_take && ing_win_ready) && !job_over);
      ing_win_ready <= 1'b0;
      if (plan.framing_error) break;
    end
  endtask

  // A swap request while a window is awaited after its init sweep
  task automatic swap_proc();
    for (int window = 1; window < job.windows; window++) begin
      int inits;
      while (releases < window && !job_over) @(posedge clk);
      if (job_over) break;
      if (plans[window].swap_in_ready) begin
        inits = inits_done;
        while (inits_done == inits && !job_over) @(posedge clk);
        repeat (LAT + 4) @(posedge clk);
        host_swap_req <= 1'b1;
        @(posedge clk);
        while (host_swap_req) @(posedge clk);
      end
    end
  endtask

  task automatic check_window(window_plan plan, int window, window_expect_t outcome);
    string stimulus;
    stimulus = $sformatf("job %s window %0d", job.name, window);
    expect_int({stimulus, " index"}, window, leg_win_index);
    expect_int({stimulus, " error"}, longint'(outcome.error), longint'(leg_win_error));
    expect_int({stimulus, " code"}, outcome.code, leg_win_err_code);
    expect_int({stimulus, " last"}, outcome.error || window == job.windows - 1, leg_win_last);
    expect_int({stimulus, " legs"}, outcome.legs, leg_win_legs);
    expect_int({stimulus, " iterations"}, outcome.iters, leg_win_iters);
    expect_int({stimulus, " post-processor outcome"}, outcome.osd, leg_win_osd);
    if (outcome.error) return;
    expect_int({stimulus, " best unsatisfied"}, outcome.best_unsat, sel_best_unsat);
    expect_int({stimulus, " best weight"}, outcome.best_weight, int'($signed(sel_best_weight)));
    expect_int({stimulus, " solutions found"}, outcome.found, sel_found);
    if (solution_bits[best_select] !== outcome.best_bits) begin
      fail({stimulus, " best array"}, "the model's best candidate", "other bits");
    end
    if (events.size() != outcome.events.size()) begin
      fail({stimulus, " events"}, $sformatf("%p", outcome.events), $sformatf("%p", events));
      return;
    end
    foreach (events[index]) begin
      if (events[index] != outcome.events[index]) begin
        fail($sformatf("%s event %0d", stimulus, index), outcome.events[index], events[index]);
        return;
      end
    end
  endtask

  task automatic commit_proc();
    for (int window = 0; window < job.windows; window++) begin
      window_plan                  plan;
      window_expect_t              outcome;
      bit             [CHECKS-1:0] fold_model;
      plan = plans[window];
      while (!leg_win_done) @(posedge clk);
      outcome = tbl.model_window(plan, job);
      check_window(plan, window, outcome);
      events.delete();
      vpu_window++;
      if (leg_win_error) begin
        repeat (3) @(posedge clk);
        pulse(PULSE_JOB_DONE);
        job_over = 1'b1;
        return;
      end

      // Output pass over the commit section. A plan may release the window
      // with the request, which the leg controller's terms allow.
      if (window != job.windows - 1 && ctx_l_cm != 0) begin
        @(posedge clk);
        while (sch_busy) @(posedge clk);
        cmt_ctx_busy <= 1'b1;
        if (plan.release_with_pass) cmt_win_release <= 1'b1;
        pulse(PULSE_PASS);
        while (!sch_pass_done) @(posedge clk);
        cmt_ctx_busy <= 1'b0;
        @(posedge clk);
        fold_model = tbl.fold(outcome.best_bits);
        if (chk_fold !== fold_model) begin
          fail($sformatf("job %s window %0d fold", job.name, window), $sformatf("%h", fold_model),
               $sformatf("%h", chk_fold));
        end
      end
      if (plan.release_with_pass && window != job.windows - 1 && ctx_l_cm != 0) continue;
      repeat (plan.release_delay) @(posedge clk);
      if (window + 1 < job.windows && plans[window+1].dump_cycles > 0) begin
        cmt_dump_busy <= 1'b1;
        dump_left     <= plans[window+1].dump_cycles;
        first_capture_cycle = -1;
      end
      if (window + 1 < job.windows && plans[window+1].swap_at_release) begin
        host_swap_req <= 1'b1;
      end
      pulse(PULSE_RELEASE);
      if (window == job.windows - 1) begin
        repeat (2) @(posedge clk);
        pulse(PULSE_JOB_DONE);
        job_over = 1'b1;
        return;
      end
    end
  endtask

  bit job_request = 1'b0;

  // Every job runs here, so the stand-ins are built once. A job with
  // abandon_after set is cut by a reset after that many cycles.
  initial begin
    forever begin
      longint started;
      wait (job_request);
      events.delete();
      vpu_window          = 0;
      releases            = 0;
      job_over            = 1'b0;
      host_job_seed       = job.seed;
      host_cfg_legs       = 5'(job.legs);
      host_cfg_sol_target = 5'(job.target);
      host_cfg_gamma_min  = 8'(job.gamma_min);
      host_cfg_gamma_max  = 8'(job.gamma_max);
      // The host register block turns a cap of 0 into 1
      for (int leg = 0; leg < 16; leg++) begin
        host_cfg_caps[leg*LBP_CAP_W+:LBP_CAP_W] = 8'(code_table::cap_of(job, leg));
      end
      host_cfg_flooding = !job.layered;
      while (sch_busy) @(posedge clk);
      pulse(PULSE_JOB_START);
      started = cycle;
      fork
        ingest_proc();
        commit_proc();
        swap_proc();
      join_none
      if (job.abandon_after > 0) begin
        repeat (job.abandon_after) @(posedge clk);
        disable fork;
        apply_reset();
      end else begin
        while (!job_over && cycle - started < JOB_TIMEOUT) @(posedge clk);
        if (!job_over) fail($sformatf("job %s", job.name), "job end", "time-out");
        disable fork;
        repeat (4) @(posedge clk);
        if (u_leg_ctrl.state_q != 0) begin
          fail($sformatf("job %s end", job.name), "leg controller idle", $sformatf(
               "state %0d", u_leg_ctrl.state_q));
        end
      end
      job_request = 1'b0;
    end
  end

  task automatic run_job(job_t settings, window_plan scripts[$]);
    job         = settings;
    plans       = scripts;
    job_request = 1'b1;
    wait (!job_request);
  endtask

  function automatic job_t make_job(string name, int windows, int legs, int target, int caps[$]);
    job_t settings;
    settings.name          = name;
    settings.windows       = windows;
    settings.legs          = legs;
    settings.target        = target;
    settings.gamma_min     = -32;
    settings.gamma_max     = 96;
    settings.seed          = int'($urandom());
    settings.abandon_after = 0;
    settings.layered       = 1'b0;
    for (int leg = 0; leg < 16; leg++) begin
      settings.caps[leg] = (leg < caps.size()) ? caps[leg] : 2;
    end
    return settings;
  endfunction

  // ==========================================================================
  // Leg and window tests
  // ==========================================================================
  task automatic leg_table();
    host_cfg_flooding = 1'b1;
    build_table('{4, 1, 4, 3, 2, 1}, '{2, 1, 3, 1}, 85);
  endtask

  task automatic test_leg_converge();
    job_t settings;
    start_test("leg_converge");
    apply_reset();
    leg_table();

    // Convergence in the first iteration
    settings = make_job("converge_first", 1, 1, 1, '{4});
    run_job(settings, '{tbl.make_plan(settings, '{0}, '{})});

    // Convergence in iteration 3 of 8
    settings = make_job("converge_later", 1, 1, 1, '{8});
    run_job(settings, '{tbl.make_plan(settings, '{3}, '{})});

    // Cap reached, the evaluation pass counts the unsatisfied checks
    settings = make_job("cap_eval", 1, 1, 1, '{3});
    run_job(settings, '{tbl.make_plan(settings, '{-1}, '{0})});

    // Cap reached with a satisfying last update
    settings = make_job("cap_satisfying", 1, 2, 1, '{2, 2});
    run_job(settings, '{tbl.make_plan(settings, '{-1, -1}, '{1, 0})});

    // A cap of zero counts as one
    settings = make_job("cap_zero", 1, 2, 2, '{0, 0});
    run_job(settings, '{tbl.make_plan(settings, '{-1, 0}, '{0, 0})});
  endtask

  task automatic test_leg_select();
    job_t       settings;
    window_plan plan;
    int         light;
    start_test("leg_select");
    apply_reset();
    leg_table();

    // Target of two reached at leg 2 of 5
    settings = make_job("target_early", 1, 5, 2, '{3, 2, 2, 2, 2});
    run_job(settings, '{tbl.make_plan(settings, '{1, -1, 0, 0, 0}, '{0, 0, 0, 0, 0})});

    // Ties: the same candidate again keeps the first, a worse one changes
    // nothing, the same count with a lower weight wins
    settings = make_job("ties", 1, 4, 16, '{2, 2, 2, 2});
    plan = tbl.make_plan(settings, '{-1, -1, -1, -1}, '{0, 0, 0, 0});
    plan.decision[1][2] = plan.decision[0][2];
    plan.decision[2][2] = tbl.noisy(plan.decision[0][2], plan.syndrome);
    while (tbl.unsat(
        plan.decision[2][2], plan.syndrome
    ) <= tbl.unsat(
        plan.decision[0][2], plan.syndrome
    )) begin
      plan.decision[2][2] = tbl.noisy(plan.decision[2][2], plan.syndrome);
    end
    plan.decision[3][2] = plan.decision[0][2];
    light = tbl.lighter_flip(plan.decision[3][2]);
    plan.decision[3][2][light] ^= 1'b1;
    run_job(settings, '{plan});

    // Satisfying legs: an equal weight keeps the first, a lighter one wins
    settings = make_job("satisfying_ties", 1, 3, 16, '{2, 2, 2});
    plan = tbl.make_plan(settings, '{0, 1, 0}, '{});
    plan.decision[1][1] = plan.decision[0][0];
    plan.decision[1][2] = plan.decision[0][0];
    plan.decision[2][0] = plan.decision[0][0];
    light = tbl.lighter_flip(plan.decision[2][0]);
    plan.decision[2][0][light] ^= 1'b1;
    run_job(settings, '{plan});
  endtask

  // Memory strengths over several windows and ranges. The directed seeds
  // make one lane of window 0 zero (window seed 0x0, 0x2D00, 0x0100, 0x2A00
  // and 0x3F00 for lanes 0, 45, 1, 42 and 63), because the shared lanes
  // derive every other lane from a lower one.
  task automatic test_lfsr();
    job_t        settings;
    window_plan  scripts  [$];
    int          ranges   [8] [2];
    int unsigned zero_seeds[8];
    start_test("lfsr");
    apply_reset();
    leg_table();
    ranges = '{
        '{-32, 96},
        '{5, -3},
        '{-128, 127},
        '{0, 0},
        '{-20, 40},
        '{-128, 127},
        '{-50, 77},
        '{-128, 127}
    };
    zero_seeds = '{0, 0, 32'h0000_00A5, 0, 32'h0000_2DA5, 32'h0000_01A5, 32'h0000_2AA5,
                   32'h0000_3FA5};
    foreach (ranges[index]) begin
      int draws_before;
      settings = make_job($sformatf("lfsr_%0d", index), 3, 4, 16, '{1, 1, 1, 1});
      settings.gamma_min = ranges[index][0];
      settings.gamma_max = ranges[index][1];
      if (zero_seeds[index] != 0) settings.seed = zero_seeds[index];
      scripts.delete();
      for (int window = 0; window < 3; window++) begin
        scripts.push_back(tbl.make_plan(settings, '{-1, 0, -1, -1}, '{0, 0, 0, 0}));
      end
      draws_before = gamma_draws;
      run_job(settings, scripts);
      expect_int($sformatf("job %s draws", settings.name), 3 * 3 * STEPS,
                 gamma_draws - draws_before);
    end
  endtask

  // Every draw against every span on a lanes copy of its own, clocked
  // apart so that the 197,376 cases cost few bench cycles. The seeds 0 to
  // 255 give every first draw, which all lanes but the zero lane share.
  logic                          scale_clk = 1'b0;
  logic                          scale_load = 1'b0;
  logic                          scale_draw = 1'b0;
  logic [                  31:0] scale_seed = '0;
  logic [           GAMMA_W-1:0] scale_min = '0;
  logic [           GAMMA_W-1:0] scale_max = '0;
  wire  [POSITIONS*GAMMA_W-1:0] scale_gamma;

  lbp_lfsr_lanes u_scale_lanes (
      .clk           (scale_clk),
      .rst_n         (rst_n),
      .lfsr_seed_load(scale_load),
      .lfsr_seed     (scale_seed),
      .lfsr_gamma_min(scale_min),
      .lfsr_gamma_max(scale_max),
      .lfsr_draw     (scale_draw),
      .lfsr_gamma    (scale_gamma)
  );

  task automatic scale_tick();
    #1 scale_clk = 1'b1;
    #1 scale_clk = 1'b0;
  endtask

  // First draw of a plain lane from its specified state
  function automatic int first_draw(int unsigned state);
    int draw;
    if (state == 0) state = 1;
    draw = 0;
    for (int step = 0; step < 8; step++) begin
      int unsigned out;
      out   = state & 1;
      state = (state >> 1) ^ (out != 0 ? 32'h8020_0003 : 32'h0);
      draw |= int'(out) << step;
    end
    return draw;
  endfunction

  task automatic test_lanes_scale();
    int    cases = 0;
    bit    draw_seen[256];
    string range_text;
    start_test("lanes_scale");
    apply_reset();
    for (int span = 0; span <= 256; span++) begin
      int lows[3];
      if (span == 0) begin
        lows = '{127, 5, -127};
      end else begin
        lows = '{-128, 128 - span, -128 + (256 - span) / 2};
      end
      foreach (lows[choice]) begin
        int low;
        int high;
        low  = lows[choice];
        high = (span == 0) ? ((choice == 1) ? -3 : -128) : low + span - 1;
        range_text = $sformatf("range %0d .. %0d", low, high);
        for (int seed = 0; seed < 256; seed++) begin
          int draw;
          scale_seed = seed;
          scale_min  = GAMMA_W'(low);
          scale_max  = GAMMA_W'(high);
          scale_load = 1'b1;
          scale_tick();
          scale_load = 1'b0;
          scale_draw = 1'b1;
          scale_tick();
          scale_draw = 1'b0;
          for (int lane = 0; lane < POSITIONS; lane++) begin
            int expected;
            int seen;
            draw = first_draw(seed ^ (lane << 8));
            draw_seen[draw] = 1'b1;
            expected = low + ((draw * span) >> 8);
            seen = int'($signed(scale_gamma[lane*GAMMA_W+:GAMMA_W]));
            if (seen != expected) begin
              fail($sformatf("%s, seed %0d, lane %0d, draw %0d", range_text, seed, lane, draw),
                   $sformatf("%0d", expected), $sformatf("%0d", seen));
            end
          end
          cases++;
        end
      end
    end
    foreach (draw_seen[draw]) begin
      if (!draw_seen[draw]) fail("first draws of seeds 0 .. 255", "every draw", $sformatf(
                                 "draw %0d missing", draw));
    end
    expect_int("lanes_scale cases", 257 * 3 * 256, cases);
  endtask

  // Windows, folds, swaps, backpressure and errors
  task automatic test_window_flow();
    job_t       settings;
    window_plan scripts  [$];
    window_plan plan;
    start_test("window_flow");
    apply_reset();
    leg_table();

    // Four windows with folds, a swap at a release, a swap while a window
    // is awaited, and a dump that holds back the first capture
    settings = make_job("windows", 4, 2, 1, '{3, 3});
    scripts.delete();
    for (int window = 0; window < 4; window++) begin
      plan = tbl.make_plan(settings, '{$urandom_range(2) - 1, 1}, '{0, 0});
      plan.ready_delay = (window == 2) ? 120 : $urandom_range(0, 30);
      scripts.push_back(plan);
    end
    scripts[1].swap_at_release = 1'b1;
    scripts[2].swap_in_ready   = 1'b1;
    scripts[3].dump_cycles     = 400;
    scripts[3].ready_delay     = 0;
    run_job(settings, scripts);
    if (dump_drop_cycle < 0 || first_capture_cycle != dump_drop_cycle + 1) begin
      fail("capture held by the dump", $sformatf("cycle %0d", dump_drop_cycle + 1), $sformatf(
           "cycle %0d", first_capture_cycle));
    end

    // Framing error on the second window, which becomes ready while a swap
    // holds back the init sweep
    settings = make_job("framing", 3, 1, 1, '{2});
    scripts.delete();
    scripts.push_back(tbl.make_plan(settings, '{1}, '{}));
    plan                 = tbl.make_plan(settings, '{1}, '{});
    plan.framing_error   = 1'b1;
    plan.swap_at_release = 1'b1;
    scripts.push_back(plan);
    scripts.push_back(tbl.make_plan(settings, '{1}, '{}));
    run_job(settings, scripts);

    // Framing error on the first window
    settings = make_job("framing_first", 1, 1, 1, '{2});
    plan = tbl.make_plan(settings, '{1}, '{});
    plan.framing_error = 1'b1;
    run_job(settings, '{plan});

    // Bank conflict in iteration 1 of leg 1
    settings = make_job("conflict", 2, 3, 16, '{3, 3, 3});
    plan = tbl.make_plan(settings, '{-1, -1, 2}, '{0, 0, 0});
    plan.abort_leg = 1;
    plan.abort_iter = 1;
    plan.abort_addr = 6;
    run_job(settings, '{plan, tbl.make_plan(settings, '{0, 0, 0}, '{})});

    // A clean job after the error
    settings = make_job("after_error", 2, 2, 1, '{2, 2});
    run_job(settings,
            '{tbl.make_plan(settings, '{1, 0}, '{}), tbl.make_plan(settings, '{-1, -1}, '{0, 1})});
  endtask

  // Init sweep after a release. A window that ends with its leg-end sweep
  // and is released without a pass leaves the sweeper idle by the time the
  // preparation state is entered, because the selection answers five
  // cycles after the last step. A release that goes out with the OUTPUT
  // pass makes the preparation state wait for the scheduler.
  task automatic test_prep_wait();
    job_t         settings;
    window_plan   plan;
    prep_timing_t timing;
    int           waits_before;
    start_test("prep_wait");
    apply_reset();
    host_cfg_flooding = 1'b1;

    // Release without a pass, as early as the commit stand-in can
    build_table('{4, 1, 4, 3, 2, 1}, '{}, 85);
    settings = make_job("prep_after_leg_end", 2, 1, 1, '{4});
    plan = tbl.make_plan(settings, '{0}, '{});
    plan.release_delay = 0;
    prep_timings.delete();
    waits_before = prep_wait_cycles;
    run_job(settings, '{plan, tbl.make_plan(settings, '{0}, '{})});
    if (prep_timings.size() != 1) begin
      fail("prep_after_leg_end preparation", "one entry after a release", $sformatf(
           "%0d", prep_timings.size()));
    end else begin
      timing = prep_timings[0];
      $display("prep_after_leg_end: last step %0d, report %0d, release %0d, prep %0d, init %0d",
               timing.step, timing.report, timing.freed, timing.prep, timing.init);
      expect_int("prep_after_leg_end report after the last step", 6, timing.report - timing.step);
      expect_int("prep_after_leg_end release after the report", 1,
                 timing.freed - timing.report);
      expect_int("prep_after_leg_end preparation after the release", 1,
                 timing.prep - timing.freed);
      expect_int("prep_after_leg_end guard cycles", 0, timing.waits);
      expect_int("prep_after_leg_end init after the preparation", 1, timing.init - timing.prep);
    end
    expect_int("prep_after_leg_end guard cycles in the job", 0, prep_wait_cycles - waits_before);

    // Release with the OUTPUT pass
    leg_table();
    settings = make_job("prep_beside_output", 2, 1, 1, '{4});
    plan = tbl.make_plan(settings, '{0}, '{});
    plan.release_with_pass = 1'b1;
    prep_timings.delete();
    waits_before = prep_wait_cycles;
    run_job(settings, '{plan, tbl.make_plan(settings, '{0}, '{})});
    if (prep_timings.size() != 1) begin
      fail("prep_beside_output preparation", "one entry after a release", $sformatf(
           "%0d", prep_timings.size()));
    end else begin
      timing = prep_timings[0];
      $display("prep_beside_output: report %0d, release %0d, prep %0d, first wait %0d",
               timing.report, timing.freed, timing.prep, timing.first_wait);
      $display("prep_beside_output: %0d waits, pass end %0d, init %0d", timing.waits,
               timing.pass_end, timing.init);
      if (timing.waits == 0) begin
        fail("prep_beside_output guard", "init sweep held by the busy scheduler", "no wait");
      end
      expect_int("prep_beside_output first wait", timing.prep, timing.first_wait);
      if (timing.pass_end < 0 || timing.init != timing.pass_end + 2) begin
        fail("prep_beside_output init sweep", $sformatf(
             "first step two cycles after the pass end in cycle %0d", timing.pass_end), $sformatf(
             "cycle %0d", timing.init));
      end
    end
    if (prep_wait_cycles == waits_before) begin
      fail("prep_beside_output guard cycles in the job", "at least one", "0");
    end
  endtask

  // Reset in the middle of a job, then a clean job
  task automatic test_reset_mid_job();
    job_t settings;
    start_test("reset_mid_job");
    apply_reset();
    leg_table();
    settings = make_job("interrupted", 2, 3, 16, '{4, 4, 4});
    settings.abandon_after = $urandom_range(60, 400);
    run_job(settings,
            '{
                tbl.make_plan(settings, '{-1, -1, -1}, '{0, 0, 0}),
                tbl.make_plan(settings, '{-1, -1, -1}, '{0, 0, 0})
            });
    if (sch_busy || leg_ctx_busy || chk_unsat != 0 || sel_found != 0 || sweep_valid_sw0) begin
      fail("reset in mid-job", "idle units", "state left over");
    end
    settings = make_job("after_reset", 2, 2, 1, '{3, 3});
    run_job(settings,
            '{tbl.make_plan(settings, '{2, 0}, '{}), tbl.make_plan(settings, '{-1, 1}, '{0})});
  endtask

  // Legs in layered order: one run a leg, then update, capture, the
  // evaluation after a capped run, leg end and selection
  task automatic test_leg_layered();
    job_t       settings;
    window_plan plan;
    window_plan scripts  [$];
    start_test("leg_layered");
    apply_reset();
    leg_table();

    settings = make_job("layered_converge_first", 1, 1, 1, '{4});
    settings.layered = 1'b1;
    run_job(settings, '{tbl.make_plan(settings, '{0}, '{})});

    settings = make_job("layered_converge_later", 1, 1, 1, '{8});
    settings.layered = 1'b1;
    run_job(settings, '{tbl.make_plan(settings, '{3}, '{})});

    settings = make_job("layered_cap_eval", 1, 1, 1, '{3});
    settings.layered = 1'b1;
    run_job(settings, '{tbl.make_plan(settings, '{-1}, '{0})});

    settings = make_job("layered_cap_satisfying", 1, 2, 1, '{2, 2});
    settings.layered = 1'b1;
    run_job(settings, '{tbl.make_plan(settings, '{-1, -1}, '{1, 0})});

    settings = make_job("layered_cap_zero", 1, 2, 2, '{0, 0});
    settings.layered = 1'b1;
    run_job(settings, '{tbl.make_plan(settings, '{-1, 0}, '{0, 0})});

    settings = make_job("layered_target", 2, 5, 2, '{3, 2, 2, 2, 2});
    settings.layered = 1'b1;
    run_job(settings,
            '{
                tbl.make_plan(settings, '{1, -1, 0, 0, 0}, '{0, 0, 0, 0, 0}),
                tbl.make_plan(settings, '{-1, -1, -1, 1, 0}, '{0, 1, 0, 0, 0})
            });

    // Bank conflict in iteration 2 of leg 1, then a clean job
    settings = make_job("layered_conflict", 2, 3, 16, '{4, 4, 4});
    settings.layered = 1'b1;
    plan = tbl.make_plan(settings, '{-1, -1, 2}, '{0, 0, 0});
    plan.abort_leg = 1;
    plan.abort_iter = 1;
    plan.abort_addr = 6;
    run_job(settings, '{plan, tbl.make_plan(settings, '{0, 0, 0}, '{})});

    settings = make_job("layered_after_error", 3, 2, 1, '{3, 3});
    settings.layered = 1'b1;
    scripts.delete();
    for (int window = 0; window < 3; window++) begin
      plan = tbl.make_plan(settings, '{$urandom_range(2) - 1, 1}, '{0, 0});
      plan.ready_delay = $urandom_range(0, 30);
      scripts.push_back(plan);
    end
    scripts[1].swap_at_release = 1'b1;
    scripts[2].dump_cycles     = 300;
    run_job(settings, scripts);
  endtask

  // Random settings and scripts
  task automatic test_random_jobs();
    job_t       settings;
    window_plan scripts  [$];
    start_test("random_jobs");
    apply_reset();
    for (int index = 0; index < 8; index++) begin
      int groups[$];
      int caps  [$];
      int legs;
      groups.delete();
      repeat ($urandom_range(1, 10)) groups.push_back($urandom_range(1, 4));
      build_table(groups, '{$urandom_range(1, 3), $urandom_range(1, 2)}, 75);
      legs = $urandom_range(1, 6);
      caps.delete();
      for (int leg = 0; leg < 16; leg++) caps.push_back($urandom_range(0, 4));
      settings = make_job($sformatf("random_%0d", index), $urandom_range(1, 3), legs,
                          $urandom_range(1, 3), caps);

      // Odd jobs run in layered order over random layers, with stray
      // LAYER_LAST bits inside groups
      settings.layered = index % 2 == 1;
      if (settings.layered) begin
        for (int addr = 0; addr < tbl.l_it; addr++) tbl.set_layer(addr, $urandom_range(1));
      end
      settings.gamma_min = $urandom_range(0, 255) - 128;
      settings.gamma_max = $urandom_range(0, 255) - 128;
      scripts.delete();
      for (int window = 0; window < settings.windows; window++) begin
        int         converge[$];
        bit         cap_ok  [$];
        window_plan plan;
        for (int leg = 0; leg < legs; leg++) begin
          converge.push_back(($urandom_range(99) < 40) ? $urandom_range(
                             0, code_table::cap_of(settings, leg) - 1) : -1);
          cap_ok.push_back($urandom_range(99) < 20);
        end
        plan               = tbl.make_plan(settings, converge, cap_ok);
        plan.ready_delay   = $urandom_range(0, 40);
        plan.release_delay = $urandom_range(1, 6);
        plan.dump_cycles   = ($urandom_range(99) < 30) ? $urandom_range(1, 200) : 0;
        scripts.push_back(plan);
      end
      run_job(settings, scripts);
    end
  endtask

  // ==========================================================================
  // Hand-over to a post-processor stand-in
  // ==========================================================================
  // The stand-in runs one APPLY sweep that writes the best candidate with
  // one variable outside every row flipped (kind 0 lighter, kind 1
  // heavier) or the window's error pattern (kind 2, satisfying), asks for
  // a selection with that candidate's count, and hands the window back
  // with the outcome of the selection. It makes no pass, so the scheduler's
  // merge of the pass requests of lbp_osd is not exercised here. An abort
  // is handed back without a pass, so its error record carries the code of
  // no pass.
  int osd_apply_step_sw1 = -1;
  int osd_apply_step_sw2 = -1;

  function automatic int osd_flip_var(bit [VARS-1:0] bits, bit heavier);
    int id;
    do
    id = $urandom_range(VARS - 1);
    while (tbl.row_var[id] || tbl.prior_mem[id] == 0 ||
           ((bits[id] ? tbl.prior_mem[id] < 0 : tbl.prior_mem[id] > 0) != heavier));
    return id;
  endfunction

  // Written bits of an APPLY step at SW3
  always @(posedge clk) begin
    osd_apply_step_sw1 <= (sweep_valid_sw0 && sweep_op_sw0 == LBP_SWEEP_APPLY) ?
        int'(sweep_step_sw0) : -1;
    osd_apply_step_sw2 <= osd_apply_step_sw1;
    if (osd_apply_step_sw2 >= 0 && osd_applied_bits.size() != 0) begin
      for (int position = 0; position < POSITIONS; position++) begin
        vpu_apply_sw3[position] <=
            osd_applied_bits[$][code_table::sweep_var(osd_apply_step_sw2, position)];
      end
    end else begin
      vpu_apply_sw3 <= '0;
    end
  end

  initial begin
    forever begin
      bit            aborted;
      int            kind;
      bit [VARS-1:0] applied;
      @(posedge clk);
      if (!(rst_n && osd_stub_on && leg_osd_start)) continue;
      osd_handovers++;
      aborted = osd_abort_script.size() != 0 && osd_abort_script.pop_front();
      kind    = (osd_kind_script.size() != 0) ? osd_kind_script.pop_front() : 0;
      applied = solution_bits[best_select];
      if (kind == 2) applied = plans[vpu_window].error_bits;
      else applied[osd_flip_var(applied, kind == 1)] ^= 1'b1;
      osd_applied_abort.push_back(aborted);
      osd_applied_bits.push_back(applied);
      repeat (2) @(posedge clk);
      if (aborted) begin
        osd_abort <= 1'b1;
        @(posedge clk);
        osd_abort <= 1'b0;
        continue;
      end

      for (int step = 0; step < STEPS; step++) begin
        osd_sweep_valid_sw0 <= 1'b1;
        osd_sweep_op_sw0    <= LBP_SWEEP_APPLY;
        osd_sweep_step_sw0  <= LBP_SWEEP_W'(step);
        osd_sweep_last_sw0  <= step == STEPS - 1;
        @(posedge clk);
      end
      osd_sweep_valid_sw0 <= 1'b0;
      osd_sweep_op_sw0    <= LBP_SWEEP_NONE;
      osd_sweep_last_sw0  <= 1'b0;
      solution_bits[~best_select] = applied;
      repeat (LBP_SWEEP_LAT + 2) @(posedge clk);

      osd_sel_req   <= 1'b1;
      osd_sel_unsat <= LBP_UNSAT_W'(tbl.unsat(applied, plans[vpu_window].syndrome));
      @(posedge clk);
      osd_sel_req <= 1'b0;
      while (!sel_done) @(posedge clk);
      osd_code <= sel_flip ? LBP_OSD_SOLVED : LBP_OSD_NOT_BETTER;
      @(posedge clk);
      osd_done <= 1'b1;
      @(posedge clk);
      osd_done <= 1'b0;
    end
  end

  task automatic test_osd_hand_over();
    job_t settings;
    int   handovers_before;
    start_test("osd_hand_over");
    apply_reset();
    leg_table();
    osd_stub_on         = 1'b1;
    host_cfg_osd_enable = 1'b1;
    handovers_before    = osd_handovers;

    // A lighter and a heavier correction, and a window that converges and
    // is not handed over
    settings = make_job("osd_one_leg", 3, 1, 1, '{3});
    osd_abort_script = '{0, 0};
    osd_kind_script  = '{0, 1};
    run_job(settings, '{tbl.make_plan(settings, '{-1}, '{0}), tbl.make_plan(settings, '{-1}, '{0}),
                        tbl.make_plan(settings, '{1}, '{})});

    // A satisfying correction becomes the best but is not a solution of a
    // leg, and a heavier one after two legs
    settings = make_job("osd_two_legs", 2, 2, 1, '{2, 3});
    osd_abort_script = '{0, 0};
    osd_kind_script  = '{2, 1};
    run_job(settings, '{tbl.make_plan(settings, '{-1, -1}, '{0, 0}),
                        tbl.make_plan(settings, '{-1, -1}, '{0, 0})});

    // A post-processor abort ends the job with an error record
    settings = make_job("osd_abort", 2, 1, 1, '{2});
    osd_abort_script = '{1};
    osd_kind_script  = '{0};
    run_job(settings, '{tbl.make_plan(settings, '{-1}, '{0}), tbl.make_plan(settings, '{-1}, '{0})});

    expect_int("hand-overs to the stand-in", 5, osd_handovers - handovers_before);
    osd_stub_on         = 1'b0;
    host_cfg_osd_enable = 1'b0;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    seed_name = lbp_seed_name();
    process::self().srandom(lbp_seed_from_name(seed_name));
    $display("seed name %s, seed %08h, lanes %0d", seed_name, lbp_seed_from_name(seed_name), LANES);

    test_sched_modes();
    test_sched_drain();
    test_sched_conflict();
    test_sched_hold();
    test_sched_throttle();
    test_sched_osd_passes();
    test_layered_runs();
    test_layered_flag();
    test_layered_short_section();
    test_layered_abort();
    test_layered_hold_bound();
    test_leg_converge();
    test_leg_select();
    test_lfsr();
    test_lanes_scale();
    test_window_flow();
    test_reset_mid_job();
    test_leg_layered();
    test_random_jobs();
    test_osd_hand_over();
    test_prep_wait();

    // The checkers must have seen the traffic, and the run model every
    // outcome of the decision
    test_name = "checkers";
    $display("runs: %0d early, %0d waited, %0d converged, %0d capped, %0d reads modelled",
             decisions_early, decisions_wait, ends_converged, ends_capped, model_reads);
    if (decisions_early == 0 || decisions_wait == 0 || ends_converged == 0 || ends_capped == 0 ||
        eval_requests == 0 || model_reads == 0) begin
      fail("run decisions", "every outcome seen", "an outcome missing");
    end
    if (u_sched.u_checker.passes_checked == 0 || u_sched.u_checker.writes_checked == 0 ||
        u_leg_ctrl.u_checker.windows_checked == 0 ||
        u_sol_select.u_checker.selections_checked == 0 ||
        u_synd_check.u_checker.cycles_checked == 0) begin
      fail("bound checkers", "traffic seen", "a checker saw nothing");
    end

    $display("checked: %0d passes, %0d writes, %0d windows, %0d selections, %0d draws, %0d cycles",
             u_sched.u_checker.passes_checked, u_sched.u_checker.writes_checked,
             u_leg_ctrl.u_checker.windows_checked, u_sol_select.u_checker.selections_checked,
             gamma_draws, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  /* verilator lint_on PROCASSINIT */
  /* verilator lint_on MULTIDRIVEN */
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
