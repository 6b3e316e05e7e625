// ============================================================================
// lbp_vpu_formal.sv : formal harness for lbp_vpu
// ============================================================================

module lbp_vpu_formal (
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
    sel_flip,
    cmt_best_rd,
    cmt_best_rd_dump,
    cmt_best_rd_index,
    osd_apply_d,
    osd_index_wr,
    osd_index_wr_id,
    osd_index_wr_col
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int PBANKS = LBP_PLANES * LBP_BANKS;
  localparam int MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam int POSITIONS = LBP_SWEEP_VARS;

  input logic clk;
  input logic rst_n;
  input logic host_cfg_flooding;
  input logic sch_stall_iter;
  input logic sch_stall_scan;
  input logic osd_hold_hz;
  input logic sch_valid_pc;
  input logic [LBP_CTL_W-1:0] sch_ctl_pc;
  input logic sch_valid_hz;
  input logic [LBP_CTL_W-1:0] sch_ctl_hz;
  input logic sch_valid_rx;
  input logic [LBP_CTL_W-1:0] sch_ctl_rx;
  input logic sch_valid_out_early;
  input logic [LBP_CTL_W-1:0] sch_ctl_wb;
  input logic [PBANKS-1:0] emem_bank_rd_en_pc;
  input logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_pc;
  input logic [PBANKS-1:0] emem_bank_rd_en_hz;
  input logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  input logic [LBP_LANE_SLOTS*LBP_BANK_W-1:0] emem_slot_bank_hz;
  input logic [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  input logic [MSGS_W-1:0] emem_r_rx;
  input logic [PBANKS-1:0] emem_bank_wr_en_wx;
  input logic [PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  input logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;
  input logic [MSGS_W-1:0] cnp_r_out;
  input logic [LBP_LANES-1:0] cnp_mark_out;
  input logic leg_sweep_valid_sw0;
  input logic [LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  input logic [LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  input logic leg_sweep_mix_sw0;
  input logic leg_osd_active;
  input logic osd_sweep_valid_sw0;
  input logic [LBP_SWEEP_OP_W-1:0] osd_sweep_op_sw0;
  input logic [LBP_SWEEP_W-1:0] osd_sweep_step_sw0;
  input logic leg_capture_arm;
  input logic [POSITIONS*LBP_MSG_W-1:0] ctx_prior_sw1;
  input logic [POSITIONS*LBP_GAMMA_W-1:0] leg_gamma_sw1;
  input logic sel_flip;
  input logic cmt_best_rd;
  input logic cmt_best_rd_dump;
  input logic [5:0] cmt_best_rd_index;
  input logic [LBP_OSD_COLS-1:0] osd_apply_d;
  input logic osd_index_wr;
  input logic [LBP_VAR_W-1:0] osd_index_wr_id;
  input logic [LBP_OSD_COL_W-1:0] osd_index_wr_col;

  logic [MSGS_W-1:0] vpu_q8_cn1;
  logic [LBP_LANE_SLOTS-1:0] vpu_bit_rx;
  logic [LBP_PLANES-1:0] vpu_hazard_hz;
  logic [POSITIONS-1:0] vpu_cand_sw1;
  logic [POSITIONS-1:0] vpu_best_rd_data;
  logic [POSITIONS*LBP_OSD_KEY_W-1:0] vpu_key_sw1;
  logic [POSITIONS-1:0] vpu_apply_sw3;

  lbp_vpu dut (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .emem_slot_bank_hz    (emem_slot_bank_hz),
      .emem_slot_valid_rx   (emem_slot_valid_rx),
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
      .leg_capture_arm      (leg_capture_arm),
      .ctx_prior_sw1        (ctx_prior_sw1),
      .leg_gamma_sw1        (leg_gamma_sw1),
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

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Properties: the saturated Q of every slot, whatever the posterior banks
  // and the sweep return, which the proof leaves free
  for (genvar slot = 0; slot < LBP_LANE_SLOTS; slot++) begin : g_slot
    always @(posedge clk) begin
      p_q8_range : assert (vpu_q8_cn1[slot*LBP_MSG_W+:LBP_MSG_W] != 8'h80);
    end
  end

endmodule
