// ============================================================================
// lbp_top.v : Lynton-BPD decoder top level
// ============================================================================

module lbp_top (
    input wire clk,
    input wire rst_n,

    input  wire        s_syn_tvalid,
    output wire        s_syn_tready,
    input  wire [63:0] s_syn_tdata,
    input  wire        s_syn_tuser,
    input  wire        s_syn_tlast,

    output wire        m_res_tvalid,
    input  wire        m_res_tready,
    output wire [63:0] m_res_tdata,
    output wire        m_res_tlast,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire [ 3:0] m_axi_arid,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,
    input  wire [ 3:0] m_axi_rid,

    output wire irq
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam integer MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam integer PBANKS = LBP_PLANES * LBP_BANKS;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  wire core_rst_n;

  lbp_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  // --------------------------------------------------------------------------
  // Host settings and job control
  // --------------------------------------------------------------------------
  wire                                      host_job_start;
  wire [                              15:0] host_job_id;
  wire [                              15:0] host_job_windows;
  wire [                              31:0] host_job_seed;
  wire                                      host_job_dump;
  wire [                  LBP_NORM_A_W-1:0] host_cfg_norm_a;
  wire [                  LBP_NORM_B_W-1:0] host_cfg_norm_b;
  wire                                      host_cfg_flooding;
  wire [                     LBP_LEG_W-1:0] host_cfg_legs;
  wire [                     LBP_LEG_W-1:0] host_cfg_sol_target;
  wire [                   LBP_GAMMA_W-1:0] host_cfg_gamma_min;
  wire [                   LBP_GAMMA_W-1:0] host_cfg_gamma_max;
  wire [                  16*LBP_CAP_W-1:0] host_cfg_caps;
  wire                                      host_load_start;
  wire [                              31:0] host_load_addr;
  wire [                              19:0] host_load_words;
  wire                                      host_swap_pending;
  wire                                      host_job_running;

  // --------------------------------------------------------------------------
  // Loader and context store
  // --------------------------------------------------------------------------
  wire                                      ldr_busy;
  wire                                      ldr_done;
  wire                                      ldr_error;
  wire [                   LBP_LDERR_W-1:0] ldr_error_kind;
  wire                                      ldr_shadow_inval;
  wire                                      ldr_shadow_set;
  wire                                      ldr_geom_wr;
  wire [                              10:0] ldr_geom_r_d;
  wire [                               7:0] ldr_geom_w;
  wire [                               7:0] ldr_geom_c;
  wire [                               8:0] ldr_geom_l_it;
  wire [                               8:0] ldr_geom_l_cm;
  wire                                      ldr_desc_wr;
  wire [                LBP_SEG_ADDR_W-1:0] ldr_desc_addr;
  wire [                    LBP_DESC_W-1:0] ldr_desc_data;
  wire                                      ldr_seg_wr;
  wire [                LBP_SEG_ADDR_W-1:0] ldr_seg_addr;
  wire [                    LBP_LANE_W-1:0] ldr_seg_lane;
  wire [                     LBP_SEG_W-1:0] ldr_seg_data;
  wire                                      ldr_prior_wr;
  wire [                   LBP_SWEEP_W-1:0] ldr_prior_step;
  wire [                             511:0] ldr_prior_data;
  wire                                      ldr_obs_wr;
  wire [                   LBP_SWEEP_W-1:0] ldr_obs_step;
  wire [                               6:0] ldr_obs_pos;
  wire [                              63:0] ldr_obs_data;

  wire                                      ctx_shadow_valid;
  wire                                      ctx_active_valid;
  wire                                      ctx_geom_match;
  wire                                      ctx_swap_done;
  wire [                              10:0] ctx_r_d;
  wire [                               7:0] ctx_w;
  wire [                               7:0] ctx_c;
  wire [                               8:0] ctx_l_it;
  wire [                               8:0] ctx_l_cm;
  wire [                        SEGS_W-1:0] ctx_seg_dec;
  wire [                    LBP_DESC_W-1:0] ctx_desc_dec;
  wire [                             511:0] ctx_prior_sw1;
  wire [                    64*LBP_OBS-1:0] ctx_obs_mask;
  wire [                              63:0] ctx_commit_flags;

  // --------------------------------------------------------------------------
  // Ingest
  // --------------------------------------------------------------------------
  wire                                      ing_win_ready;
  wire [                              15:0] ing_win_index;
  wire                                      ing_win_last;
  wire                                      ing_win_error;
  wire [                    LBP_CHECKS-1:0] ing_syndrome;
  wire                                      ing_win_complete;
  wire [                              31:0] ing_win_age;
  wire                                      ing_in_stall;
  wire [                               6:0] ing_backlog;

  // --------------------------------------------------------------------------
  // Scheduler pipeline control
  // --------------------------------------------------------------------------
  wire                                      sch_issue_free;
  wire                                      sch_issue_decide;
  wire [                 LBP_ITER_ID_W-1:0] sch_issue_id;
  wire [                LBP_SEG_ADDR_W-1:0] sch_addr_tf;
  wire                                      sch_stall_iter;
  wire                                      sch_stall_scan;
  wire                                      sch_pass_start;
  wire                                      sch_valid_dec;
  wire [                LBP_CTL_MODE_W-1:0] sch_mode_dec;
  wire                                      sch_valid_pc;
  wire [                     LBP_CTL_W-1:0] sch_ctl_pc;
  wire                                      sch_valid_hz;
  wire [                     LBP_CTL_W-1:0] sch_ctl_hz;
  wire [                LBP_SEG_ADDR_W-1:0] sch_addr_pc;
  wire                                      sch_valid_rx;
  wire [                     LBP_CTL_W-1:0] sch_ctl_rx;
  wire                                      sch_valid_cn1;
  wire [                     LBP_CTL_W-1:0] sch_ctl_cn1;
  wire                                      sch_valid_cn2;
  wire [                     LBP_CTL_W-1:0] sch_ctl_cn2;
  wire                                      sch_valid_fn;
  wire                                      sch_valid_out_early;
  wire                                      sch_valid_out;
  wire [                     LBP_CTL_W-1:0] sch_ctl_out;
  wire                                      sch_valid_wb;
  wire [                     LBP_CTL_W-1:0] sch_ctl_wb;
  wire [                LBP_SEG_ADDR_W-1:0] sch_addr_wx;
  wire                                      sch_busy;
  wire                                      sch_pass_done;
  wire                                      sch_pass_abort;
  wire [                LBP_ERR_CODE_W-1:0] sch_abort_code;
  wire [                     LBP_CAP_W-1:0] sch_run_iters;
  wire                                      sch_run_converged;
  wire                                      sch_hold_cycle;

  // --------------------------------------------------------------------------
  // Edge memory, posterior unit and check-node array
  // --------------------------------------------------------------------------
  wire                                      emem_conflict;
  wire [                        PBANKS-1:0] emem_bank_rd_en_pc;
  wire [            PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_pc;
  wire [                        PBANKS-1:0] emem_bank_rd_en_hz;
  wire [            PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  wire [                LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  wire [     LBP_LANE_SLOTS*LBP_BANK_W-1:0] emem_slot_bank_hz;
  wire [                        MSGS_W-1:0] emem_r_rx;
  wire [                        PBANKS-1:0] emem_bank_wr_en_wx;
  wire [             PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  wire [            PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;

  wire [                        MSGS_W-1:0] vpu_q8_cn1;
  wire [                LBP_LANE_SLOTS-1:0] vpu_bit_rx;
  wire [                    LBP_PLANES-1:0] vpu_hazard_hz;
  wire [                              63:0] vpu_cand_sw1;
  wire [                              63:0] vpu_best_rd_data;

  wire [                        MSGS_W-1:0] cnp_r_out;

  // --------------------------------------------------------------------------
  // Syndrome checker, leg controller, selector and commit
  // --------------------------------------------------------------------------
  wire [                     LBP_LANES-1:0] chk_syn_bit_rx;
  wire [                   LBP_UNSAT_W-1:0] chk_unsat;
  wire [                    LBP_CHECKS-1:0] chk_fold;
  wire                                      chk_iter_fail;
  wire [                 LBP_ITER_ID_W-1:0] chk_iter_id;

  wire                                      leg_take_ready;
  wire                                      leg_take_error;
  wire                                      leg_ctx_busy;
  wire                                      leg_pass_req;
  wire [                LBP_CTL_MODE_W-1:0] leg_pass_mode;
  wire                                      leg_pass_first_iter;
  wire [                     LBP_CAP_W-1:0] leg_pass_cap;
  wire                                      leg_capture_arm;
  wire                                      leg_sweep_valid_sw0;
  wire [                LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  wire [                   LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  wire                                      leg_sweep_mix_sw0;
  wire                                      leg_sweep_last_sw0;
  wire [                64*LBP_GAMMA_W-1:0] leg_gamma_sw1;
  wire                                      leg_win_start;
  wire                                      leg_sel_req;
  wire [                   LBP_UNSAT_W-1:0] leg_sel_unsat;
  wire                                      leg_win_done;
  wire [                              15:0] leg_win_index;
  wire                                      leg_win_last;
  wire                                      leg_win_error;
  wire [                LBP_ERR_CODE_W-1:0] leg_win_err_code;
  wire [                     LBP_LEG_W-1:0] leg_win_legs;
  wire [                LBP_ITER_CNT_W-1:0] leg_win_iters;

  wire                                      sel_done;
  wire                                      sel_flip;
  wire [                     LBP_LEG_W-1:0] sel_found;
  wire [                   LBP_UNSAT_W-1:0] sel_best_unsat;
  wire [                  LBP_WEIGHT_W-1:0] sel_best_weight;

  wire                                      cmt_pass_req;
  wire                                      cmt_ctx_busy;
  wire [                LBP_OBS_GROUPS-1:0] cmt_obs_rd;
  wire [    LBP_OBS_GROUPS*LBP_SWEEP_W-1:0] cmt_obs_step;
  wire                                      cmt_best_rd;
  wire                                      cmt_best_rd_dump;
  wire [                               5:0] cmt_best_rd_index;
  wire                                      cmt_win_release;
  wire                                      cmt_fold_apply;
  wire                                      cmt_dump_busy;
  wire                                      cmt_win_done;
  wire                                      cmt_win_converged;
  wire                                      cmt_win_failed;
  wire [                     LBP_LEG_W-1:0] cmt_win_legs;
  wire [                LBP_ITER_CNT_W-1:0] cmt_win_iters;
  wire                                      cmt_job_done;
  wire                                      cmt_job_error;
  wire [                LBP_ERR_CODE_W-1:0] cmt_job_err_code;

  // --------------------------------------------------------------------------
  // Post-processor
  // --------------------------------------------------------------------------
  wire                                      host_cfg_osd_enable;
  wire                                      host_cfg_osd_radius2;
  wire [               LBP_OSD_ORDER_W-1:0] host_cfg_osd_order;
  wire [           LBP_DEC_OSD_UNSAT_W-1:0] host_cfg_osd_max_unsat;
  wire                                      leg_osd_start;
  wire                                      leg_osd_active;
  wire [                LBP_OSD_CODE_W-1:0] leg_win_osd;
  wire [                LBP_OSD_CODE_W-1:0] cmt_win_osd;
  wire                                      osd_done;
  wire                                      osd_abort;
  wire [                LBP_OSD_CODE_W-1:0] osd_code;
  wire                                      osd_pass_req;
  wire [                LBP_CTL_MODE_W-1:0] osd_pass_mode;
  wire                                      osd_sweep_valid_sw0;
  wire [                LBP_SWEEP_OP_W-1:0] osd_sweep_op_sw0;
  wire [                   LBP_SWEEP_W-1:0] osd_sweep_step_sw0;
  wire                                      osd_sweep_last_sw0;
  wire                                      osd_sel_req;
  wire [                   LBP_UNSAT_W-1:0] osd_sel_unsat;
  wire                                      osd_hold_hz;
  wire                                      osd_index_wr;
  wire [                     LBP_VAR_W-1:0] osd_index_wr_id;
  wire [                 LBP_OSD_COL_W-1:0] osd_index_wr_col;
  wire [                  LBP_OSD_COLS-1:0] osd_apply_d;
  wire [                     LBP_LANES-1:0] chk_row_flag;
  wire [                     LBP_LANES-1:0] cnp_mark_out;
  wire [  LBP_SWEEP_VARS*LBP_OSD_KEY_W-1:0] vpu_key_sw1;
  wire [                LBP_SWEEP_VARS-1:0] vpu_apply_sw3;
  wire [LBP_LANE_SLOTS*LBP_OSD_FIELD_W-1:0] vpu_scan_cn1;

  // ==========================================================================
  // Host interface
  // ==========================================================================
  lbp_host u_host (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .irq                   (irq),
      .host_job_start        (host_job_start),
      .host_job_id           (host_job_id),
      .host_job_windows      (host_job_windows),
      .host_job_seed         (host_job_seed),
      .host_job_dump         (host_job_dump),
      .host_cfg_norm_a       (host_cfg_norm_a),
      .host_cfg_norm_b       (host_cfg_norm_b),
      .host_cfg_flooding     (host_cfg_flooding),
      .host_cfg_legs         (host_cfg_legs),
      .host_cfg_sol_target   (host_cfg_sol_target),
      .host_cfg_gamma_min    (host_cfg_gamma_min),
      .host_cfg_gamma_max    (host_cfg_gamma_max),
      .host_cfg_caps         (host_cfg_caps),
      .host_cfg_osd_enable   (host_cfg_osd_enable),
      .host_cfg_osd_radius2  (host_cfg_osd_radius2),
      .host_cfg_osd_order    (host_cfg_osd_order),
      .host_cfg_osd_max_unsat(host_cfg_osd_max_unsat),
      .host_load_start       (host_load_start),
      .host_load_addr        (host_load_addr),
      .host_load_words       (host_load_words),
      .host_swap_pending     (host_swap_pending),
      .host_job_running      (host_job_running),
      .ldr_busy              (ldr_busy),
      .ldr_done              (ldr_done),
      .ldr_error             (ldr_error),
      .ldr_error_kind        (ldr_error_kind),
      .ctx_shadow_valid      (ctx_shadow_valid),
      .ctx_active_valid      (ctx_active_valid),
      .ctx_swap_done         (ctx_swap_done),
      .ing_win_complete      (ing_win_complete),
      .ing_win_age           (ing_win_age),
      .ing_in_stall          (ing_in_stall),
      .ing_backlog           (ing_backlog),
      .sch_hold_cycle        (sch_hold_cycle),
      .cmt_win_done          (cmt_win_done),
      .cmt_win_converged     (cmt_win_converged),
      .cmt_win_failed        (cmt_win_failed),
      .cmt_win_legs          (cmt_win_legs),
      .cmt_win_iters         (cmt_win_iters),
      .cmt_win_osd           (cmt_win_osd),
      .cmt_job_done          (cmt_job_done),
      .cmt_job_error         (cmt_job_error),
      .cmt_job_err_code      (cmt_job_err_code),
      .m_res_tvalid          (m_res_tvalid),
      .m_res_tready          (m_res_tready)
  );

  // ==========================================================================
  // Code table loader and context store
  // ==========================================================================
  lbp_loader u_loader (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rid       (m_axi_rid),
      .host_load_start (host_load_start),
      .host_load_addr  (host_load_addr),
      .host_load_words (host_load_words),
      .ldr_busy        (ldr_busy),
      .ldr_done        (ldr_done),
      .ldr_error       (ldr_error),
      .ldr_error_kind  (ldr_error_kind),
      .ldr_shadow_inval(ldr_shadow_inval),
      .ldr_shadow_set  (ldr_shadow_set),
      .ldr_geom_wr     (ldr_geom_wr),
      .ldr_geom_r_d    (ldr_geom_r_d),
      .ldr_geom_w      (ldr_geom_w),
      .ldr_geom_c      (ldr_geom_c),
      .ldr_geom_l_it   (ldr_geom_l_it),
      .ldr_geom_l_cm   (ldr_geom_l_cm),
      .ldr_desc_wr     (ldr_desc_wr),
      .ldr_desc_addr   (ldr_desc_addr),
      .ldr_desc_data   (ldr_desc_data),
      .ldr_seg_wr      (ldr_seg_wr),
      .ldr_seg_addr    (ldr_seg_addr),
      .ldr_seg_lane    (ldr_seg_lane),
      .ldr_seg_data    (ldr_seg_data),
      .ldr_prior_wr    (ldr_prior_wr),
      .ldr_prior_step  (ldr_prior_step),
      .ldr_prior_data  (ldr_prior_data),
      .ldr_obs_wr      (ldr_obs_wr),
      .ldr_obs_step    (ldr_obs_step),
      .ldr_obs_pos     (ldr_obs_pos),
      .ldr_obs_data    (ldr_obs_data)
  );

  lbp_ctx_store u_ctx_store (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ldr_shadow_inval   (ldr_shadow_inval),
      .ldr_shadow_set     (ldr_shadow_set),
      .ldr_geom_wr        (ldr_geom_wr),
      .ldr_geom_r_d       (ldr_geom_r_d),
      .ldr_geom_w         (ldr_geom_w),
      .ldr_geom_c         (ldr_geom_c),
      .ldr_geom_l_it      (ldr_geom_l_it),
      .ldr_geom_l_cm      (ldr_geom_l_cm),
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
      .leg_win_done       (leg_win_done),
      .cmt_ctx_busy       (cmt_ctx_busy),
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
      .leg_osd_active     (leg_osd_active),
      .leg_sweep_valid_sw0(leg_sweep_valid_sw0),
      .leg_sweep_step_sw0 (leg_sweep_step_sw0),
      .osd_sweep_valid_sw0(osd_sweep_valid_sw0),
      .osd_sweep_step_sw0 (osd_sweep_step_sw0),
      .ctx_prior_sw1      (ctx_prior_sw1),
      .cmt_obs_rd         (cmt_obs_rd),
      .cmt_obs_step       (cmt_obs_step),
      .ctx_obs_mask       (ctx_obs_mask),
      .ctx_commit_flags   (ctx_commit_flags)
  );

  // ==========================================================================
  // Syndrome ingest and window builder
  // ==========================================================================
  lbp_ingest u_ingest (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .s_syn_tvalid     (s_syn_tvalid),
      .s_syn_tready     (s_syn_tready),
      .s_syn_tdata      (s_syn_tdata),
      .s_syn_tuser      (s_syn_tuser),
      .s_syn_tlast      (s_syn_tlast),
      .host_job_start   (host_job_start),
      .host_job_windows (host_job_windows),
      .ctx_r_d          (ctx_r_d),
      .ctx_w            (ctx_w),
      .ctx_c            (ctx_c),
      .leg_take_ready   (leg_take_ready),
      .leg_take_error   (leg_take_error),
      .host_swap_pending(host_swap_pending),
      .host_job_running (host_job_running),
      .ctx_geom_match   (ctx_geom_match),
      .cmt_win_release  (cmt_win_release),
      .cmt_fold_apply   (cmt_fold_apply),
      .chk_fold         (chk_fold),
      .cmt_job_done     (cmt_job_done),
      .cmt_job_error    (cmt_job_error),
      .ing_win_ready    (ing_win_ready),
      .ing_win_index    (ing_win_index),
      .ing_win_last     (ing_win_last),
      .ing_win_error    (ing_win_error),
      .ing_syndrome     (ing_syndrome),
      .ing_win_complete (ing_win_complete),
      .ing_win_age      (ing_win_age),
      .ing_in_stall     (ing_in_stall),
      .ing_backlog      (ing_backlog)
  );

  // ==========================================================================
  // Layer scheduler
  // ==========================================================================
  lbp_sched u_sched (
      .clk                (clk),
      .rst_n              (core_rst_n),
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
      .sch_ctl_fn         (),
      .sch_valid_out_early(sch_valid_out_early),
      .sch_valid_out      (sch_valid_out),
      .sch_ctl_out        (sch_ctl_out),
      .sch_valid_wx       (),
      .sch_ctl_wx         (),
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

  // ==========================================================================
  // Edge memory system
  // ==========================================================================
  lbp_edge_mem u_edge_mem (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .sch_stall_iter       (sch_stall_iter),
      .sch_stall_scan       (sch_stall_scan),
      .vpu_hazard_hz        (vpu_hazard_hz),
      .osd_hold_hz          (osd_hold_hz),
      .sch_valid_dec        (sch_valid_dec),
      .sch_mode_dec         (sch_mode_dec),
      .sch_valid_pc         (sch_valid_pc),
      .sch_addr_pc          (sch_addr_pc),
      .sch_valid_hz         (sch_valid_hz),
      .sch_ctl_hz           (sch_ctl_hz),
      .sch_valid_out_early  (sch_valid_out_early),
      .sch_valid_out        (sch_valid_out),
      .sch_addr_wx          (sch_addr_wx),
      .sch_valid_wb         (sch_valid_wb),
      .ctx_seg_dec          (ctx_seg_dec),
      .cnp_r_out            (cnp_r_out),
      .emem_conflict        (emem_conflict),
      .emem_bank_rd_en_pc   (emem_bank_rd_en_pc),
      .emem_bank_rd_entry_pc(emem_bank_rd_entry_pc),
      .emem_bank_rd_en_hz   (emem_bank_rd_en_hz),
      .emem_bank_rd_entry_hz(emem_bank_rd_entry_hz),
      .emem_slot_valid_rx   (emem_slot_valid_rx),
      .emem_slot_bank_hz    (emem_slot_bank_hz),
      .emem_r_rx            (emem_r_rx),
      .emem_bank_wr_en_wx   (emem_bank_wr_en_wx),
      .emem_bank_wr_lane_wx (emem_bank_wr_lane_wx),
      .emem_bank_wr_entry_wx(emem_bank_wr_entry_wx)
  );

  // ==========================================================================
  // Variable and posterior unit
  // ==========================================================================
  lbp_vpu u_vpu (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .host_cfg_flooding    (host_cfg_flooding),
      .sch_stall_iter       (sch_stall_iter),
      .sch_stall_scan       (sch_stall_scan),
      .osd_hold_hz          (osd_hold_hz),
      .sch_valid_pc         (sch_valid_pc),
      .sch_ctl_pc           (sch_ctl_pc),
      .sch_valid_hz         (sch_valid_hz),
      .sch_ctl_hz           (sch_ctl_hz),
      .sch_valid_rx         (sch_valid_rx),
      .sch_ctl_rx           (sch_ctl_rx),
      .sch_valid_out_early  (sch_valid_out_early),
      .sch_ctl_wb           (sch_ctl_wb),
      .emem_bank_rd_en_pc   (emem_bank_rd_en_pc),
      .emem_bank_rd_entry_pc(emem_bank_rd_entry_pc),
      .emem_bank_rd_en_hz   (emem_bank_rd_en_hz),
      .emem_bank_rd_entry_hz(emem_bank_rd_entry_hz),
      .emem_slot_valid_rx   (emem_slot_valid_rx),
      .emem_slot_bank_hz    (emem_slot_bank_hz),
      .emem_r_rx            (emem_r_rx),
      .emem_bank_wr_en_wx   (emem_bank_wr_en_wx),
      .emem_bank_wr_lane_wx (emem_bank_wr_lane_wx),
      .emem_bank_wr_entry_wx(emem_bank_wr_entry_wx),
      .cnp_r_out            (cnp_r_out),
      .cnp_mark_out         (cnp_mark_out),
      .vpu_q8_cn1           (vpu_q8_cn1),
      .vpu_bit_rx           (vpu_bit_rx),
      .vpu_hazard_hz        (vpu_hazard_hz),
      .leg_sweep_valid_sw0  (leg_sweep_valid_sw0),
      .leg_sweep_op_sw0     (leg_sweep_op_sw0),
      .leg_sweep_step_sw0   (leg_sweep_step_sw0),
      .leg_sweep_mix_sw0    (leg_sweep_mix_sw0),
      .leg_osd_active       (leg_osd_active),
      .osd_sweep_valid_sw0  (osd_sweep_valid_sw0),
      .osd_sweep_op_sw0     (osd_sweep_op_sw0),
      .osd_sweep_step_sw0   (osd_sweep_step_sw0),
      .ctx_prior_sw1        (ctx_prior_sw1),
      .leg_gamma_sw1        (leg_gamma_sw1),
      .leg_capture_arm      (leg_capture_arm),
      .vpu_cand_sw1         (vpu_cand_sw1),
      .vpu_key_sw1          (vpu_key_sw1),
      .osd_apply_d          (osd_apply_d),
      .vpu_apply_sw3        (vpu_apply_sw3),
      .sel_flip             (sel_flip),
      .cmt_best_rd          (cmt_best_rd),
      .cmt_best_rd_dump     (cmt_best_rd_dump),
      .cmt_best_rd_index    (cmt_best_rd_index),
      .vpu_best_rd_data     (vpu_best_rd_data),
      .osd_index_wr         (osd_index_wr),
      .osd_index_wr_id      (osd_index_wr_id),
      .osd_index_wr_col     (osd_index_wr_col)
  );

  // ==========================================================================
  // Check-node array
  // ==========================================================================
  lbp_cnp_array u_cnp_array (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .host_cfg_norm_a    (host_cfg_norm_a),
      .host_cfg_norm_b    (host_cfg_norm_b),
      .sch_valid_rx       (sch_valid_rx),
      .sch_valid_cn1      (sch_valid_cn1),
      .sch_ctl_cn1        (sch_ctl_cn1),
      .sch_valid_cn2      (sch_valid_cn2),
      .sch_ctl_cn2        (sch_ctl_cn2),
      .sch_valid_fn       (sch_valid_fn),
      .sch_valid_out_early(sch_valid_out_early),
      .sch_valid_out      (sch_valid_out),
      .sch_ctl_out        (sch_ctl_out),
      .emem_slot_valid_rx (emem_slot_valid_rx),
      .chk_syn_bit_rx     (chk_syn_bit_rx),
      .vpu_q8_cn1         (vpu_q8_cn1),
      .chk_row_flag       (chk_row_flag),
      .cnp_r_out          (cnp_r_out),
      .cnp_mark_out       (cnp_mark_out)
  );

  // ==========================================================================
  // Syndrome checker
  // ==========================================================================
  lbp_synd_check u_synd_check (
      .clk               (clk),
      .rst_n             (core_rst_n),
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

  // ==========================================================================
  // Leg controller
  // ==========================================================================
  lbp_leg_ctrl u_leg_ctrl (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .host_job_start     (host_job_start),
      .host_job_seed      (host_job_seed),
      .host_cfg_flooding  (host_cfg_flooding),
      .host_cfg_legs      (host_cfg_legs),
      .host_cfg_sol_target(host_cfg_sol_target),
      .host_cfg_gamma_min (host_cfg_gamma_min),
      .host_cfg_gamma_max (host_cfg_gamma_max),
      .host_cfg_caps      (host_cfg_caps),
      .host_cfg_osd_enable(host_cfg_osd_enable),
      .host_swap_pending  (host_swap_pending),
      .host_job_running   (host_job_running),
      .ctx_geom_match     (ctx_geom_match),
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

  // ==========================================================================
  // Solution selector
  // ==========================================================================
  lbp_sol_select u_sol_select (
      .clk                (clk),
      .rst_n              (core_rst_n),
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
  // Commit and observable unit
  // ==========================================================================
  lbp_commit u_commit (
      .clk              (clk),
      .rst_n            (core_rst_n),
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
      .cmt_obs_rd       (cmt_obs_rd),
      .cmt_obs_step     (cmt_obs_step),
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

  // A SCAN pass loads {LOCAL, INDEX} into the low bits of each CN1 message
  genvar scan_slot;
  generate
    for (scan_slot = 0; scan_slot < LBP_LANE_SLOTS; scan_slot = scan_slot + 1) begin : g_scan_cn1
      assign vpu_scan_cn1[scan_slot*LBP_OSD_FIELD_W+:LBP_OSD_FIELD_W] =
          vpu_q8_cn1[scan_slot*LBP_MSG_W+:LBP_OSD_FIELD_W];
    end
  endgenerate

  lbp_osd u_osd (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .host_cfg_osd_enable   (host_cfg_osd_enable),
      .host_cfg_osd_radius2  (host_cfg_osd_radius2),
      .host_cfg_osd_order    (host_cfg_osd_order),
      .host_cfg_osd_max_unsat(host_cfg_osd_max_unsat),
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
      .chk_row_flag          (chk_row_flag),
      .sch_stall_iter        (sch_stall_iter),
      .sch_stall_scan        (sch_stall_scan),
      .vpu_hazard_hz         (vpu_hazard_hz),
      .sch_valid_pc          (sch_valid_pc),
      .sch_ctl_pc            (sch_ctl_pc),
      .sch_valid_hz          (sch_valid_hz),
      .sch_ctl_hz            (sch_ctl_hz),
      .sch_valid_rx          (sch_valid_rx),
      .sch_ctl_rx            (sch_ctl_rx),
      .vpu_scan_cn1          (vpu_scan_cn1),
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
endmodule
