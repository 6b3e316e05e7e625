// ============================================================================
// lbp_sched_formal.sv : formal harness for lbp_sched
// ============================================================================

module lbp_sched_formal (
    clk,
    rst_n,
    host_cfg_flooding,
    ctx_l_it,
    ctx_l_cm,
    leg_pass_req,
    leg_pass_mode,
    leg_pass_first_iter,
    leg_pass_cap,
    cmt_pass_req,
    ctx_desc_dec,
    emem_conflict,
    vpu_hazard_hz,
    chk_iter_fail,
    chk_iter_id
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int SECT_W = 9;
  localparam int ADDR_W = LBP_SEG_ADDR_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int CODE_W = LBP_ERR_CODE_W;
  localparam int CAP_W = LBP_CAP_W;
  localparam int ID_W = LBP_ITER_ID_W;
  localparam logic [CTL_W-1:0] END_MARK = (1 << LBP_CTL_GRP_LAST) | (1 << LBP_CTL_PASS_LAST);
  localparam int SECT_MAX = 3;
  localparam int CAP_MAX = 2;
  localparam int HAZARD_MAX = 3;
  localparam int MODEL_DEPTH = 16;

  input logic clk;
  input logic rst_n;
  input logic host_cfg_flooding;
  input logic [SECT_W-1:0] ctx_l_it;
  input logic [SECT_W-1:0] ctx_l_cm;
  input logic leg_pass_req;
  input logic [1:0] leg_pass_mode;
  input logic leg_pass_first_iter;
  input logic [CAP_W-1:0] leg_pass_cap;
  input logic cmt_pass_req;
  input logic [LBP_DESC_W-1:0] ctx_desc_dec;
  input logic emem_conflict;
  input logic [LBP_PLANES-1:0] vpu_hazard_hz;
  input logic chk_iter_fail;
  input logic [ID_W-1:0] chk_iter_id;

  logic sch_ctx_rd_tf;
  logic [ADDR_W-1:0] sch_addr_tf;
  logic sch_stall;
  logic sch_pass_start;
  logic sch_valid_dec;
  logic [CTL_W-1:0] sch_ctl_dec;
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
      .cmt_pass_req       (cmt_pass_req),
      .ctx_desc_dec       (ctx_desc_dec),
      .emem_conflict      (emem_conflict),
      .vpu_hazard_hz      (vpu_hazard_hz),
      .chk_iter_fail      (chk_iter_fail),
      .chk_iter_id        (chk_iter_id),
      .sch_ctx_rd_tf      (sch_ctx_rd_tf),
      .sch_addr_tf        (sch_addr_tf),
      .sch_stall          (sch_stall),
      .sch_pass_start     (sch_pass_start),
      .sch_valid_dec      (sch_valid_dec),
      .sch_ctl_dec      (sch_ctl_dec),
      .sch_valid_pc       (sch_valid_pc),
      .sch_ctl_pc         (sch_ctl_pc),
      .sch_addr_pc        (sch_addr_pc),
      .sch_valid_hz       (sch_valid_hz),
      .sch_ctl_hz         (sch_ctl_hz),
      .sch_addr_hz        (sch_addr_hz),
      .sch_valid_rx       (sch_valid_rx),
      .sch_ctl_rx         (sch_ctl_rx),
      .sch_valid_cn1      (sch_valid_cn1),
      .sch_ctl_cn1        (sch_ctl_cn1),
      .sch_valid_cn2      (sch_valid_cn2),
      .sch_ctl_cn2        (sch_ctl_cn2),
      .sch_valid_fn       (sch_valid_fn),
      .sch_ctl_fn         (sch_ctl_fn),
      .sch_valid_out      (sch_valid_out),
      .sch_ctl_out        (sch_ctl_out),
      .sch_valid_wx       (sch_valid_wx),
      .sch_ctl_wx         (sch_ctl_wx),
      .sch_addr_wx        (sch_addr_wx),
      .sch_valid_wb       (sch_valid_wb),
      .sch_ctl_wb         (sch_ctl_wb),
      .sch_addr_wb        (sch_addr_wb),
      .sch_busy           (sch_busy),
      .sch_pass_done      (sch_pass_done),
      .sch_pass_abort     (sch_pass_abort),
      .sch_abort_code     (sch_abort_code),
      .sch_run_iters      (sch_run_iters),
      .sch_run_converged  (sch_run_converged),
      .sch_hold_cycle     (sch_hold_cycle)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Requests: one at a time to an idle scheduler, with small sections and
  // caps so that several iterations fit the depth of the check
  logic [SECT_W-1:0] l_it_fixed;
  logic [SECT_W-1:0] l_cm_fixed;
  logic flooding_fixed;

  always @(posedge clk) begin
    l_it_fixed     <= ctx_l_it;
    l_cm_fixed     <= ctx_l_cm;
    flooding_fixed <= host_cfg_flooding;
  end

  always @(*) begin
    assume (ctx_l_it >= 1 && ctx_l_it <= SECT_MAX && ctx_l_cm <= SECT_MAX);
    assume (leg_pass_cap >= 1 && leg_pass_cap <= CAP_MAX);
    if (started) assume (ctx_l_it == l_it_fixed && ctx_l_cm == l_cm_fixed);
    if (started && sch_busy) assume (host_cfg_flooding == flooding_fixed);
    if (leg_pass_req || cmt_pass_req) assume (!sch_busy);
    assume (!(leg_pass_req && cmt_pass_req));
    if (leg_pass_req) assume (leg_pass_mode == LBP_MODE_ITER || leg_pass_mode == LBP_MODE_EVAL);
    if (cmt_pass_req) assume (ctx_l_cm != 0);
  end

  // Posterior unit: the hazard never lasts more than HAZARD_MAX cycles
  logic [1:0] hazard_run = '0;

  always @(posedge clk) hazard_run <= (|vpu_hazard_hz) ? hazard_run + 2'd1 : 2'd0;

  always @(*) if (hazard_run == HAZARD_MAX) assume (vpu_hazard_hz == '0);

  // Read order at HZ: ITER segments that pass, in a reference queue
  logic hz_read;
  logic [ADDR_W+CTL_W-1:0] model_seg[MODEL_DEPTH];
  logic [3:0] model_head = '0;
  logic [4:0] model_count = '0;
  logic [ADDR_W-1:0] popped_addr_wx;
  logic [ADDR_W-1:0] popped_addr_wb;
  logic [CTL_W-1:0] popped_ctl_wx;
  logic [CTL_W-1:0] popped_ctl_wb;
  logic [ADDR_W+CTL_W-1:0] head_seg;

  assign hz_read  = sch_valid_hz && !sch_stall && sch_ctl_hz[1:0] == LBP_MODE_ITER;
  assign head_seg = model_seg[model_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      model_head  <= '0;
      model_count <= '0;
    end else begin
      if (hz_read) model_seg[4'(model_head + model_count[3:0])] <= {sch_addr_hz, sch_ctl_hz};
      if (sch_valid_out) model_head <= model_head + 4'd1;
      model_count <= model_count + 5'(hz_read) - 5'(sch_valid_out);
    end
    popped_addr_wx <= head_seg[CTL_W+:ADDR_W];
    popped_addr_wb <= popped_addr_wx;
    popped_ctl_wx  <= head_seg[CTL_W-1:0];
    popped_ctl_wb  <= popped_ctl_wx;
  end

  // Expected read address of an ITER pass: 0 .. L_IT - 1, then wrap
  logic [ADDR_W-1:0] hz_expected = '0;
  logic [7:0] issued = '0;
  logic [7:0] written = '0;
  logic iter_pass = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || sch_pass_start) begin
      hz_expected <= '0;
      issued      <= '0;
      written     <= '0;
    end else begin
      if (hz_read) hz_expected <= (hz_expected == ADDR_W'(l_it_fixed - 1)) ? '0 : hz_expected + 1'b1;
      issued  <= issued + 8'(hz_read);
      written <= written + 8'(sch_valid_wb);
    end
    if (sch_pass_start) iter_pass <= dut.pass_mode_q == LBP_MODE_ITER;
  end

  // Properties: order, groups, one read and one write per edge. Each task
  // of the proof checks one group, which keeps the solver fast.
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef CHECK_READS
      p_model_room : assert (model_count <= MODEL_DEPTH);
      if (hz_read) p_read_walk : assert (sch_addr_hz == hz_expected);
`endif
`ifdef CHECK_ORDER
      if (sch_valid_out) begin
        p_out_has_read : assert (model_count != 0);
        p_out_order : assert ((sch_ctl_out & ~END_MARK) == (head_seg[CTL_W-1:0] & ~END_MARK) &&
                              (head_seg[CTL_W-1:0] & ~sch_ctl_out) == '0);
      end
      if (sch_valid_wb) begin
        p_wb_order : assert (sch_addr_wb == popped_addr_wb &&
                             (sch_ctl_wb & ~END_MARK) == (popped_ctl_wb & ~END_MARK));
      end
`endif
`ifdef CHECK_COUNT
      if (sch_pass_done && iter_pass) p_written_once : assert (issued == written);
`endif
    end
  end

endmodule
