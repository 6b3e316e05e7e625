// ============================================================================
// lbp_sched_harness.svh : scheduler instance and its neighbours for formal
// ============================================================================

// Included in a formal harness that declares chk_iter_fail, chk_iter_id
// and the localparams SECT_W, ADDR_W, CTL_W, CODE_W, CAP_W, IT_MAX,
// SEG_MAX and CAP_MAX.

  localparam int HAZARD_MAX = 3;
  localparam int HOLD_MAX = 3;

  // Scheduler inputs
  input logic clk;
  input logic rst_n;
  input logic host_cfg_flooding;
  input logic [SECT_W-1:0] ctx_l_it;
  input logic [SECT_W-1:0] ctx_l_cm;
  input logic leg_pass_req;
  input logic [LBP_CTL_MODE_W-1:0] leg_pass_mode;
  input logic leg_pass_first_iter;
  input logic [CAP_W-1:0] leg_pass_cap;
  input logic leg_osd_active;
  input logic osd_pass_req;
  input logic [LBP_CTL_MODE_W-1:0] osd_pass_mode;
  input logic cmt_pass_req;
  input logic [LBP_DESC_W-1:0] ctx_desc_dec;
  input logic emem_conflict;
  input logic [LBP_PLANES-1:0] vpu_hazard_hz;
  input logic osd_hold_hz;

  // Scheduler outputs
  logic sch_issue_free;
  logic sch_issue_decide;
  logic [ID_W-1:0] sch_issue_id;
  logic [ADDR_W-1:0] sch_addr_tf;
  logic sch_stall_iter;
  logic sch_stall_scan;
  logic sch_pass_start;
  logic sch_valid_dec;
  logic [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  logic sch_valid_pc;
  logic [CTL_W-1:0] sch_ctl_pc;
  logic [ADDR_W-1:0] sch_addr_pc;
  logic sch_valid_hz;
  logic [CTL_W-1:0] sch_ctl_hz;
  logic [ADDR_W-1:0] sch_addr_hz;
  logic sch_valid_rx;
  logic [CTL_W-1:0] sch_ctl_rx;
  logic sch_valid_cn1;
  logic [CTL_W-1:0] sch_ctl_cn1;
  logic sch_valid_cn2;
  logic [CTL_W-1:0] sch_ctl_cn2;
  logic sch_valid_fn;
  logic [CTL_W-1:0] sch_ctl_fn;
  logic sch_valid_out_early;
  logic sch_valid_out;
  logic [CTL_W-1:0] sch_ctl_out;
  logic sch_valid_wx;
  logic [CTL_W-1:0] sch_ctl_wx;
  logic [ADDR_W-1:0] sch_addr_wx;
  logic sch_valid_wb;
  logic [CTL_W-1:0] sch_ctl_wb;
  logic [ADDR_W-1:0] sch_addr_wb;
  logic sch_busy;
  logic sch_pass_done;
  logic sch_pass_abort;
  logic [CODE_W-1:0] sch_abort_code;
  logic [CAP_W-1:0] sch_run_iters;
  logic sch_run_converged;
  logic sch_hold_cycle;

  lbp_sched dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_cfg_flooding  (host_cfg_flooding),
      .ctx_l_it           (ctx_l_it),
      .ctx_l_cm           (ctx_l_cm),
      .leg_pass_req       (leg_pass_req),
      .leg_pass_mode      (leg_pass_mode),
      .leg_pass_first_iter(leg_pass_first_iter),
      .leg_pass_cap       (leg_pass_cap),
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

  // Stall and TF read as the other units form them
  logic sch_stall;
  logic sch_ctx_rd_tf;

  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  assign sch_ctx_rd_tf = (sch_issue_free || (sch_issue_decide && chk_iter_fail &&
                          chk_iter_id == sch_issue_id)) && !sch_stall;

  // The scheduler keeps no HZ or WB address, so the harness rebuilds them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_addr_hz <= '0;
      sch_addr_wb <= '0;
    end else begin
      if (!sch_stall) sch_addr_hz <= sch_addr_pc;
      sch_addr_wb <= sch_addr_wx;
    end
  end

  // ==========================================================================
  // Neighbours
  // ==========================================================================
  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Requests: one at a time to an idle scheduler, sections fixed. The leg
  // controller is quiet while lbp_osd holds the window.
  logic leg_req;
  logic [LBP_CTL_MODE_W-1:0] leg_mode;
  logic [SECT_W-1:0] l_it_fixed;
  logic [SECT_W-1:0] l_cm_fixed;
  logic flooding_fixed;

  always @(posedge clk) begin
    l_it_fixed     <= ctx_l_it;
    l_cm_fixed     <= ctx_l_cm;
    flooding_fixed <= host_cfg_flooding;
  end

  assign leg_req  = leg_pass_req || (leg_osd_active && osd_pass_req);
  assign leg_mode = leg_osd_active ? osd_pass_mode : leg_pass_mode;

  always @(*) begin
    assume (ctx_l_it >= 1 && ctx_l_it <= IT_MAX && 10'(ctx_l_it) + 10'(ctx_l_cm) <= SEG_MAX);
    assume (leg_pass_cap <= CAP_MAX);
    if (started) assume (ctx_l_it == l_it_fixed && ctx_l_cm == l_cm_fixed);
    if (started && sch_busy) assume (host_cfg_flooding == flooding_fixed);
    if (leg_osd_active) assume (!leg_pass_req);
    if (leg_req || cmt_pass_req) assume (!sch_busy);
    assume (!(leg_req && cmt_pass_req));
    if (leg_req) begin
      assume (leg_mode == LBP_MODE_ITER || leg_mode == LBP_MODE_EVAL ||
              leg_mode == LBP_MODE_MARK_NEAR || leg_mode == LBP_MODE_MARK_FAR ||
              leg_mode == LBP_MODE_SCAN);
    end
    if (cmt_pass_req) assume (ctx_l_cm != 0);
  end

  // Posterior unit: the hazard never lasts more than HAZARD_MAX cycles
  logic [1:0] hazard_run = '0;

  always @(posedge clk) hazard_run <= (|vpu_hazard_hz) ? hazard_run + 2'd1 : 2'd0;

  always @(*) if (hazard_run == HAZARD_MAX) assume (vpu_hazard_hz == '0);

  // Row collector: the hold term is free in every mode and never lasts more
  // than HOLD_MAX cycles
  logic [1:0] hold_run = '0;

  always @(posedge clk) hold_run <= osd_hold_hz ? hold_run + 2'd1 : 2'd0;

  always @(*) if (hold_run == HOLD_MAX) assume (!osd_hold_hz);
