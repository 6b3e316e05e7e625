// ============================================================================
// lbp_vpu.v : variable and posterior unit
// ============================================================================

module lbp_vpu (
    clk,
    rst_n,
    host_cfg_flooding,
    sch_stall_iter,
    sch_stall_scan,
    osd_hold_hz,
    sch_valid_pc,
    sch_ctl_pc,
    sch_valid_hz,
    sch_ctl_hz,
    sch_valid_rx,
    sch_ctl_rx,
    sch_valid_out_early,
    sch_ctl_wb,
    emem_bank_rd_en_pc,
    emem_bank_rd_entry_pc,
    emem_bank_rd_en_hz,
    emem_bank_rd_entry_hz,
    emem_slot_bank_hz,
    emem_slot_valid_rx,
    emem_r_rx,
    emem_bank_wr_en_wx,
    emem_bank_wr_lane_wx,
    emem_bank_wr_entry_wx,
    cnp_r_out,
    cnp_mark_out,
    vpu_q8_cn1,
    vpu_bit_rx,
    vpu_hazard_hz,
    leg_sweep_valid_sw0,
    leg_sweep_op_sw0,
    leg_sweep_step_sw0,
    leg_sweep_mix_sw0,
    leg_osd_active,
    osd_sweep_valid_sw0,
    osd_sweep_op_sw0,
    osd_sweep_step_sw0,
    leg_capture_arm,
    ctx_prior_sw1,
    leg_gamma_sw1,
    vpu_cand_sw1,
    vpu_key_sw1,
    osd_apply_d,
    vpu_apply_sw3,
    sel_flip,
    cmt_best_rd,
    cmt_best_rd_dump,
    cmt_best_rd_index,
    vpu_best_rd_data,
    osd_index_wr,
    osd_index_wr_id,
    osd_index_wr_col
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PBANKS = LBP_PLANES * LBP_BANKS;
  localparam integer MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam integer POSITIONS = LBP_SWEEP_VARS;
  localparam integer TAG_W = 2;
  localparam integer COUNT_W = 4;
  localparam integer STEP_W = LBP_MSG_W + 1;
  localparam integer PLANE_QUEUE_W = LBP_LANES * LBP_MSG_W;
  localparam integer FIELD_W = LBP_D_INDEX_LSB + LBP_D_INDEX_W;
  localparam integer LOCAL_W = LBP_D_INDEX_W + 1;
  localparam integer BANK_ID_W = LBP_VAR_W - LBP_ENTRY_W;

  localparam [TAG_W-1:0] TAG_CLEAR = 0;
  localparam [TAG_W-1:0] TAG_FIRST = 1;
  localparam [TAG_W-1:0] TAG_LAST = 3;
  localparam [TAG_W-1:0] TAG_ONE = 1;

  localparam signed [LBP_Q_W-1:0] Q_MSG_MAX = LBP_MSG_MAX[LBP_Q_W-1:0];
  localparam signed [LBP_Q_W-1:0] Q_MSG_MIN = -Q_MSG_MAX;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire host_cfg_flooding;
  input wire sch_stall_iter;
  input wire sch_stall_scan;
  input wire osd_hold_hz;
  input wire sch_valid_pc;
  input wire [LBP_CTL_W-1:0] sch_ctl_pc;
  input wire sch_valid_hz;
  input wire [LBP_CTL_W-1:0] sch_ctl_hz;
  input wire sch_valid_rx;
  input wire [LBP_CTL_W-1:0] sch_ctl_rx;
  input wire sch_valid_out_early;
  input wire [LBP_CTL_W-1:0] sch_ctl_wb;
  input wire [PBANKS-1:0] emem_bank_rd_en_pc;
  input wire [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_pc;
  input wire [PBANKS-1:0] emem_bank_rd_en_hz;
  input wire [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  input wire [LBP_LANE_SLOTS*LBP_BANK_W-1:0] emem_slot_bank_hz;
  input wire [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  input wire [MSGS_W-1:0] emem_r_rx;
  input wire [PBANKS-1:0] emem_bank_wr_en_wx;
  input wire [PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  input wire [PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;
  input wire [MSGS_W-1:0] cnp_r_out;
  input wire [LBP_LANES-1:0] cnp_mark_out;
  output wire [MSGS_W-1:0] vpu_q8_cn1;
  output wire [LBP_LANE_SLOTS-1:0] vpu_bit_rx;
  output wire [LBP_PLANES-1:0] vpu_hazard_hz;
  input wire leg_sweep_valid_sw0;
  input wire [LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  input wire [LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  input wire leg_sweep_mix_sw0;
  input wire leg_osd_active;
  input wire osd_sweep_valid_sw0;
  input wire [LBP_SWEEP_OP_W-1:0] osd_sweep_op_sw0;
  input wire [LBP_SWEEP_W-1:0] osd_sweep_step_sw0;
  input wire leg_capture_arm;
  input wire [POSITIONS*LBP_MSG_W-1:0] ctx_prior_sw1;
  input wire [POSITIONS*LBP_GAMMA_W-1:0] leg_gamma_sw1;
  output wire [POSITIONS-1:0] vpu_cand_sw1;
  output wire [POSITIONS*LBP_OSD_KEY_W-1:0] vpu_key_sw1;
  input wire [LBP_OSD_COLS-1:0] osd_apply_d;
  output wire [POSITIONS-1:0] vpu_apply_sw3;
  input wire sel_flip;
  input wire cmt_best_rd;
  input wire cmt_best_rd_dump;
  input wire [5:0] cmt_best_rd_index;
  output wire [POSITIONS-1:0] vpu_best_rd_data;
  input wire osd_index_wr;
  input wire [LBP_VAR_W-1:0] osd_index_wr_id;
  input wire [LBP_OSD_COL_W-1:0] osd_index_wr_col;

  // Only a few control bits matter here, and the small build reads only the
  // low bits of the beat index
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;
  assign unused_inputs = &{1'b0, sch_ctl_pc, sch_ctl_hz, sch_ctl_rx, sch_ctl_wb, cmt_best_rd_index};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Arithmetic helpers
  // --------------------------------------------------------------------------
  function [LBP_MSG_W-1:0] sat_msg;
    input signed [LBP_Q_W-1:0] value;
    begin
      if (value > Q_MSG_MAX) begin
        sat_msg = Q_MSG_MAX[LBP_MSG_W-1:0];
      end else if (value < Q_MSG_MIN) begin
        sat_msg = Q_MSG_MIN[LBP_MSG_W-1:0];
      end else begin
        sat_msg = value[LBP_MSG_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Stage decode
  // ==========================================================================
  wire sch_stall;
  wire hz_go;
  wire hz_iter;
  wire hz_iter_go;
  wire hz_flooding;
  wire hz_layered;
  wire hz_layer_start;
  wire hz_layer_clear;
  wire rx_iter;
  wire rx_mark;
  wire rx_scan;
  wire wb_layered;
  wire wb_mark;
  wire wb_far;

  wire [LBP_CTL_MODE_W-1:0] hz_mode;
  wire [LBP_CTL_MODE_W-1:0] rx_mode;
  wire [LBP_CTL_MODE_W-1:0] wb_mode;

  assign hz_mode        = sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];
  assign rx_mode        = sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];
  assign wb_mode        = sch_ctl_wb[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];

  assign hz_go          = sch_valid_hz & ~sch_stall;
  assign hz_iter        = hz_mode == LBP_MODE_ITER;
  assign hz_iter_go     = hz_go & hz_iter;
  assign hz_flooding    = sch_ctl_hz[LBP_CTL_FLOODING];
  assign hz_layered     = hz_iter & ~hz_flooding;
  assign hz_layer_start = sch_ctl_hz[LBP_CTL_LAYER_START];
  assign hz_layer_clear = hz_iter_go & hz_layered & hz_layer_start;
  assign rx_iter        = rx_mode == LBP_MODE_ITER;
  assign rx_mark        = (rx_mode == LBP_MODE_MARK_NEAR) | (rx_mode == LBP_MODE_MARK_FAR);
  assign rx_scan        = rx_mode == LBP_MODE_SCAN;

  // A MARK write-back sets a mark bit and retires no counted read
  assign wb_mark        = (wb_mode == LBP_MODE_MARK_NEAR) | (wb_mode == LBP_MODE_MARK_FAR);
  assign wb_far         = wb_mode == LBP_MODE_MARK_FAR;
  assign wb_layered     = ~sch_ctl_wb[LBP_CTL_FLOODING] & (wb_mode == LBP_MODE_ITER);

  // ==========================================================================
  // Iteration tag and select bit
  // ==========================================================================
  // The tag runs 1, 2, 3, 1, ... with one step per ITER_START read. The init
  // sweep returns it and every variable tag to 0, so a variable that no row
  // reads never looks current.
  wire             init_sw1;
  reg  [TAG_W-1:0] tag_q;
  reg              best_sel_q;
  wire [TAG_W-1:0] tag_next;
  wire [TAG_W-1:0] tag_now;

  assign tag_next = (tag_q == TAG_LAST) ? TAG_FIRST : tag_q + TAG_ONE;
  assign tag_now  = (hz_iter && sch_ctl_hz[LBP_CTL_ITER_START]) ? tag_next : tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q      <= TAG_CLEAR;
      best_sel_q <= 1'b0;
    end else begin
      if (init_sw1) begin
        tag_q <= TAG_CLEAR;
      end else if (hz_iter_go) begin
        tag_q <= tag_now;
      end
      if (sel_flip) begin
        best_sel_q <= ~best_sel_q;
      end
    end
  end

  // ==========================================================================
  // Sweeps
  // ==========================================================================
  // The post-processor drives the sweep while the leg controller hands it
  // the window
  wire                      sweep_valid_sw0;
  wire [LBP_SWEEP_OP_W-1:0] sweep_op_sw0;
  wire [   LBP_SWEEP_W-1:0] sweep_step_sw0;
  wire                      leg_capture_snap;

  assign sweep_valid_sw0 = leg_sweep_valid_sw0 | (leg_osd_active & osd_sweep_valid_sw0);
  assign sweep_op_sw0 = leg_osd_active ?
      (osd_sweep_valid_sw0 ? osd_sweep_op_sw0 : LBP_SWEEP_NONE) : leg_sweep_op_sw0;
  assign sweep_step_sw0 = leg_osd_active ? osd_sweep_step_sw0 : leg_sweep_step_sw0;

  // A converged layered run captures the snapshots of its last iteration
  assign leg_capture_snap = leg_capture_arm & ~host_cfg_flooding;

  wire [LBP_VARS*LBP_POST_W-1:0] post_all;
  wire [           LBP_VARS-1:0] cand_all;
  wire [           LBP_VARS-1:0] best_all;
  wire [   LBP_VARS*FIELD_W-1:0] field_all;
  wire                           upd_en_sw1;
  wire [        LBP_ENTRY_W-1:0] upd_entry_sw1;
  wire                           cap_en_sw1;
  wire                           cap_snap_sw1;
  wire [             PBANKS-1:0] sw_en_sw3;
  wire [        LBP_ENTRY_W-1:0] sw_entry_sw3;
  wire                           sw_init_sw3;
  wire                           sw_post_we_sw3;
  wire [  PBANKS*LBP_POST_W-1:0] sw_post_sw3;
  wire                           sw_cand_we_sw3;
  wire [             PBANKS-1:0] sw_cand_sw3;

  lbp_vpu_sweep u_sweep (
      .clk                (clk),
      .rst_n              (rst_n),
      .leg_sweep_valid_sw0(sweep_valid_sw0),
      .leg_sweep_op_sw0   (sweep_op_sw0),
      .leg_sweep_step_sw0 (sweep_step_sw0),
      .leg_sweep_mix_sw0  (leg_sweep_mix_sw0),
      .leg_capture_snap   (leg_capture_snap),
      .ctx_prior_sw1      (ctx_prior_sw1),
      .leg_gamma_sw1      (leg_gamma_sw1),
      .post_all           (post_all),
      .cand_all           (cand_all),
      .field_all          (field_all),
      .best_all           (best_all),
      .osd_apply_d        (osd_apply_d),
      .vpu_cand_sw1       (vpu_cand_sw1),
      .vpu_key_sw1        (vpu_key_sw1),
      .vpu_apply_sw3      (vpu_apply_sw3),
      .init_sw1           (init_sw1),
      .upd_en_sw1         (upd_en_sw1),
      .upd_entry_sw1      (upd_entry_sw1),
      .cap_en_sw1         (cap_en_sw1),
      .cap_snap_sw1       (cap_snap_sw1),
      .sw_en_sw3          (sw_en_sw3),
      .sw_entry_sw3       (sw_entry_sw3),
      .sw_init_sw3        (sw_init_sw3),
      .sw_post_we_sw3     (sw_post_we_sw3),
      .sw_post_sw3        (sw_post_sw3),
      .sw_cand_we_sw3     (sw_cand_we_sw3),
      .sw_cand_sw3        (sw_cand_sw3)
  );

  // ==========================================================================
  // Posterior banks
  // ==========================================================================
  wire [            PBANKS-1:0] bank_hz_read;
  wire [            PBANKS-1:0] bank_hz_set_pending;
  wire [ PBANKS*LBP_POST_W-1:0] bank_hz_post;
  wire [            PBANKS-1:0] bank_hz_snap;
  wire [            PBANKS-1:0] bank_hz_cand;
  wire [            PBANKS-1:0] bank_hz_best;
  wire [            PBANKS-1:0] bank_hz_near;
  wire [    PBANKS*LOCAL_W-1:0] bank_hz_index;
  wire [            PBANKS-1:0] bank_pc_en;
  wire [PBANKS*LBP_ENTRY_W-1:0] bank_pc_entry;
  wire                          bank_pc_layer_start;
  wire [            PBANKS-1:0] bank_pc_busy;
  wire [            PBANKS-1:0] bank_wb_en;
  reg  [            PBANKS-1:0] wb_en_q;
  reg  [PBANKS*LBP_ENTRY_W-1:0] wb_entry_q;
  reg  [     PBANKS*STEP_W-1:0] wb_step_q;
  wire [         LBP_CTL_W-1:0] check_ctl;
  wire                          check_layered;

  // The pre-check looks at the group that will sit at HZ next cycle: the
  // PC group normally, the held HZ group during a stall.
  assign check_ctl = sch_stall ? sch_ctl_hz : sch_ctl_pc;
  assign check_layered = (check_ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER) &
      ~check_ctl[LBP_CTL_FLOODING];
  assign bank_pc_en = (sch_stall ? emem_bank_rd_en_hz & {PBANKS{sch_valid_hz}} :
      emem_bank_rd_en_pc & {PBANKS{sch_valid_pc}}) & {PBANKS{check_layered}};
  assign bank_pc_entry = sch_stall ? emem_bank_rd_entry_hz : emem_bank_rd_entry_pc;
  assign bank_pc_layer_start = check_ctl[LBP_CTL_LAYER_START];
  assign bank_wb_en = wb_en_q;

  // ==========================================================================
  // Index write port: W1 register and bank decode, entry write at W2
  // ==========================================================================
  // The request is decoded into one enable a bank at W1 and registered, and
  // every plane takes its own copy of the entry and column, so that no net
  // of the port reaches all the entries.
  reg                      index_wr_w1_q;
  reg  [    LBP_VAR_W-1:0] index_id_w1_q;
  reg  [LBP_D_INDEX_W-1:0] index_col_w1_q;
  reg  [       PBANKS-1:0] index_en_w2_q;
  wire [    BANK_ID_W-1:0] index_bank_w1;

  assign index_bank_w1 = index_id_w1_q[LBP_VAR_W-1:LBP_ENTRY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_wr_w1_q <= 1'b0;
    end else begin
      index_wr_w1_q <= osd_index_wr;
    end
  end

  always @(posedge clk) begin
    if (osd_index_wr) begin
      index_id_w1_q  <= osd_index_wr_id;
      index_col_w1_q <= osd_index_wr_col;
    end
  end

  genvar plane;
  genvar bank;
  genvar lane;
  genvar slot;

  generate
    for (bank = 0; bank < PBANKS; bank = bank + 1) begin : g_bank_read
      localparam [BANK_ID_W-1:0] BANK_ID = bank;

      assign bank_hz_read[bank] = hz_iter_go & emem_bank_rd_en_hz[bank];
      assign bank_hz_set_pending[bank] = bank_hz_read[bank] & hz_layered;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          index_en_w2_q[bank] <= 1'b0;
        end else begin
          index_en_w2_q[bank] <= index_wr_w1_q & (index_bank_w1 == BANK_ID);
        end
      end
    end
  endgenerate

  // One plane of banks is one module, so that synthesis maps it once and
  // buffers the signals that every bank of the plane shares.
  generate
    for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_plane
      localparam integer BANK_LSB = plane * LBP_BANKS;
      localparam integer VAR_LSB = BANK_LSB * LBP_ENTRIES;

      reg [  LBP_ENTRY_W-1:0] index_entry_w2_q;
      reg [LBP_D_INDEX_W-1:0] index_col_w2_q;

      (* keep *)
      always @(posedge clk) begin
        if (index_wr_w1_q) begin
          index_entry_w2_q <= index_id_w1_q[LBP_ENTRY_W-1:0];
          index_col_w2_q   <= index_col_w1_q;
        end
      end

      lbp_vpu_plane #(
          .TAG_W  (TAG_W),
          .COUNT_W(COUNT_W),
          .STEP_W (STEP_W)
      ) u_plane (
          .clk           (clk),
          .rst_n         (rst_n),
          .hz_entry      (emem_bank_rd_entry_hz[BANK_LSB*LBP_ENTRY_W+:LBP_BANKS*LBP_ENTRY_W]),
          .hz_read       (bank_hz_read[BANK_LSB+:LBP_BANKS]),
          .hz_count      (bank_hz_set_pending[BANK_LSB+:LBP_BANKS]),
          .hz_layered    (hz_layered),
          .hz_layer_start(hz_layer_start),
          .hz_layer_clear(hz_layer_clear),
          .hz_tag        (tag_now),
          .hz_post       (bank_hz_post[BANK_LSB*LBP_POST_W+:LBP_BANKS*LBP_POST_W]),
          .hz_snap       (bank_hz_snap[BANK_LSB+:LBP_BANKS]),
          .hz_cand       (bank_hz_cand[BANK_LSB+:LBP_BANKS]),
          .hz_best       (bank_hz_best[BANK_LSB+:LBP_BANKS]),
          .hz_near       (bank_hz_near[BANK_LSB+:LBP_BANKS]),
          .hz_index      (bank_hz_index[BANK_LSB*LOCAL_W+:LBP_BANKS*LOCAL_W]),
          .pc_en         (bank_pc_en[BANK_LSB+:LBP_BANKS]),
          .pc_entry      (bank_pc_entry[BANK_LSB*LBP_ENTRY_W+:LBP_BANKS*LBP_ENTRY_W]),
          .pc_layer_start(bank_pc_layer_start),
          .pc_busy       (bank_pc_busy[BANK_LSB+:LBP_BANKS]),
          .wb_en         (bank_wb_en[BANK_LSB+:LBP_BANKS]),
          .wb_entry      (wb_entry_q[BANK_LSB*LBP_ENTRY_W+:LBP_BANKS*LBP_ENTRY_W]),
          .wb_layered    (wb_layered),
          .wb_step       (wb_step_q[BANK_LSB*STEP_W+:LBP_BANKS*STEP_W]),
          .wb_mark       (wb_mark),
          .wb_far        (wb_far),
          .idx_en        (index_en_w2_q[BANK_LSB+:LBP_BANKS]),
          .idx_entry     (index_entry_w2_q),
          .idx_col       (index_col_w2_q),
          .upd_en        (upd_en_sw1),
          .upd_entry     (upd_entry_sw1),
          .sw_en         (sw_en_sw3[BANK_LSB+:LBP_BANKS]),
          .sw_entry      (sw_entry_sw3),
          .sw_init       (sw_init_sw3),
          .sw_post_we    (sw_post_we_sw3),
          .sw_post       (sw_post_sw3[BANK_LSB*LBP_POST_W+:LBP_BANKS*LBP_POST_W]),
          .sw_cand_we    (sw_cand_we_sw3),
          .sw_cand       (sw_cand_sw3[BANK_LSB+:LBP_BANKS]),
          .cap_en        (cap_en_sw1),
          .cap_snap      (cap_snap_sw1),
          .cap_tag       (tag_q),
          .best_sel      (best_sel_q),
          .post_all      (post_all[VAR_LSB*LBP_POST_W+:LBP_BANKS*LBP_ENTRIES*LBP_POST_W]),
          .cand_all      (cand_all[VAR_LSB+:LBP_BANKS*LBP_ENTRIES]),
          .best_all      (best_all[VAR_LSB+:LBP_BANKS*LBP_ENTRIES]),
          .field_all     (field_all[VAR_LSB*FIELD_W+:LBP_BANKS*LBP_ENTRIES*FIELD_W])
      );
    end
  endgenerate

  // ==========================================================================
  // HZ: bank read into RX
  // ==========================================================================
  // In flooding order P does not move during a pass, so the bit is the sign
  // of P as read. A SCAN read returns LOCAL and INDEX on the low bits of the
  // P lane, under a copy of the SCAN decode for each plane that is
  // registered from the control word of the group due at HZ.
  reg     [PBANKS*LBP_POST_W-1:0] post_rx_q;
  reg     [           PBANKS-1:0] bit_rx_q;
  wire    [           PBANKS-1:0] bit_hz;
  wire    [           PBANKS-1:0] sign_hz;
  wire                            best_hz;
  wire                            check_scan;
  wire    [       LBP_PLANES-1:0] plane_scan_hz;
  wire    [       LBP_PLANES-1:0] plane_scan_rx;
  integer                         read_index;

  assign check_scan = check_ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_SCAN;

  generate
    for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_scan_plane
      reg scan_hz_q;
      reg scan_rx_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scan_hz_q <= 1'b0;
        end else begin
          scan_hz_q <= check_scan;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scan_rx_q <= 1'b0;
        end else begin
          scan_rx_q <= scan_hz_q;
        end
      end

      assign plane_scan_hz[plane] = scan_hz_q;
      assign plane_scan_rx[plane] = scan_rx_q;
    end
  endgenerate

  generate
    for (bank = 0; bank < PBANKS; bank = bank + 1) begin : g_bit_hz
      assign sign_hz[bank] = bank_hz_post[(bank+1)*LBP_POST_W-1];
    end
  endgenerate

  assign best_hz = (hz_mode == LBP_MODE_OUTPUT) | (hz_mode == LBP_MODE_MARK_NEAR) |
      (hz_mode == LBP_MODE_SCAN);

  assign bit_hz = (hz_mode == LBP_MODE_EVAL) ? bank_hz_cand :
      best_hz ? bank_hz_best : (hz_mode == LBP_MODE_MARK_FAR) ? bank_hz_near :
      hz_flooding ? sign_hz : bank_hz_snap;

  always @(posedge clk) begin
    for (read_index = 0; read_index < PBANKS; read_index = read_index + 1) begin
      if (hz_go && emem_bank_rd_en_hz[read_index]) begin
        post_rx_q[read_index*LBP_POST_W+:LBP_POST_W] <= plane_scan_hz[read_index/LBP_BANKS] ?
            {{(LBP_POST_W - LOCAL_W) {1'b0}}, bank_hz_index[read_index*LOCAL_W+:LOCAL_W]} :
            bank_hz_post[read_index*LBP_POST_W+:LBP_POST_W];
        bit_rx_q[read_index] <= bit_hz[read_index];
      end
    end
  end

  // Slot banks for the read crossbar
  reg [LBP_LANE_SLOTS*LBP_BANK_W-1:0] slot_bank_rx_q;

  always @(posedge clk) begin
    if (hz_go) begin
      slot_bank_rx_q <= emem_slot_bank_hz;
    end
  end

  // ==========================================================================
  // RX: read crossbar and Q = P - R, registered into CN1
  // ==========================================================================
  // A SCAN pass loads {LOCAL and slot valid, INDEX} in place of Q, which
  // the Q8 saturation passes unchanged.
  wire [        LBP_LANE_SLOTS-1:0] bit_rx;
  wire [LBP_LANE_SLOTS*LBP_Q_W-1:0] q_rx;
  reg  [LBP_LANE_SLOTS*LBP_Q_W-1:0] q_cn1_q;
  reg  [                MSGS_W-1:0] r_cn1_q;
  reg                               push_cn1_q;

  generate
    for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_rx_lane
      for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_rx_slot
        localparam integer SLOT = lane * LBP_SLOTS + plane;

        lbp_vpu_rx_slot u_slot (
            .plane_post(post_rx_q[plane*LBP_BANKS*LBP_POST_W+:LBP_BANKS*LBP_POST_W]),
            .plane_bit (bit_rx_q[plane*LBP_BANKS+:LBP_BANKS]),
            .slot_bank (slot_bank_rx_q[SLOT*LBP_BANK_W+:LBP_BANK_W]),
            .slot_valid(emem_slot_valid_rx[SLOT]),
            .scan      (plane_scan_rx[plane]),
            .message   (emem_r_rx[SLOT*LBP_MSG_W+:LBP_MSG_W]),
            .slot_q    (q_rx[SLOT*LBP_Q_W+:LBP_Q_W]),
            .slot_bit  (bit_rx[SLOT])
        );
      end
    end
  endgenerate

  assign vpu_bit_rx = bit_rx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_cn1_q <= 1'b0;
    end else begin
      push_cn1_q <= sch_valid_rx & (rx_iter | rx_mark);
    end
  end

  always @(posedge clk) begin
    if (sch_valid_rx && (rx_iter || rx_mark || rx_scan)) begin
      q_cn1_q <= q_rx;
      r_cn1_q <= emem_r_rx;
    end
  end

  // ==========================================================================
  // CN1: Q8
  // ==========================================================================
  generate
    for (slot = 0; slot < LBP_LANE_SLOTS; slot = slot + 1) begin : g_cn1_slot
      assign vpu_q8_cn1[slot*LBP_MSG_W+:LBP_MSG_W] = sat_msg(q_cn1_q[slot*LBP_Q_W+:LBP_Q_W]);
    end
  endgenerate

  // ==========================================================================
  // OUT queues and the plane copies of the OUT and WX valids
  // ==========================================================================
  // Every plane queues slot p of every lane, and pops it and loads its WX
  // and WB registers under copies of its own. One net to every queue and
  // register of the large build cannot meet the clock, and the keep
  // attribute stops synthesis from merging the copies back into it.
  wire [LBP_PLANES-1:0] plane_valid_out;
  wire [LBP_PLANES-1:0] plane_valid_wx;
  wire [LBP_PLANES-1:0] plane_mark_out;
  wire [LBP_PLANES-1:0] queue_head_valid;
  wire [    MSGS_W-1:0] queue_head_out;

  generate
    for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_out_plane
      reg                      valid_out_q;
      reg                      valid_wx_q;
      reg                      mark_out_q;
      wire [PLANE_QUEUE_W-1:0] push_data;
      wire [PLANE_QUEUE_W-1:0] head_data;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_out_q <= 1'b0;
        end else begin
          valid_out_q <= sch_valid_out_early;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_wx_q <= 1'b0;
        end else begin
          valid_wx_q <= valid_out_q;
        end
      end

      // Passes of different kinds never share the OUT queue, so the kind of
      // the last segment into the queue is the kind of every one in it
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mark_out_q <= 1'b0;
        end else if (sch_valid_rx && (rx_iter || rx_mark)) begin
          mark_out_q <= rx_mark;
        end
      end

      assign plane_valid_out[plane] = valid_out_q;
      assign plane_valid_wx[plane]  = valid_wx_q;
      assign plane_mark_out[plane]  = mark_out_q;

      for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_lane
        localparam integer SLOT = lane * LBP_SLOTS + plane;

        assign push_data[lane*LBP_MSG_W+:LBP_MSG_W] = r_cn1_q[SLOT*LBP_MSG_W+:LBP_MSG_W];
        assign queue_head_out[SLOT*LBP_MSG_W+:LBP_MSG_W] = head_data[lane*LBP_MSG_W+:LBP_MSG_W];
      end

      lbp_vpu_out_queue #(
          .WIDTH (PLANE_QUEUE_W),
          .DEPTH (LBP_FLIGHT_DEPTH),
          .ADDR_W(LBP_FLIGHT_W)
      ) u_out_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (push_cn1_q),
          .push_data (push_data),
          .pop       (valid_out_q),
          .head_valid(queue_head_valid[plane]),
          .head_data (head_data)
      );
    end
  endgenerate

  // ==========================================================================
  // OUT: R' - R, or the mark bit of a MARK pass, registered into WX
  // ==========================================================================
  wire [LBP_LANE_SLOTS*STEP_W-1:0] step_out;
  reg  [LBP_LANE_SLOTS*STEP_W-1:0] step_wx_q;

  generate
    for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_out_lane
      for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_out_slot
        localparam integer SLOT = lane * LBP_SLOTS + plane;

        wire [LBP_MSG_W-1:0] message_new;
        wire [LBP_MSG_W-1:0] message_old;

        assign message_new = cnp_r_out[SLOT*LBP_MSG_W+:LBP_MSG_W];
        assign message_old = queue_head_out[SLOT*LBP_MSG_W+:LBP_MSG_W];
        assign step_out[SLOT*STEP_W+:STEP_W] = plane_mark_out[plane] ?
            {{(STEP_W - 1) {1'b0}}, cnp_mark_out[lane]} :
            {message_new[LBP_MSG_W-1], message_new} - {message_old[LBP_MSG_W-1], message_old};

        always @(posedge clk) begin
          if (plane_valid_out[plane] && queue_head_valid[plane]) begin
            step_wx_q[SLOT*STEP_W+:STEP_W] <= step_out[SLOT*STEP_W+:STEP_W];
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // WX: write crossbar, registered into WB
  // ==========================================================================
  wire [PBANKS*STEP_W-1:0] step_wb;

  generate
    for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_wx_plane
      wire [LBP_LANES*STEP_W-1:0] plane_step;

      for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_wx_lane
        assign plane_step[lane*STEP_W+:STEP_W] = step_wx_q[(lane*LBP_SLOTS+plane)*STEP_W+:STEP_W];
      end

      for (bank = 0; bank < LBP_BANKS; bank = bank + 1) begin : g_wx_bank
        localparam integer PB = plane * LBP_BANKS + bank;

        lbp_vpu_wx_bank u_select (
            .plane_step (plane_step),
            .source_lane(emem_bank_wr_lane_wx[PB*LBP_LANE_W+:LBP_LANE_W]),
            .bank_step  (step_wb[PB*STEP_W+:STEP_W])
        );
      end
    end
  endgenerate

  // Every bank reloads its enable at every WX, so a bank that no lane writes
  // takes 0 and its held entry and step registers are never written again.
  generate
    for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_wb_plane
      localparam integer BANK_LSB = plane * LBP_BANKS;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_en_q[BANK_LSB+:LBP_BANKS] <= {LBP_BANKS{1'b0}};
        end else begin
          wb_en_q[BANK_LSB+:LBP_BANKS] <=
              emem_bank_wr_en_wx[BANK_LSB+:LBP_BANKS] & {LBP_BANKS{plane_valid_wx[plane]}};
        end
      end

      always @(posedge clk) begin
        if (plane_valid_wx[plane]) begin
          wb_entry_q[BANK_LSB*LBP_ENTRY_W+:LBP_BANKS*LBP_ENTRY_W] <=
              emem_bank_wr_entry_wx[BANK_LSB*LBP_ENTRY_W+:LBP_BANKS*LBP_ENTRY_W];
          wb_step_q[BANK_LSB*STEP_W+:LBP_BANKS*STEP_W] <= step_wb[BANK_LSB*STEP_W+:LBP_BANKS*STEP_W];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // PC: layered interlock terms
  // ==========================================================================
  // An entry is busy for the next HZ group while it has a write pending from
  // an earlier layer. The terms stay zero in flooding order.
  reg     [LBP_PLANES-1:0] hazard_q;
  reg     [LBP_PLANES-1:0] hazard_next;
  integer                  hazard_plane;
  integer                  hazard_bank;

  always @(*) begin
    for (hazard_plane = 0; hazard_plane < LBP_PLANES; hazard_plane = hazard_plane + 1) begin
      hazard_next[hazard_plane] = 1'b0;
      for (hazard_bank = 0; hazard_bank < LBP_BANKS; hazard_bank = hazard_bank + 1) begin
        hazard_next[hazard_plane] = hazard_next[hazard_plane] |
            bank_pc_busy[hazard_plane*LBP_BANKS+hazard_bank];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hazard_q <= {LBP_PLANES{1'b0}};
    end else begin
      hazard_q <= hazard_next & {LBP_PLANES{~host_cfg_flooding}};
    end
  end

  assign vpu_hazard_hz = hazard_q;

  // HZ stall from the own terms
  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (hazard_q),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  // ==========================================================================
  // Best-bit read port
  // ==========================================================================
  reg  [  POSITIONS-1:0] best_rd_data_q;
  wire [  POSITIONS-1:0] best_sweep;
  wire [  POSITIONS-1:0] best_dump;
  wire [LBP_SWEEP_W-1:0] best_index;

  assign best_index = cmt_best_rd_index[LBP_SWEEP_W-1:0];

  genvar position;
  genvar step;

  generate
    for (position = 0; position < POSITIONS; position = position + 1) begin : g_best_pos
      wire [LBP_SWEEP_STEPS-1:0] sweep_choices;
      wire [LBP_SWEEP_STEPS-1:0] dump_choices;

      for (step = 0; step < LBP_SWEEP_STEPS; step = step + 1) begin : g_step
        localparam integer ID = ((position / 8) * LBP_BANKS + (step / 16) * 8 + position % 8) *
            LBP_ENTRIES + step % 16;
        assign sweep_choices[step] = best_all[ID];
        assign dump_choices[step]  = best_all[step*POSITIONS+position];
      end

      assign best_sweep[position] = sweep_choices[best_index];
      assign best_dump[position]  = dump_choices[best_index];
    end
  endgenerate

  always @(posedge clk) begin
    if (cmt_best_rd) begin
      best_rd_data_q <= cmt_best_rd_dump ? best_dump : best_sweep;
    end
  end

  assign vpu_best_rd_data = best_rd_data_q;

endmodule
