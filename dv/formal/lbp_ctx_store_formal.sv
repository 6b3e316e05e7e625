// ============================================================================
// lbp_ctx_store_formal.sv : formal harness for lbp_ctx_store
// ============================================================================

module lbp_ctx_store_formal (
    clk,
    rst_n,
    ldr_shadow_inval,
    ldr_shadow_set,
    ldr_geom_wr,
    ldr_geom_bits,
    ldr_desc_wr,
    ldr_desc_addr,
    ldr_desc_data,
    ldr_seg_wr,
    ldr_seg_addr,
    ldr_seg_lane,
    ldr_seg_data,
    ldr_prior_wr,
    ldr_prior_step,
    ldr_prior_data,
    ldr_obs_wr,
    ldr_obs_step,
    ldr_obs_pos,
    ldr_obs_data,
    host_swap_pending,
    host_job_running,
    leg_ctx_busy,
    cmt_ctx_busy,
    leg_win_done,
    sch_issue_free,
    sch_issue_decide,
    sch_issue_id,
    chk_iter_fail,
    chk_iter_id,
    sch_stall_iter,
    sch_stall_scan,
    vpu_hazard_hz,
    osd_hold_hz,
    sch_addr_tf,
    leg_sweep_valid_sw0,
    leg_sweep_step_sw0,
    leg_osd_active,
    osd_sweep_valid_sw0,
    osd_sweep_step_sw0,
    cmt_obs_rd,
    cmt_obs_step
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam int PRIOR_W = LBP_SWEEP_VARS * LBP_MSG_W;
  localparam int MASKS_W = LBP_SWEEP_VARS * LBP_OBS;
  localparam int OBS_GROUPS = (LBP_SWEEP_VARS + 1) / 5;

  input logic clk;
  input logic rst_n;
  input logic ldr_shadow_inval;
  input logic ldr_shadow_set;
  input logic ldr_geom_wr;
  input logic [44:0] ldr_geom_bits;
  input logic ldr_desc_wr;
  input logic [LBP_SEG_ADDR_W-1:0] ldr_desc_addr;
  input logic [LBP_DESC_W-1:0] ldr_desc_data;
  input logic ldr_seg_wr;
  input logic [LBP_SEG_ADDR_W-1:0] ldr_seg_addr;
  input logic [LBP_LANE_W-1:0] ldr_seg_lane;
  input logic [LBP_SEG_W-1:0] ldr_seg_data;
  input logic ldr_prior_wr;
  input logic [LBP_SWEEP_W-1:0] ldr_prior_step;
  input logic [PRIOR_W-1:0] ldr_prior_data;
  input logic ldr_obs_wr;
  input logic [LBP_SWEEP_W-1:0] ldr_obs_step;
  input logic [6:0] ldr_obs_pos;
  input logic [63:0] ldr_obs_data;
  input logic host_swap_pending;
  input logic host_job_running;
  input logic leg_ctx_busy;
  input logic cmt_ctx_busy;
  input logic leg_win_done;
  input logic sch_issue_free;
  input logic sch_issue_decide;
  input logic [LBP_ITER_ID_W-1:0] sch_issue_id;
  input logic chk_iter_fail;
  input logic [LBP_ITER_ID_W-1:0] chk_iter_id;
  input logic sch_stall_iter;
  input logic sch_stall_scan;
  input logic [LBP_PLANES-1:0] vpu_hazard_hz;
  input logic osd_hold_hz;
  input logic [LBP_SEG_ADDR_W-1:0] sch_addr_tf;
  input logic leg_sweep_valid_sw0;
  input logic [LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  input logic leg_osd_active;
  input logic osd_sweep_valid_sw0;
  input logic [LBP_SWEEP_W-1:0] osd_sweep_step_sw0;
  input logic cmt_obs_rd;
  input logic [LBP_SWEEP_W-1:0] cmt_obs_step;

  logic ctx_swap_done;
  logic ctx_shadow_valid;
  logic ctx_active_valid;
  logic ctx_geom_match;
  logic [10:0] ctx_r_d;
  logic [7:0] ctx_w;
  logic [7:0] ctx_c;
  logic [8:0] ctx_l_it;
  logic [8:0] ctx_l_cm;
  logic [SEGS_W-1:0] ctx_seg_dec;
  logic [LBP_DESC_W-1:0] ctx_desc_dec;
  logic [PRIOR_W-1:0] ctx_prior_sw1;
  logic [MASKS_W-1:0] ctx_obs_mask;
  logic [63:0] ctx_commit_flags;

  lbp_ctx_store dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ldr_shadow_inval   (ldr_shadow_inval),
      .ldr_shadow_set     (ldr_shadow_set),
      .ldr_geom_wr        (ldr_geom_wr),
      .ldr_geom_r_d       (ldr_geom_bits[10:0]),
      .ldr_geom_w         (ldr_geom_bits[18:11]),
      .ldr_geom_c         (ldr_geom_bits[26:19]),
      .ldr_geom_l_it      (ldr_geom_bits[35:27]),
      .ldr_geom_l_cm      (ldr_geom_bits[44:36]),
      .ldr_desc_wr        (ldr_desc_wr),
      .ldr_desc_addr      (ldr_desc_addr),
      .ldr_desc_data      (ldr_desc_data),
      .ldr_seg_wr         (ldr_seg_wr),
      .ldr_seg_addr       (ldr_seg_addr),
      .ldr_seg_lane       (ldr_seg_lane),
      .ldr_seg_data       (ldr_seg_data),
      .ldr_prior_wr       (ldr_prior_wr),
      .ldr_prior_step     (ldr_prior_step),
      .ldr_prior_data     (ldr_prior_data),
      .ldr_obs_wr         (ldr_obs_wr),
      .ldr_obs_step       (ldr_obs_step),
      .ldr_obs_pos        (ldr_obs_pos),
      .ldr_obs_data       (ldr_obs_data),
      .host_swap_pending  (host_swap_pending),
      .host_job_running   (host_job_running),
      .leg_ctx_busy       (leg_ctx_busy),
      .cmt_ctx_busy       (cmt_ctx_busy),
      .leg_win_done       (leg_win_done),
      .ctx_swap_done      (ctx_swap_done),
      .ctx_shadow_valid   (ctx_shadow_valid),
      .ctx_active_valid   (ctx_active_valid),
      .ctx_geom_match     (ctx_geom_match),
      .ctx_r_d            (ctx_r_d),
      .ctx_w              (ctx_w),
      .ctx_c              (ctx_c),
      .ctx_l_it           (ctx_l_it),
      .ctx_l_cm           (ctx_l_cm),
      .sch_issue_free     (sch_issue_free),
      .sch_issue_decide   (sch_issue_decide),
      .sch_issue_id       (sch_issue_id),
      .chk_iter_fail      (chk_iter_fail),
      .chk_iter_id        (chk_iter_id),
      .sch_stall_iter     (sch_stall_iter),
      .sch_stall_scan     (sch_stall_scan),
      .vpu_hazard_hz      (vpu_hazard_hz),
      .osd_hold_hz        (osd_hold_hz),
      .sch_addr_tf        (sch_addr_tf),
      .ctx_seg_dec        (ctx_seg_dec),
      .ctx_desc_dec       (ctx_desc_dec),
      .leg_sweep_valid_sw0(leg_sweep_valid_sw0),
      .leg_sweep_step_sw0 (leg_sweep_step_sw0),
      .leg_osd_active     (leg_osd_active),
      .osd_sweep_valid_sw0(osd_sweep_valid_sw0),
      .osd_sweep_step_sw0 (osd_sweep_step_sw0),
      .ctx_prior_sw1      (ctx_prior_sw1),
      .cmt_obs_rd         ({LBP_OBS_GROUPS{cmt_obs_rd}}),
      .cmt_obs_step       ({LBP_OBS_GROUPS{cmt_obs_step}}),
      .ctx_obs_mask       (ctx_obs_mask),
      .ctx_commit_flags   (ctx_commit_flags)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Loader: one inval opens a load, the set closes it, and every write
  // falls strictly between them (the loader harness proves this)
  logic loading = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || ldr_shadow_set) loading <= 1'b0;
    else if (ldr_shadow_inval) loading <= 1'b1;
  end

  always @(*) begin
    assume (!(ldr_shadow_inval && ldr_shadow_set));
    if (ldr_geom_wr || ldr_desc_wr || ldr_seg_wr || ldr_prior_wr || ldr_obs_wr) begin
      assume (loading && !ldr_shadow_inval && !ldr_shadow_set);
    end
    if (ldr_shadow_set) assume (loading);
    assume (ldr_obs_pos <= 7'd64);
  end

  // Swap request and reader state one cycle back
  logic past_swap_req = 1'b0;
  logic past_leg_busy;
  logic past_cmt_busy;
  logic past_active;

  always @(posedge clk) begin
    past_swap_req <= rst_n && dut.host_swap_req;
    past_leg_busy <= leg_ctx_busy;
    past_cmt_busy <= cmt_ctx_busy || leg_win_done;
    past_active   <= dut.ctx_active_q;
  end

  // Readers raise their busy signal in every cycle with a read request, and
  // the commit unit in the cycle before each observable read
  always @(*) begin
    if (dut.sch_ctx_rd_tf || dut.sweep_valid_sw0) assume (leg_ctx_busy);
    if (cmt_obs_rd) assume (past_cmt_busy);
  end

  // Invariants that close the induction
  always @(posedge clk) begin
    if (rst_n) begin
      p_load_shadow_invalid : assert (!loading || !dut.ctx_valid_q[!dut.ctx_active_q]);
      p_prior_select : assert (dut.prior_active_q == dut.ctx_active_q);
      p_out_select : assert (!started || dut.ctx_out_sel_q == past_active);
    end
  end

  for (genvar lane = 0; lane < LBP_LANES; lane++) begin : g_select
    always @(posedge clk) begin
      if (rst_n) begin
        p_lane_select : assert (dut.g_ctx[0].g_lane[lane].lane_shadow_q == dut.ctx_active_q &&
                                dut.g_ctx[1].g_lane[lane].lane_shadow_q != dut.ctx_active_q);
        p_seg_pending : assert (!dut.seg_wr_lane_q[lane] || loading);
      end
    end
  end

  for (genvar group = 0; group < OBS_GROUPS; group++) begin : g_obs_pending
    always @(posedge clk) begin
      if (rst_n) p_obs_pending : assert (!dut.g_obs[group].wr_q || loading);
      if (rst_n && dut.g_obs[group].wr_q) begin
        p_obs_addr_shadow : assert (dut.g_obs[group].wr_addr_q[LBP_SWEEP_W] != dut.ctx_active_q);
      end
    end
  end

  // Properties: swap
  always @(posedge clk) begin
    if (rst_n && started) begin
      if (dut.ctx_active_q != past_active) begin
        p_swap_idle : assert (past_swap_req && !past_leg_busy && !past_cmt_busy);
      end
      p_swap_done : assert (ctx_swap_done == (dut.ctx_active_q != past_active));
    end
  end

  // Properties: context of every RAM access
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_ctx
    for (genvar lane = 0; lane < LBP_LANES; lane++) begin : g_lane
      always @(posedge clk) begin
        if (rst_n) begin
          if (dut.g_ctx[ctx].g_lane[lane].u_seg_ram.we) begin
            p_seg_write_shadow : assert (dut.ctx_active_q != ctx);
          end
          if (dut.g_ctx[ctx].g_lane[lane].u_seg_ram.en && !dut.g_ctx[ctx].g_lane[lane].u_seg_ram.we) begin
            p_seg_read_active : assert (dut.ctx_active_q == ctx);
          end
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (dut.g_ctx[ctx].u_desc_ram.we) p_desc_write_shadow : assert (dut.ctx_active_q != ctx);
        if (dut.g_ctx[ctx].u_desc_ram.en && !dut.g_ctx[ctx].u_desc_ram.we) begin
          p_desc_read_active : assert (dut.ctx_active_q == ctx);
        end
        if (dut.ctx_active_q == ctx) begin
          p_geom_active_kept : assert (!ldr_geom_wr || dut.g_ctx[ctx].is_shadow == 1'b0);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_prior_ram.wr_en) begin
        p_prior_write_shadow : assert (dut.u_prior_ram.wr_addr[LBP_SWEEP_W] != dut.ctx_active_q);
      end
      if (dut.u_prior_ram.rd_en) begin
        p_prior_read_active : assert (dut.u_prior_ram.rd_addr[LBP_SWEEP_W] == dut.ctx_active_q);
      end
    end
  end

  for (genvar group = 0; group < OBS_GROUPS; group++) begin : g_obs
    always @(posedge clk) begin
      if (rst_n) begin
        if (dut.g_obs[group].u_obs_ram.wr_en) begin
          p_obs_write_shadow : assert (dut.g_obs[group].u_obs_ram.wr_addr[LBP_SWEEP_W] != dut.ctx_active_q);
        end
        if (dut.g_obs[group].u_obs_ram.rd_en) begin
          p_obs_read_active : assert (dut.g_obs[group].u_obs_ram.rd_addr[LBP_SWEEP_W] == dut.ctx_active_q);
        end
      end
    end
  end

endmodule
