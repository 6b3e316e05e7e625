// ============================================================================
// tb_emem_vpu.sv : unit testbench for lbp_edge_mem and lbp_vpu
// ============================================================================

`include "lbp_seed.svh"

module tb_emem_vpu;

`include "lbp_build.vh"
`include "lbp_defs.vh"

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int PBANKS = LBP_PLANES * LBP_BANKS;
  localparam int SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam int MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam int SLOTS = LBP_LANE_SLOTS;
  localparam int STEPS = LBP_SWEEP_STEPS;
  localparam int POSITIONS = LBP_SWEEP_VARS;
  localparam int RING = 2048;
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int MAX_COLUMN = 12;
  localparam int MAX_GROUP = 4;
  localparam int LAYER_MARK = 100;
  localparam int NO_LAYER = -1;

  localparam int MODE_ITER = int'(LBP_MODE_ITER);
  localparam int MODE_EVAL = int'(LBP_MODE_EVAL);
  localparam int MODE_OUTPUT = int'(LBP_MODE_OUTPUT);
  localparam int OP_INIT = int'(LBP_SWEEP_INIT);
  localparam int OP_UPDATE = int'(LBP_SWEEP_UPDATE);
  localparam int OP_CAPTURE = int'(LBP_SWEEP_CAPTURE);
  localparam int OP_LEG_END = int'(LBP_SWEEP_LEG_END);
  localparam int MODE_SCAN = int'(LBP_MODE_SCAN);
  localparam int MODE_MARK_NEAR = int'(LBP_MODE_MARK_NEAR);
  localparam int MODE_MARK_FAR = int'(LBP_MODE_MARK_FAR);
  localparam int OP_KEY = int'(LBP_SWEEP_KEY);
  localparam int OP_APPLY = int'(LBP_SWEEP_APPLY);

  localparam int GAMMA_RANDOM = 0;
  localparam int GAMMA_MAX = 1;
  localparam int GAMMA_MIN = 2;
  localparam int GAMMA_ZERO = 3;
  localparam int GAMMA_EXTREME = 4;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  int                                   cycle = 0;
  bit                                   failed = 1'b0;
  string                                phase = "reset";

  logic                                 host_cfg_flooding = 1'b1;
  bit                                   layered_order = 1'b0;
  logic                                 sch_stall = '0;
  logic                                 sch_stopped = '0;
  logic                                 sch_valid_dec = '0;
  logic [                LBP_CTL_W-1:0] sch_ctl_dec = '0;
  logic                                 sch_valid_pc = '0;
  logic [                LBP_CTL_W-1:0] sch_ctl_pc = '0;
  logic                                 sch_valid_hz = '0;
  logic [                LBP_CTL_W-1:0] sch_ctl_hz = '0;
  logic [           LBP_SEG_ADDR_W-1:0] sch_addr_pc = '0;
  logic                                 sch_valid_rx = '0;
  logic [                LBP_CTL_W-1:0] sch_ctl_rx = '0;
  logic                                 sch_valid_out_early = '0;
  logic                                 sch_valid_out = '0;
  logic                                 sch_valid_wx = '0;
  logic                                 sch_valid_wb = '0;
  logic [                LBP_CTL_W-1:0] sch_ctl_wb = '0;
  logic [           LBP_SEG_ADDR_W-1:0] sch_addr_wx = '0;
  logic [                   SEGS_W-1:0] ctx_seg_dec = '0;
  logic [                   MSGS_W-1:0] cnp_r_out = '0;
  logic                                 leg_sweep_valid_sw0 = '0;
  logic [           LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0 = '0;
  logic [              LBP_SWEEP_W-1:0] leg_sweep_step_sw0 = '0;
  logic                                 leg_sweep_mix_sw0 = '0;
  logic                                 leg_osd_active = '0;
  logic                                 osd_sweep_valid_sw0 = '0;
  logic [           LBP_SWEEP_OP_W-1:0] osd_sweep_op_sw0 = '0;
  logic [              LBP_SWEEP_W-1:0] osd_sweep_step_sw0 = '0;
  logic                                 leg_capture_arm = '0;
  logic [      POSITIONS*LBP_MSG_W-1:0] ctx_prior_sw1 = '0;
  logic [    POSITIONS*LBP_GAMMA_W-1:0] leg_gamma_sw1 = '0;
  logic                                 sel_flip = '0;
  logic                                 cmt_best_rd = '0;
  logic                                 cmt_best_rd_dump = '0;
  logic [                          5:0] cmt_best_rd_index = '0;
  logic [                LBP_LANES-1:0] cnp_mark_out = '0;
  logic [             LBP_OSD_COLS-1:0] osd_apply_d = '0;
  logic                                 osd_index_wr = '0;
  logic [                LBP_VAR_W-1:0] osd_index_wr_id = '0;
  logic [            LBP_OSD_COL_W-1:0] osd_index_wr_col = '0;

  wire                                  emem_conflict;
  wire  [                   PBANKS-1:0] emem_bank_rd_en_pc;
  wire  [       PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_pc;
  wire  [                   PBANKS-1:0] emem_bank_rd_en_hz;
  wire  [       PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  wire  [         SLOTS*LBP_BANK_W-1:0] emem_slot_bank_hz;
  wire  [                    SLOTS-1:0] emem_slot_valid_rx;
  wire  [         SLOTS*LBP_BANK_W-1:0] slot_bank_rx;
  wire  [                   MSGS_W-1:0] emem_r_rx;
  wire  [                   PBANKS-1:0] emem_bank_wr_en_wx;
  wire  [        PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  wire  [       PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;
  wire  [                   MSGS_W-1:0] vpu_q8_cn1;
  wire  [                    SLOTS-1:0] vpu_bit_rx;
  wire  [               LBP_PLANES-1:0] vpu_hazard_hz;
  wire  [                POSITIONS-1:0] vpu_cand_sw1;
  wire  [                POSITIONS-1:0] vpu_best_rd_data;
  wire  [  POSITIONS*LBP_OSD_KEY_W-1:0] vpu_key_sw1;
  wire  [                POSITIONS-1:0] vpu_apply_sw3;

  always #HALF_PERIOD clk = ~clk;

  // The stand-in scheduler's stall reaches the edge memory as an interlock
  // term and the posterior unit as a scan hold, so that each unit forms
  // exactly the stall driven here
  wire  [               LBP_PLANES-1:0] stall_hazard_hz;

  assign stall_hazard_hz = {{(LBP_PLANES - 1) {1'b0}}, sch_stall};

  // Slot banks at RX, from the posterior unit's register
  assign slot_bank_rx = u_vpu.slot_bank_rx_q;

  // --------------------------------------------------------------------------
  // Units under test
  // --------------------------------------------------------------------------
  lbp_edge_mem u_edge_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_stall_iter       (1'b1),
      .sch_stall_scan       (1'b0),
      .vpu_hazard_hz        (stall_hazard_hz),
      .osd_hold_hz          (1'b0),
      .sch_valid_dec        (sch_valid_dec),
      .sch_mode_dec         (sch_ctl_dec[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]),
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
      .emem_slot_bank_hz    (emem_slot_bank_hz),
      .emem_slot_valid_rx   (emem_slot_valid_rx),
      .emem_r_rx            (emem_r_rx),
      .emem_bank_wr_en_wx   (emem_bank_wr_en_wx),
      .emem_bank_wr_lane_wx (emem_bank_wr_lane_wx),
      .emem_bank_wr_entry_wx(emem_bank_wr_entry_wx)
  );

  lbp_vpu u_vpu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_cfg_flooding    (host_cfg_flooding),
      .sch_stall_iter       (1'b0),
      .sch_stall_scan       (1'b1),
      .osd_hold_hz          (sch_stall),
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

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------
  bind lbp_edge_mem lbp_edge_mem_checker u_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .sch_stall         (sch_stall),
      .sch_valid_pc      (sch_valid_pc),
      .sch_addr_pc       (sch_addr_pc),
      .sch_valid_hz      (sch_valid_hz),
      .sch_ctl_hz        (sch_ctl_hz),
      .sch_valid_out     (sch_valid_out),
      .sch_addr_wx       (sch_addr_wx),
      .sch_valid_wb      (sch_valid_wb),
      .cnp_r_out         (cnp_r_out),
      .emem_conflict     (emem_conflict),
      .emem_bank_rd_en_pc(emem_bank_rd_en_pc),
      .emem_bank_rd_en_hz(emem_bank_rd_en_hz),
      .emem_bank_wr_en_wx(emem_bank_wr_en_wx),
      .emem_slot_valid_rx(emem_slot_valid_rx),
      .emem_r_rx         (emem_r_rx),
      .route_push        (route_push),
      .route_pop         (route_pop),
      .route_plane_push  (route_plane_push),
      .route_plane_read  (route_plane_read),
      .msg_lane_rd_en    (msg_lane_rd_en),
      .msg_lane_wr_en    (msg_lane_wr_en),
      .msg_lane_rd_addr  (msg_lane_rd_addr),
      .msg_lane_wr_addr  (msg_lane_wr_addr),
      .msg_r_wb_q        (msg_r_wb_q),
      .msg_read_rx_q     (msg_read_rx_q),
      .route_en_hz       (bank_en_hz_q),
      .route_lane_hz     (bank_lane_hz_q),
      .route_entry_hz    (bank_entry_hz_q),
      .slot_valid_hz     (slot_valid_hz_q),
      .emem_bank_wr_lane_wx(emem_bank_wr_lane_wx),
      .emem_bank_wr_entry_wx(emem_bank_wr_entry_wx),
      .sch_valid_rx      (tb_emem_vpu.sch_valid_rx),
      .conflict_pc_q     (conflict_pc_q),
      .bank_en_pc_q      (bank_en_pc_q),
      .slot_valid_rx_q   (slot_valid_rx_q),
      .lane_valid_out    (lane_valid_out),
      .lane_valid_wx     (lane_valid_wx),
      .plane_valid_wx    (plane_valid_wx),
      .sch_stopped       (tb_emem_vpu.sch_stopped)
  );

  bind lbp_vpu_bank lbp_vpu_bank_checker #(
      .COUNT_W(COUNT_W),
      .STEP_W (STEP_W)
  ) u_bank_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .hz_entry  (hz_entry),
      .hz_read   (hz_read),
      .read_fold (read_fold),
      .wb_en     (wb_en),
      .wb_entry  (wb_entry),
      .wb_layered(wb_layered),
      .wb_step   (wb_step),
      .wb_mark   (wb_mark),
      .wb_far    (wb_far),
      .idx_en    (idx_en),
      .idx_entry (idx_entry),
      .idx_col   (idx_col),
      .hz_go     (tb_emem_vpu.u_vpu.hz_go),
      .hz_mode   (tb_emem_vpu.u_vpu.hz_mode),
      .upd_en    (upd_en),
      .upd_entry (upd_entry),
      .sw_en     (sw_en),
      .sw_entry  (sw_entry),
      .sw_cand_we(sw_cand_we),
      .cap_en    (cap_en),
      .sum_all   (sum_all),
      .count_all (count_all),
      .open_all  (open_all),
      .tag_all   (tag_all),
      .snap_all  (snap_all),
      .post_all  (post_all)
  );
  
  bind lbp_vpu lbp_vpu_checker u_checker (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_cfg_flooding  (host_cfg_flooding),
      .sch_valid_out      (tb_emem_vpu.sch_valid_out),
      .sch_valid_wx       (tb_emem_vpu.sch_valid_wx),
      .sch_valid_wb       (tb_emem_vpu.sch_valid_wb),
      .plane_valid_out    (plane_valid_out),
      .plane_valid_wx     (plane_valid_wx),
      .vpu_q8_cn1         (vpu_q8_cn1),
      .vpu_hazard_hz      (vpu_hazard_hz),
      .sweep_valid_sw0    (sweep_valid_sw0),
      .sweep_op_sw0       (sweep_op_sw0),
      .post_all           (post_all),
      .bank_wb_en         (bank_wb_en),
      .bank_hz_set_pending(bank_hz_set_pending),
      .sw_en_sw3          (sw_en_sw3),
      .upd_en_sw1         (upd_en_sw1),
      .cap_en_sw1         (cap_en_sw1),
      .push_cn1_q         (push_cn1_q),
      .queue_head_valid   (queue_head_valid),
      .sch_stall          (sch_stall),
      .sch_valid_hz       (sch_valid_hz),
      .sch_ctl_hz         (sch_ctl_hz),
      .emem_bank_rd_en_hz (emem_bank_rd_en_hz),
      .emem_bank_rd_entry_hz(emem_bank_rd_entry_hz),
      .wb_entry_q         (wb_entry_q),
      .wb_layered         (wb_layered),
      .sw_entry_sw3       (sw_entry_sw3),
      .sw_init_sw3        (sw_init_sw3),
      .sch_valid_rx       (sch_valid_rx),
      .sch_ctl_rx         (sch_ctl_rx),
      .plane_mark_out     (plane_mark_out),
      .emem_slot_valid_rx (emem_slot_valid_rx),
      .slot_bank_rx_q     (slot_bank_rx_q),
      .post_rx_q          (post_rx_q),
      .sweep_step_sw0     (sweep_step_sw0),
      .field_all          (field_all),
      .best_all           (best_all),
      .cand_all           (cand_all),
      .sel_flip           (sel_flip),
      .osd_apply_d        (osd_apply_d),
      .vpu_apply_sw3      (vpu_apply_sw3),
      .vpu_key_sw1        (vpu_key_sw1)
  );

  bind lbp_vpu_out_queue lbp_vpu_out_queue_checker #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .stored    (stored_q)
  );

  bind lbp_vpu_sweep lbp_vpu_sweep_checker #(
      .OP_W(LBP_SWEEP_OP_W)
  ) u_sweep_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid_sw1_q(valid_sw1_q),
      .op_sw1_q   (op_sw1_q)
  );

  bind lbp_ram_2p lbp_ram_2p_checker #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_checker (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // --------------------------------------------------------------------------
  // Posterior state, read for the end-of-phase comparison
  // --------------------------------------------------------------------------
  wire [LBP_VARS*LBP_DELTA_W-1:0] peek_sum;
  wire [LBP_VARS*4-1:0] peek_count;
  wire [LBP_VARS-1:0] peek_open;
  wire [LBP_VARS-1:0] peek_snap;
  wire [LBP_VARS*2-1:0] peek_tag;

  for (genvar plane = 0; plane < LBP_PLANES; plane++) begin : g_peek_plane
    for (genvar bank = 0; bank < LBP_BANKS; bank++) begin : g_peek_bank
      for (genvar entry = 0; entry < LBP_ENTRIES; entry++) begin : g_peek_entry
        localparam int ID = (plane * LBP_BANKS + bank) * LBP_ENTRIES + entry;
        assign peek_sum[ID*LBP_DELTA_W+:LBP_DELTA_W] =
            u_vpu.g_plane[plane].u_plane.g_bank[bank].u_bank.g_entry[entry].sum_q;
        assign peek_count[ID*4+:4] = u_vpu.g_plane[plane].u_plane.g_bank[bank].u_bank.g_entry[entry].count_q;
        assign peek_open[ID] = u_vpu.g_plane[plane].u_plane.g_bank[bank].u_bank.g_entry[entry].open_q;
        assign peek_snap[ID] = u_vpu.g_plane[plane].u_plane.g_bank[bank].u_bank.g_entry[entry].snap_q;
        assign peek_tag[ID*2+:2] = u_vpu.g_plane[plane].u_plane.g_bank[bank].u_bank.g_entry[entry].tag_q;
      end
    end
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // Two xorshift generators, one for the sequencer and one for the engine,
  // so the stimulus depends on the seed name only.
  int unsigned seq_state;
  int unsigned eng_state;

  function int unsigned seq_next();
    seq_state ^= seq_state << 13;
    seq_state ^= seq_state >> 17;
    seq_state ^= seq_state << 5;
    return seq_state;
  endfunction

  function int seq_range(input int low, input int high);
    return low + int'(seq_next() % $unsigned(high - low + 1));
  endfunction

  function int unsigned eng_next();
    eng_state ^= eng_state << 13;
    eng_state ^= eng_state >> 17;
    eng_state ^= eng_state << 5;
    return eng_state;
  endfunction

  function int eng_range(input int low, input int high);
    return low + int'(eng_next() % $unsigned(high - low + 1));
  endfunction

  // ==========================================================================
  // Reference arithmetic, written from the number formats
  // ==========================================================================
  function automatic int sat_msg(input int value);
    return value > LBP_MSG_MAX ? LBP_MSG_MAX : (value < -LBP_MSG_MAX ? -LBP_MSG_MAX : value);
  endfunction

  function automatic int sat_post(input int value);
    return value > LBP_POST_MAX ? LBP_POST_MAX : (value < -LBP_POST_MAX ? -LBP_POST_MAX : value);
  endfunction

  // rnd(x / 128), half away from zero
  function automatic int round_shift7(input int value);
    return value >= 0 ? (value + 64) >>> 7 : -((-value + 64) >>> 7);
  endfunction

  function automatic int var_id(input int plane, input int bank, input int entry);
    return (plane * LBP_BANKS + bank) * LBP_ENTRIES + entry;
  endfunction

  function automatic int position_id(input int position, input int step);
    return var_id(position / 8, (step / 16) * 8 + position % 8, step % 16);
  endfunction

  function automatic logic [LBP_CTL_W-1:0] make_ctl(input int mode, input bit first_it,
                                                    input bit grp_first, input bit grp_last,
                                                    input bit pass_last, input bit layer_end,
                                                    input bit iter_start, input bit iter_end,
                                                    input bit layer_start);
    logic [LBP_CTL_W-1:0] ctl;
    ctl = '0;
    ctl[LBP_CTL_ITER_START] = iter_start;
    ctl[LBP_CTL_ITER_END] = iter_end;
    ctl[LBP_CTL_LAYER_START] = layer_start;
    ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] = LBP_CTL_MODE_W'(mode);
    ctl[LBP_CTL_FIRST_IT] = first_it;
    ctl[LBP_CTL_GRP_FIRST] = grp_first;
    ctl[LBP_CTL_GRP_LAST] = grp_last;
    ctl[LBP_CTL_PASS_LAST] = pass_last;
    ctl[LBP_CTL_LAYER_END] = layer_end;
    ctl[LBP_CTL_FLOODING] = !layered_order;
    return ctl;
  endfunction

  // ==========================================================================
  // Reference model state
  // ==========================================================================
  int post_m[LBP_VARS];
  int sum_m[LBP_VARS];
  bit post_known[LBP_VARS];
  bit sol_m[2][LBP_VARS];
  bit sol_known[2][LBP_VARS];
  bit sel_m;
  int prior_m[LBP_VARS];
  int msg_m[LBP_ITER_ADDRS][SLOTS];
  bit msg_known[LBP_ITER_ADDRS];

  // Iteration tags, snapshots and interlock terms
  int tag_m[LBP_VARS];
  bit snap_m[LBP_VARS];
  bit snap_known[LBP_VARS];
  int tag_q_m = 0;

  // The Interface Specification leaves open which entry of its shared bank
  // a conflicting segment reads and writes back. The model therefore drops
  // TAG, OPEN, SNAP, P and D of every entry of that bank until the next
  // INIT sweep or reset. COUNT stays exact, because the read and the
  // write-back of that segment name one entry.
  bit state_known[LBP_VARS];

  // Pending writes: reads at HZ less writes at WB, and the layer of the
  // variable's last read. The layers are numbered in issue order.
  int count_m[LBP_VARS];
  int last_layer_m[LBP_VARS];
  int hz_layer_m = NO_LAYER;
  int issue_layer = 0;
  int last_wb_cycle[LBP_VARS];
  int last_wb_step[LBP_VARS];

  // Code table
  bit tab_valid[LBP_SEG_ADDRS][SLOTS];
  int tab_bank[LBP_SEG_ADDRS][SLOTS];
  int tab_entry[LBP_SEG_ADDRS][SLOTS];
  logic [SEGS_W-1:0] tab_words[LBP_SEG_ADDRS];
  bit tab_first[LBP_SEG_ADDRS];
  bit tab_last[LBP_SEG_ADDRS];
  bit tab_layer_last[LBP_SEG_ADDRS];
  int tab_gap[LBP_SEG_ADDRS];
  int tab_group_size[LBP_SEG_ADDRS];
  int column_count[LBP_VARS];
  int l_it;
  int l_cm;

  // Issued segments
  bit seg_busy[RING];
  int seg_addr[RING];
  logic [LBP_CTL_W-1:0] seg_ctl[RING];
  logic [SEGS_W-1:0] seg_words[RING];
  int seg_group[RING];
  int seg_group_size[RING];
  int seg_layer[RING];
  bit seg_any_valid[RING];
  bit seg_fn_ready[RING];
  bit seg_conflict[RING];
  bit seg_slot_valid[RING][SLOTS];
  int seg_slot_bank[RING][SLOTS];
  int seg_slot_entry[RING][SLOTS];
  bit seg_slot_clean[RING][SLOTS];
  bit seg_pb_en[RING][PBANKS];
  bit seg_pb_multi[RING][PBANKS];
  int seg_pb_lane[RING][PBANKS];
  int seg_pb_entry[RING][PBANKS];
  int seg_post[RING][SLOTS];
  int seg_pb_value[RING][PBANKS];
  bit seg_post_known[RING][SLOTS];
  int seg_r[RING][SLOTS];
  bit seg_bit[RING][SLOTS];
  bit seg_bit_known[RING][SLOTS];
  int seg_r_new[RING][SLOTS];
  int next_seg = 0;
  int next_group = 0;

  // Engine stages (segment id or -1) for the cycle now running
  int st_dec = -1;
  int st_pc = -1;
  int st_hz = -1;
  int st_rx = -1;
  int st_cn1 = -1;
  int st_cn2 = -1;
  int st_out = -1;
  int planned_out = -1;
  int st_wx = -1;
  int st_wb = -1;
  bit stall_now = 1'b0;

  // Conflict stop, held until the next pass request, and the marks due in
  // the cycle after it
  bit stopped = 1'b0;
  bit stop_mark = 1'b0;
  int issue_q[$];
  int out_q[$];
  int outstanding_m[LBP_ITER_ADDRS];

  // Engine knobs
  int stall_pct = 0;
  int out_gap_pct = 0;
  int r_magnitude = LBP_MSG_MAX;
  int r_sign = 0;
  bit abort_on_conflict = 1'b0;
  int layer_pct = 0;
  bit capture_snap = 1'b0;

  // Sweep requests and their pipeline
  int sweep_op_q[$];
  int sweep_step_q[$];
  bit sweep_mix_q[$];
  bit sweep_snap_q[$];
  int sweep_gamma_q[$];
  bit sw0_valid = 1'b0;
  int sw0_op;
  int sw0_step;
  bit sw0_mix;
  bit sw0_snap;
  bit osd_sweeping = 1'b0;
  logic [LBP_SWEEP_W-1:0] sw0_step_drive;
  logic [POSITIONS*LBP_MSG_W-1:0] sw0_prior;
  logic [POSITIONS*LBP_GAMMA_W-1:0] sw0_gamma;
  logic [POSITIONS-1:0] sw0_cand;
  logic [POSITIONS-1:0] sw0_cand_known;
  bit sw1_valid = 1'b0;

  // Post-processor sweeps and SCAN: expected KEY words at SW1, APPLY bits
  // at SW3 and the SCAN word of each slot at CN1
  logic [POSITIONS*LBP_OSD_KEY_W-1:0] osd_key_sw0;
  logic [POSITIONS-1:0] osd_key_known_sw0;
  logic [POSITIONS*LBP_OSD_KEY_W-1:0] osd_key_sw1;
  logic [POSITIONS-1:0] osd_key_known_sw1;
  bit osd_key_now = 1'b0;
  logic [POSITIONS-1:0] osd_apply_sw0;
  logic [POSITIONS-1:0] osd_apply_known_sw0;
  logic [POSITIONS-1:0] osd_apply_pipe[3];
  logic [POSITIONS-1:0] osd_apply_known_pipe[3];
  bit osd_apply_valid_pipe[3] = '{1'b0, 1'b0, 1'b0};
  int osd_scan_cn1 = -1;
  int cov_osd_key = 0;
  int cov_osd_key_marks = 0;
  int cov_osd_apply_flips = 0;
  int cov_osd_apply_bits = 0;
  int cov_osd_scan_local = 0;
  int cov_osd_scan_slots = 0;
  int cov_osd_index = 0;
  int cov_osd_marks = 0;
  int cov_osd_mark_repeat = 0;
  int osd_flag_pct = 50;
  int unsigned osd_flag_state = 32'h2545_f491;
  logic [LBP_LANES-1:0] osd_group_flags[int];
  int sw1_op;
  logic [POSITIONS-1:0] sw1_cand;
  logic [POSITIONS-1:0] sw1_cand_known;

  // Best-bit reads and select flips
  bit best_dump_q[$];
  int best_index_q[$];
  int flip_q = 0;
  bit best_rd_now = 1'b0;
  bit best_data_now = 1'b0;
  logic [POSITIONS-1:0] best_expect_rd;
  logic [POSITIONS-1:0] best_known_rd;
  logic [POSITIONS-1:0] best_expect_data;
  logic [POSITIONS-1:0] best_known_data;
  string best_what_rd;
  string best_what_data;

  // Coverage
  int cov_same_cycle = 0;
  int cov_masked = 0;
  int cov_conflict_seen = 0;
  int cov_conflict_abort = 0;
  int cov_abort_drain = 0;
  int cov_cut_group = 0;
  int cov_fold_write = 0;
  int cov_stall = 0;
  int cov_wrap_overlap = 0;
  int cov_out_gap = 0;
  int cov_pair[MAX_GROUP+1][MAX_GROUP+1];
  int cov_pb_read[PBANKS];
  int cov_pb_lane_write[PBANKS][LBP_LANES];
  int cov_sweep[8];
  int cov_gamma[8];
  int cov_best_sweep = 0;
  int cov_best_dump = 0;
  int cov_flip = 0;
  int cov_reset_busy = 0;
  int cov_bit_mode[8];
  int cov_post_sat = 0;
  int cov_hazard_set = 0;
  int cov_hazard_clear = 0;
  int cov_share_before = 0;
  int cov_share_same = 0;
  int cov_share_after = 0;
  int cov_boundary_tight = 0;
  int cov_held_write = 0;
  int cov_held_start_write = 0;
  int cov_start_fold = 0;
  int cov_wrap_hold = 0;
  int cov_fold = 0;
  int cov_capture_snap = 0;
  int cov_capture_unread = 0;
  int cov_tag_wrap = 0;
  int cov_count_max = 0;
  int last_popped_group = -1;
  int last_popped_size = 0;

  // ==========================================================================
  // Failure reporting
  // ==========================================================================
  task automatic fail(input string stimulus, input string expected, input string seen);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: seed %s, stimulus %s (phase %s, cycle %0d), expected %s, seen %s",
               lbp_seed_name(), stimulus, phase, cycle, expected, seen);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      fail("cycle watchdog", $sformatf("finish within %0d cycles", WATCHDOG_CYCLES), "timeout");
    end
  end

  // ==========================================================================
  // Table generation
  // ==========================================================================
  function automatic logic [SEGS_W-1:0] build_words(input int addr);
    logic [SEGS_W-1:0] words;
    words = '0;
    for (int lane = 0; lane < LBP_LANES; lane++) begin
      for (int slot = 0; slot < LBP_SLOTS; slot++) begin
        int index = lane * LBP_SLOTS + slot;
        int lsb = lane * LBP_SEG_W + slot * LBP_SLOT_W;
        words[lsb+:LBP_ENTRY_W] = tab_entry[addr][index][LBP_ENTRY_W-1:0];
        words[lsb+LBP_SLOT_BANK_LSB+:LBP_BANK_W] = tab_bank[addr][index][LBP_BANK_W-1:0];
        words[lsb+LBP_SLOT_VALID] = tab_valid[addr][index];
      end
      // Check index and row flag carry no routing meaning
      words[lane*LBP_SEG_W+LBP_SEG_CHECK_LSB+:LBP_CHECK_W] = LBP_CHECK_W'(seq_next());
      words[lane*LBP_SEG_W+LBP_SEG_ROW_VALID] = 1'(seq_next());
    end
    return words;
  endfunction

  // Each plane gets a random bank permutation over the lanes, so a clean
  // segment never conflicts. Column weight stays within its limit.
  function automatic void gen_segment(input int addr, input int valid_pct);
    int order[];
    order = new[LBP_BANKS];
    for (int plane = 0; plane < LBP_PLANES; plane++) begin
      for (int bank = 0; bank < LBP_BANKS; bank++) order[bank] = bank;
      for (int bank = LBP_BANKS - 1; bank > 0; bank--) begin
        int other = seq_range(0, bank);
        int keep = order[bank];
        order[bank]  = order[other];
        order[other] = keep;
      end
      for (int lane = 0; lane < LBP_LANES; lane++) begin
        int index = lane * LBP_SLOTS + plane;
        int entry = seq_range(0, LBP_ENTRIES - 1);
        int bank = order[lane%LBP_BANKS];
        bit valid = seq_range(0, 99) < valid_pct;
        if (valid && column_count[var_id(plane, bank, entry)] >= MAX_COLUMN) valid = 1'b0;
        if (valid) column_count[var_id(plane, bank, entry)]++;
        tab_valid[addr][index] = valid;
        tab_bank[addr][index]  = valid || seq_range(0, 1) == 1 ? bank : seq_range(0, LBP_BANKS - 1);
        tab_entry[addr][index] = entry;
      end
    end
    tab_words[addr] = build_words(addr);
  endfunction

  function automatic int pick_valid_pct(input int valid_pct);
    int rates[6] = '{0, 12, 50, 88, 100, 100};
    return valid_pct >= 0 ? valid_pct : rates[seq_range(0, 5)];
  endfunction

  // Iteration section from a list of group sizes, commit section of
  // one-segment groups. A size plus LAYER_MARK ends a layer; without marks
  // a group ends its layer with probability layer_pct. LAYER_LAST on a
  // segment that does not end its group is noise the ctl word never shows.
  function automatic void gen_table(input int sizes[$], input int valid_pct, input int commit);
    int addr = 0;
    bit marked = 1'b0;
    foreach (sizes[group]) if (sizes[group] > LAYER_MARK) marked = 1'b1;
    foreach (column_count[index]) column_count[index] = 0;
    foreach (sizes[group]) begin
      int size = sizes[group] % LAYER_MARK;
      bit layer_last = marked ? sizes[group] > LAYER_MARK : seq_range(0, 99) < layer_pct;
      for (int segment = 0; segment < size; segment++) begin
        gen_segment(addr, pick_valid_pct(valid_pct));
        tab_first[addr] = segment == 0;
        tab_last[addr] = segment == size - 1;
        tab_layer_last[addr] = tab_last[addr] ? layer_last : 1'(seq_range(0, 1));
        tab_group_size[addr] = size;
        tab_gap[addr] = -1;
        addr++;
      end
    end
    l_it = addr;
    for (int segment = 0; segment < commit; segment++) begin
      gen_segment(addr, pick_valid_pct(valid_pct));
      tab_first[addr] = 1'b1;
      tab_last[addr] = 1'b1;
      tab_layer_last[addr] = 1'b0;
      tab_group_size[addr] = 1;
      tab_gap[addr] = -1;
      addr++;
    end
    l_cm = commit;
  endfunction

  // Directed tables start from empty segments and get single slots
  function automatic void place_slot(input int addr, input int lane, input int plane,
                                     input int bank, input int entry);
    int index = lane * LBP_SLOTS + plane;
    tab_valid[addr][index] = 1'b1;
    tab_bank[addr][index]  = bank;
    tab_entry[addr][index] = entry;
    tab_words[addr] = build_words(addr);
  endfunction

  // Two valid slots of one plane in different lanes name one bank
  function automatic void inject_conflict(input int addr);
    int plane = seq_range(0, LBP_PLANES - 1);
    int lane_a = seq_range(0, LBP_LANES - 1);
    int lane_b = (lane_a + seq_range(1, LBP_LANES - 1)) % LBP_LANES;
    int index_a = lane_a * LBP_SLOTS + plane;
    int index_b = lane_b * LBP_SLOTS + plane;
    tab_valid[addr][index_a] = 1'b1;
    tab_valid[addr][index_b] = 1'b1;
    tab_bank[addr][index_b]  = tab_bank[addr][index_a];
    tab_words[addr] = build_words(addr);
  endfunction

  // ==========================================================================
  // Segment records
  // ==========================================================================
  function automatic int make_segment(input int addr, input logic [LBP_CTL_W-1:0] ctl,
                                      input int group, input int group_size);
    int id = next_seg % RING;
    int hits[PBANKS];
    next_seg++;
    if (seg_busy[id]) begin
      $display("TEST FAILED: seed %s, stimulus segment ring, expected free slot, seen busy",
               lbp_seed_name());
      $finish;
    end
    seg_busy[id] = 1'b1;
    seg_addr[id] = addr;
    seg_ctl[id] = ctl;
    seg_words[id] = tab_words[addr];
    seg_group[id] = group;
    seg_group_size[id] = group_size;
    seg_fn_ready[id] = 1'b0;
    seg_conflict[id] = 1'b0;
    seg_any_valid[id] = 1'b0;
    if (ctl[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER && ctl[LBP_CTL_LAYER_START]) issue_layer++;
    seg_layer[id] = issue_layer;
    foreach (hits[pb]) hits[pb] = 0;
    for (int index = 0; index < SLOTS; index++) begin
      seg_slot_valid[id][index] = tab_valid[addr][index];
      seg_slot_bank[id][index]  = tab_bank[addr][index];
      seg_slot_entry[id][index] = tab_entry[addr][index];
      if (tab_valid[addr][index]) begin
        int pb = (index % LBP_SLOTS) * LBP_BANKS + tab_bank[addr][index];
        seg_any_valid[id] = 1'b1;
        hits[pb]++;
        seg_pb_lane[id][pb]  = index / LBP_SLOTS;
        seg_pb_entry[id][pb] = tab_entry[addr][index];
      end
    end
    for (int pb = 0; pb < PBANKS; pb++) begin
      seg_pb_en[id][pb] = hits[pb] > 0;
      seg_pb_multi[id][pb] = hits[pb] > 1;
      if (hits[pb] > 1) seg_conflict[id] = 1'b1;
    end
    for (int index = 0; index < SLOTS; index++) begin
      seg_slot_clean[id][index] = !tab_valid[addr][index] ||
          !seg_pb_multi[id][(index%LBP_SLOTS)*LBP_BANKS+tab_bank[addr][index]];
    end
    return id;
  endfunction

  function automatic int seg_mode(input int id);
    return int'(seg_ctl[id][LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);
  endfunction

  // ==========================================================================
  // Engine: checks of the cycle that just ended
  // ==========================================================================
  function automatic string bank_name(input int pb);
    return $sformatf("plane %0d bank %0d", pb / LBP_BANKS, pb % LBP_BANKS);
  endfunction

  task automatic check_read_routing(input string stage, input int id,
                                    input logic [PBANKS-1:0] en,
                                    input logic [PBANKS*LBP_ENTRY_W-1:0] entries);
    for (int pb = 0; pb < PBANKS; pb++) begin
      bit want = id >= 0 && seg_pb_en[id][pb];
      if (en[pb] !== want) begin
        fail($sformatf("read routing at %s, address %0d, %s", stage, id >= 0 ? seg_addr[id] : -1,
                       bank_name(pb)), $sformatf("enable %0d", want), $sformatf("%b", en[pb]));
      end
      if (want && !seg_pb_multi[id][pb] &&
          entries[pb*LBP_ENTRY_W+:LBP_ENTRY_W] !== LBP_ENTRY_W'(seg_pb_entry[id][pb])) begin
        fail($sformatf("read routing at %s, address %0d, %s", stage, seg_addr[id], bank_name(pb)),
             $sformatf("entry %0d", seg_pb_entry[id][pb]),
             $sformatf("%0d", entries[pb*LBP_ENTRY_W+:LBP_ENTRY_W]));
      end
    end
  endtask

  function automatic void forget_bank(input int pb);
    for (int entry = 0; entry < LBP_ENTRIES; entry++) begin
      int v = pb * LBP_ENTRIES + entry;
      state_known[v] = 1'b0;
      post_known[v]  = 1'b0;
      snap_known[v]  = 1'b0;
    end
  endfunction

  // Message store write of the segment at WB, then the model's D update.
  // The shared bank of a conflicting segment is left out, because the model
  // does not know which entry it writes.
  task automatic model_write_back(input int id);
    int addr = seg_addr[id];
    bit flooding = seg_ctl[id][LBP_CTL_FLOODING];
    if (seg_mode(id) != MODE_ITER) begin
      osd_mark_write_back(id);
      return;
    end
    for (int pb = 0; pb < PBANKS; pb++) begin
      if (seg_pb_en[id][pb] && !seg_pb_multi[id][pb]) begin
        int v = pb * LBP_ENTRIES + seg_pb_entry[id][pb];
        if (!flooding) begin
          if (count_m[v] == 0) begin
            fail($sformatf("pending count at WB, address %0d, variable %0d", addr, v),
                 "a read to retire", "count 0");
          end
          count_m[v]--;
        end
        last_wb_cycle[v] = cycle;
      end
    end
    for (int index = 0; index < SLOTS; index++) begin
      msg_m[addr][index] = seg_r_new[id][index];
      if (seg_slot_valid[id][index] && seg_slot_clean[id][index]) begin
        int v = var_id(index % LBP_SLOTS, seg_slot_bank[id][index], seg_slot_entry[id][index]);
        last_wb_step[v] = seg_r_new[id][index] - seg_r[id][index];
        sum_m[v] += last_wb_step[v];
        if (sum_m[v] > 4095 || sum_m[v] < -4096) begin
          fail($sformatf("stimulus bound, variable %0d", v), "D within 13 bits",
               $sformatf("%0d", sum_m[v]));
        end
      end
    end
    msg_known[addr] = 1'b1;
    outstanding_m[addr]--;
    seg_busy[id] = 1'b0;
  endtask

  // A variable is busy for a reader while a read of another layer waits
  // for its write
  function automatic bit var_busy(input int v, input int layer);
    return count_m[v] > 0 && last_layer_m[v] != layer;
  endfunction

  // Bank read of the segment leaving HZ. A layered read of a variable last
  // read by an earlier layer first closes that layer: P = sat12(P + D).
  task automatic model_read(input int id, input bit wb_now);
    int mode = seg_mode(id);
    int addr = seg_addr[id];
    int layer = seg_layer[id];
    bit first_it = seg_ctl[id][LBP_CTL_FIRST_IT];
    bit flooding = seg_ctl[id][LBP_CTL_FLOODING];
    bit layered = mode == MODE_ITER && !flooding;
    bit check_r = !layered || seg_any_valid[id];
    bit nonzero = 1'b0;

    if (mode == MODE_ITER && seg_ctl[id][LBP_CTL_ITER_START]) begin
      if (tag_q_m == 3) cov_tag_wrap++;
      tag_q_m = tag_q_m == 3 ? 1 : tag_q_m + 1;
    end
    if (layered) hz_layer_m = layer;

    // Posterior values and the fold, once per bank
    for (int pb = 0; pb < PBANKS; pb++) begin
      if (seg_pb_en[id][pb] && !seg_pb_multi[id][pb]) begin
        int v = pb * LBP_ENTRIES + seg_pb_entry[id][pb];
        if (layered) begin
          // The interlock is off from the cycle after a stop
          if (var_busy(v, layer) && !stopped) begin
            fail($sformatf("layered order, address %0d, variable %0d", addr, v),
                 "no read before the writes of earlier layers",
                 $sformatf("%0d pending from layer %0d, reader in layer %0d", count_m[v],
                           last_layer_m[v], layer));
          end
          if (last_layer_m[v] != layer) begin
            // A write-back landing on the entry in the cycle of its fold
            // starts the new sum. Only a read after a stop can meet one.
            int step = 0;
            if (wb_now && last_wb_cycle[v] == cycle && seg_mode(st_wb) == MODE_ITER) begin
              step = last_wb_step[v];
              cov_fold_write++;
            end
            if (sum_m[v] != 0) begin
              cov_fold++;
              if (seg_ctl[id][LBP_CTL_LAYER_START] && last_layer_m[v] == layer - 1) begin
                cov_start_fold++;
              end
            end
            post_m[v] = sat_post(post_m[v] + sum_m[v] - step);
            sum_m[v]  = step;
            if (last_wb_cycle[v] == cycle - 1 && count_m[v] == 0) cov_boundary_tight++;
          end else if (count_m[v] > 0) begin
            if (wb_now && last_wb_cycle[v] == cycle) cov_share_same++;
            else cov_share_before++;
          end else begin
            cov_share_after++;
          end
          last_layer_m[v] = layer;
          count_m[v]++;
          if (count_m[v] > MAX_COLUMN) begin
            fail($sformatf("stimulus bound, variable %0d", v), "at most 12 pending reads",
                 $sformatf("%0d", count_m[v]));
          end
          if (count_m[v] == MAX_COLUMN) cov_count_max++;
        end
        seg_pb_value[id][pb] = post_m[v];
      end
    end

    for (int index = 0; index < SLOTS; index++) begin
      int plane = index % LBP_SLOTS;
      int v = var_id(plane, seg_slot_bank[id][index], seg_slot_entry[id][index]);
      seg_r[id][index] = 0;
      if (mode == MODE_ITER && !first_it) begin
        if (!msg_known[addr] && check_r) begin
          fail($sformatf("stimulus order, address %0d", addr), "a written message word",
               "a read before any write since reset");
        end
        seg_r[id][index] = msg_m[addr][index];
      end
      if (mode == MODE_ITER && first_it && msg_known[addr] && msg_m[addr][index] != 0) begin
        nonzero = 1'b1;
      end
      seg_post[id][index] = post_m[v];
      seg_post_known[id][index] = post_known[v] && seg_slot_clean[id][index];
      case (mode)
        MODE_ITER: begin
          if (flooding || tag_m[v] != tag_q_m) begin
            seg_bit[id][index] = post_m[v] < 0;
            seg_bit_known[id][index] = post_known[v];
          end else begin
            seg_bit[id][index] = snap_m[v];
            seg_bit_known[id][index] = snap_known[v];
          end
        end
        MODE_MARK_FAR: begin
          seg_bit[id][index] = 1'(d_bits(v) >> LBP_D_NEAR);
          seg_bit_known[id][index] = post_known[v];
        end
        MODE_EVAL: begin
          seg_bit[id][index] = sol_m[!sel_m][v];
          seg_bit_known[id][index] = sol_known[!sel_m][v];
        end
        default: begin
          seg_bit[id][index] = sol_m[sel_m][v];
          seg_bit_known[id][index] = sol_known[sel_m][v];
        end
      endcase
      seg_bit_known[id][index] &= seg_slot_clean[id][index] && seg_slot_valid[id][index];
      if (seg_slot_valid[id][index] && (post_m[v] == LBP_POST_MAX || post_m[v] == -LBP_POST_MAX))
        cov_post_sat++;
    end

    // Snapshots of the first read in an iteration
    if (mode == MODE_ITER) begin
      for (int pb = 0; pb < PBANKS; pb++) begin
        if (seg_pb_en[id][pb] && !seg_pb_multi[id][pb]) begin
          int v = pb * LBP_ENTRIES + seg_pb_entry[id][pb];
          if (tag_m[v] != tag_q_m) begin
            tag_m[v] = tag_q_m;
            snap_m[v] = post_m[v] < 0;
            snap_known[v] = post_known[v];
          end
        end
        if (seg_pb_multi[id][pb]) forget_bank(pb);
      end
    end
    if (nonzero) cov_masked++;
    cov_bit_mode[mode]++;
    for (int pb = 0; pb < PBANKS; pb++) if (seg_pb_en[id][pb]) cov_pb_read[pb]++;
  endtask

  task automatic check_rx(input int id);
    for (int index = 0; index < SLOTS; index++) begin
      bit want_valid = id >= 0 && seg_slot_valid[id][index];
      int want_r = id >= 0 ? seg_r[id][index] : 0;
      int seen_r = int'($signed(emem_r_rx[index*LBP_MSG_W+:LBP_MSG_W]));
      string where = $sformatf("RX, address %0d, lane %0d slot %0d", id >= 0 ? seg_addr[id] : -1,
                               index / LBP_SLOTS, index % LBP_SLOTS);
      if (emem_slot_valid_rx[index] !== want_valid) begin
        fail({"slot valid at ", where}, $sformatf("%0d", want_valid),
             $sformatf("%b", emem_slot_valid_rx[index]));
      end
      if (want_valid &&
          slot_bank_rx[index*LBP_BANK_W+:LBP_BANK_W] !== LBP_BANK_W'(seg_slot_bank[id][index]))
      begin
        fail({"slot bank at ", where}, $sformatf("%0d", seg_slot_bank[id][index]),
             $sformatf("%0d", slot_bank_rx[index*LBP_BANK_W+:LBP_BANK_W]));
      end
      // An empty layered segment has no variable to hold it, so it may read
      // its word before the write and its R is never used
      if (seen_r != want_r &&
          (id < 0 || seg_ctl[id][LBP_CTL_FLOODING] || seg_mode(id) != MODE_ITER ||
           seg_any_valid[id])) begin
        fail({"stored R at ", where}, $sformatf("%0d", want_r), $sformatf("%0d", seen_r));
      end
      if (id >= 0 && seg_bit_known[id][index] && vpu_bit_rx[index] !== seg_bit[id][index]) begin
        fail({"bit at ", where}, $sformatf("%0d (mode %0d)", seg_bit[id][index], seg_mode(id)),
             $sformatf("%b", vpu_bit_rx[index]));
      end
    end
  endtask

  task automatic check_cn1(input int id);
    for (int index = 0; index < SLOTS; index++) begin
      if (seg_slot_valid[id][index] && seg_post_known[id][index]) begin
        int want = sat_msg(seg_post[id][index] - seg_r[id][index]);
        int seen = int'($signed(vpu_q8_cn1[index*LBP_MSG_W+:LBP_MSG_W]));
        if (seen != want) begin
          fail($sformatf("Q8 at CN1, address %0d, lane %0d slot %0d, P %0d R %0d", seg_addr[id],
                         index / LBP_SLOTS, index % LBP_SLOTS, seg_post[id][index],
                         seg_r[id][index]), $sformatf("%0d", want), $sformatf("%0d", seen));
        end
      end
    end
  endtask

  task automatic check_wx(input int id);
    for (int pb = 0; pb < PBANKS; pb++) begin
      bit want = id >= 0 && seg_pb_en[id][pb];
      string where = $sformatf("write routing at WX, address %0d, %s",
                               id >= 0 ? seg_addr[id] : -1, bank_name(pb));
      if (emem_bank_wr_en_wx[pb] !== want) begin
        fail(where, $sformatf("enable %0d", want), $sformatf("%b", emem_bank_wr_en_wx[pb]));
      end
      // The lane and entry of a shared bank are left open, as at PC and HZ
      if (want && !seg_pb_multi[id][pb]) begin
        if (emem_bank_wr_lane_wx[pb*LBP_LANE_W+:LBP_LANE_W] !== LBP_LANE_W'(seg_pb_lane[id][pb]))
        begin
          fail(where, $sformatf("lane %0d", seg_pb_lane[id][pb]),
               $sformatf("%0d", emem_bank_wr_lane_wx[pb*LBP_LANE_W+:LBP_LANE_W]));
        end
        if (emem_bank_wr_entry_wx[pb*LBP_ENTRY_W+:LBP_ENTRY_W] !==
            LBP_ENTRY_W'(seg_pb_entry[id][pb])) begin
          fail(where, $sformatf("entry %0d", seg_pb_entry[id][pb]),
               $sformatf("%0d", emem_bank_wr_entry_wx[pb*LBP_ENTRY_W+:LBP_ENTRY_W]));
        end
        cov_pb_lane_write[pb][seg_pb_lane[id][pb]]++;
      end
    end
  endtask

  // Plane terms the interlock must raise for a layered ITER group at HZ
  function automatic logic [LBP_PLANES-1:0] hazard_terms(input int id);
    logic [LBP_PLANES-1:0] terms = '0;
    if (seg_mode(id) == MODE_ITER && !seg_ctl[id][LBP_CTL_FLOODING]) begin
      for (int pb = 0; pb < PBANKS; pb++) begin
        if (seg_pb_en[id][pb] && var_busy(pb * LBP_ENTRIES + seg_pb_entry[id][pb], seg_layer[id]))
        begin
          terms[pb/LBP_BANKS] = 1'b1;
        end
      end
    end
    return terms;
  endfunction

  // Planes whose term the model predicts: not those of the group's own
  // shared banks, nor those of a bank whose entry state it has lost
  function automatic logic [LBP_PLANES-1:0] hazard_known(input int id);
    logic [LBP_PLANES-1:0] known = '1;
    for (int pb = 0; pb < PBANKS; pb++) begin
      if (seg_pb_en[id][pb] &&
          (seg_pb_multi[id][pb] || !state_known[pb*LBP_ENTRIES+seg_pb_entry[id][pb]])) begin
        known[pb/LBP_BANKS] = 1'b0;
      end
    end
    return known;
  endfunction

  // Posterior value of every bank read as the group passes HZ
  task automatic check_hz_values(input int id);
    for (int pb = 0; pb < PBANKS; pb++) begin
      if (seg_pb_en[id][pb] && !seg_pb_multi[id][pb] &&
          post_known[pb*LBP_ENTRIES+seg_pb_entry[id][pb]]) begin
        int seen = int'($signed(u_vpu.bank_hz_post[pb*LBP_POST_W+:LBP_POST_W]));
        if (seen != seg_pb_value[id][pb]) begin
          fail($sformatf("posterior read at HZ, address %0d, %s entry %0d, layer start %0d",
                         seg_addr[id], bank_name(pb), seg_pb_entry[id][pb],
                         seg_ctl[id][LBP_CTL_LAYER_START]), $sformatf("%0d", seg_pb_value[id][pb]),
               $sformatf("%0d", seen));
        end
      end
    end
  endtask

  task automatic engine_checks();
    // PC: conflict and routing
    if (emem_conflict !== (st_pc >= 0 && seg_conflict[st_pc])) begin
      fail($sformatf("conflict check at PC, address %0d", st_pc >= 0 ? seg_addr[st_pc] : -1),
           $sformatf("%0d", st_pc >= 0 && seg_conflict[st_pc]), $sformatf("%b", emem_conflict));
    end
    if (emem_conflict === 1'b1) cov_conflict_seen++;
    check_read_routing("PC", st_pc, emem_bank_rd_en_pc, emem_bank_rd_entry_pc);
    check_read_routing("HZ", st_hz, emem_bank_rd_en_hz, emem_bank_rd_entry_hz);
    if (host_cfg_flooding && vpu_hazard_hz !== '0) begin
      fail("interlock terms in flooding order", "0", $sformatf("%b", vpu_hazard_hz));
    end
    if (!host_cfg_flooding && st_hz >= 0) begin
      logic [LBP_PLANES-1:0] want_hazard = hazard_terms(st_hz);
      logic [LBP_PLANES-1:0] known_hazard = hazard_known(st_hz);
      if ((vpu_hazard_hz & known_hazard) !== (want_hazard & known_hazard)) begin
        fail($sformatf("interlock terms in layered order, address %0d, layer start %0d",
                       seg_addr[st_hz], seg_ctl[st_hz][LBP_CTL_LAYER_START]),
             $sformatf("%b (checked planes %b)", want_hazard, known_hazard),
             $sformatf("%b", vpu_hazard_hz));
      end
      if (known_hazard == '1 && want_hazard != '0) begin
        cov_hazard_set++;
        if (seg_addr[st_hz] == 0) cov_wrap_hold++;
      end else if (known_hazard == '1 && seg_mode(st_hz) == MODE_ITER &&
                   !seg_ctl[st_hz][LBP_CTL_FLOODING]) begin
        cov_hazard_clear++;
      end
    end

    // WB before the HZ read of the same cycle
    if (st_wb >= 0) begin
      if (st_hz >= 0 && !stall_now && seg_mode(st_hz) == MODE_ITER &&
          seg_addr[st_hz] == seg_addr[st_wb]) begin
        cov_same_cycle++;
      end
      if (st_hz >= 0 && stall_now && hazard_terms(st_hz) != '0) begin
        for (int pb = 0; pb < PBANKS; pb++) begin
          if (seg_pb_en[st_hz][pb] && seg_pb_en[st_wb][pb] &&
              seg_pb_entry[st_hz][pb] == seg_pb_entry[st_wb][pb]) begin
            cov_held_write++;
            if (seg_ctl[st_hz][LBP_CTL_LAYER_START]) cov_held_start_write++;
          end
        end
      end
      model_write_back(st_wb);
    end
    if (st_hz >= 0 && !stall_now) begin
      if (stopped) cov_abort_drain++;
      model_read(st_hz, st_wb >= 0);
      if (seg_mode(st_hz) == MODE_ITER) check_hz_values(st_hz);
      if (writes_back(seg_mode(st_hz))) begin
        if (seg_addr[st_hz] == 0 && out_q.size() > 0) cov_wrap_overlap++;
        outstanding_m[seg_addr[st_hz]]++;
        out_q.push_back(st_hz);
      end
    end
    if (stall_now) cov_stall++;

    check_rx(st_rx);
    if (st_cn1 >= 0) check_cn1(st_cn1);
    check_wx(st_wx);
    osd_checks();

    // Sweep candidate bits at SW1
    if (sw1_valid && (sw1_op == OP_LEG_END || sw1_op == OP_INIT)) begin
      for (int position = 0; position < POSITIONS; position++) begin
        if (sw1_cand_known[position] && vpu_cand_sw1[position] !== sw1_cand[position]) begin
          fail($sformatf("candidate bits at SW1 (op %0d), position %0d", sw1_op, position),
               $sformatf("%0d", sw1_cand[position]), $sformatf("%b", vpu_cand_sw1[position]));
        end
      end
    end

    // Best-bit data one cycle after the read
    if (best_data_now) begin
      for (int position = 0; position < POSITIONS; position++) begin
        if (best_known_data[position] &&
            vpu_best_rd_data[position] !== best_expect_data[position]) begin
          fail($sformatf("best-bit read %s, bit %0d", best_what_data, position),
               $sformatf("%0d", best_expect_data[position]),
               $sformatf("%b", vpu_best_rd_data[position]));
        end
      end
    end
  endtask

  // ==========================================================================
  // Engine: sweep model
  // ==========================================================================
  function automatic logic [POSITIONS*LBP_GAMMA_W-1:0] gamma_word(input int kind);
    logic [POSITIONS*LBP_GAMMA_W-1:0] word;
    for (int position = 0; position < POSITIONS; position++) begin
      int gamma;
      case (kind)
        GAMMA_MAX:     gamma = 127;
        GAMMA_MIN:     gamma = -128;
        GAMMA_ZERO:    gamma = 0;
        GAMMA_EXTREME: gamma = eng_range(0, 1) == 1 ? 127 : -128;
        default:       gamma = eng_range(-128, 127);
      endcase
      word[position*LBP_GAMMA_W+:LBP_GAMMA_W] = LBP_GAMMA_W'(gamma);
    end
    return word;
  endfunction

  // A step's effect enters the model when the step is issued. Sweeps are
  // separated by the write latency, and nothing reads a variable of a step
  // before its writes are done.
  task automatic model_sweep_step(input int op, input int step, input bit mix, input bit snap,
                                  input logic [POSITIONS*LBP_GAMMA_W-1:0] gamma);
    sw0_prior = '0;
    sw0_cand = '0;
    sw0_cand_known = '0;
    if (op == OP_INIT) tag_q_m = 0;
    case (op)
      OP_INIT, OP_LEG_END: begin
        for (int position = 0; position < POSITIONS; position++) begin
          int v = position_id(position, step);
          int lambda = prior_m[v];
          sw0_prior[position*LBP_MSG_W+:LBP_MSG_W] = LBP_MSG_W'(lambda);
          sw0_cand[position] = sol_m[!sel_m][v];
          sw0_cand_known[position] = sol_known[!sel_m][v];
          sum_m[v] = 0;
          if (op == OP_INIT) begin
            post_m[v] = lambda;
            post_known[v] = 1'b1;
            tag_m[v] = 0;
            snap_m[v] = 1'b0;
            snap_known[v] = 1'b1;
            state_known[v] = 1'b1;
            count_m[v] = 0;
            last_layer_m[v] = NO_LAYER;
          end else if (mix) begin
            int g = int'($signed(gamma[position*LBP_GAMMA_W+:LBP_GAMMA_W]));
            post_m[v] = sat_post(lambda + round_shift7(g * (post_m[v] - lambda)));
          end
        end
      end
      OP_UPDATE: begin
        for (int pb = 0; pb < PBANKS; pb++) begin
          int v = pb * LBP_ENTRIES + step;
          post_m[v] = sat_post(post_m[v] + sum_m[v]);
          sum_m[v]  = 0;
        end
      end
      OP_KEY, OP_APPLY: osd_model_step(op, step);
      default: begin
        for (int v = 0; v < LBP_VARS; v++) begin
          if (snap && tag_m[v] == tag_q_m) begin
            sol_m[!sel_m][v] = snap_m[v];
            sol_known[!sel_m][v] = snap_known[v];
            if (snap_m[v] != (post_m[v] < 0)) cov_capture_snap++;
          end else begin
            sol_m[!sel_m][v] = post_m[v] < 0;
            sol_known[!sel_m][v] = post_known[v];
            if (snap && tag_m[v] == 0 && tag_q_m != 0) cov_capture_unread++;
          end
        end
      end
    endcase
  endtask

  task automatic expect_best(input bit dump, input int index);
    best_expect_rd = '0;
    best_known_rd  = '0;
    for (int position = 0; position < POSITIONS; position++) begin
      int v = dump ? index * POSITIONS + position : position_id(position, index);
      best_expect_rd[position] = sol_m[sel_m][v];
      best_known_rd[position]  = sol_known[sel_m][v];
    end
    best_what_rd = $sformatf("%s %0d", dump ? string'("dump beat") : string'("sweep step"), index);
  endtask

  // ==========================================================================
  // Engine: advance to the next cycle and drive it
  // ==========================================================================
  function automatic int in_flight();
    int count = out_q.size();
    if (st_out >= 0) count++;
    if (st_wx >= 0) count++;
    if (st_wb >= 0) count++;
    if (st_hz >= 0 && writes_back(seg_mode(st_hz))) count++;
    if (st_pc >= 0 && writes_back(seg_mode(st_pc))) count++;
    if (st_dec >= 0 && writes_back(seg_mode(st_dec))) count++;
    return count;
  endfunction

  // In the cycle after a stop the youngest issued segment closes its group
  // and the pass as it leaves its stage. When it already waits for OUT, its
  // open group gets FN here and the queue tail takes the marks.
  function automatic void close_youngest();
    int youngest = st_dec >= 0 ? st_dec : st_pc >= 0 ? st_pc : st_hz >= 0 ? st_hz :
        st_rx >= 0 ? st_rx : st_cn1 >= 0 ? st_cn1 : st_cn2;
    if (youngest >= 0) begin
      if (!seg_ctl[youngest][LBP_CTL_GRP_LAST]) cov_cut_group++;
      seg_ctl[youngest][LBP_CTL_GRP_LAST]  = 1'b1;
      seg_ctl[youngest][LBP_CTL_PASS_LAST] = 1'b1;
    end else if (out_q.size() > 0 && !seg_fn_ready[out_q[$]]) begin
      cov_cut_group++;
      seg_ctl[out_q[$]][LBP_CTL_GRP_LAST]  = 1'b1;
      seg_ctl[out_q[$]][LBP_CTL_PASS_LAST] = 1'b1;
      foreach (out_q[index]) if (seg_group[out_q[index]] == seg_group[out_q[$]]) begin
        seg_fn_ready[out_q[index]] = 1'b1;
      end
    end
  endfunction

  task automatic engine_advance();
    int next_out = -1;
    bit stop = 1'b0;
    int next_hz;
    bit next_stall;

    osd_advance();

    // The pop planned in the cycle before, which drove the early OUT valid
    next_out = planned_out;

    // A new pass request ends the stop
    if (stopped && issue_q.size() > 0) stopped = 1'b0;
    if (stop_mark) begin
      close_youngest();
      stop_mark = 1'b0;
    end

    // FN of the group whose last segment is at CN2
    if (st_cn2 >= 0 && seg_ctl[st_cn2][LBP_CTL_GRP_LAST]) begin
      foreach (out_q[index]) if (seg_group[out_q[index]] == seg_group[st_cn2]) begin
        seg_fn_ready[out_q[index]] = 1'b1;
      end
    end

    st_wb  = st_wx;
    st_wx  = st_out;
    st_out = next_out;
    st_cn2 = st_cn1;
    st_cn1 = (st_rx >= 0 && writes_back(seg_mode(st_rx))) ? st_rx : -1;
    if (st_rx >= 0 && !writes_back(seg_mode(st_rx))) seg_busy[st_rx] = 1'b0;
    st_rx  = (!stall_now && st_hz >= 0) ? st_hz : -1;

    // A conflict at PC stops the issue, in a held cycle too. The segment at
    // TF in that cycle is still issued and the later ones are dropped. The
    // issued segments drain, the conflicting one included.
    if (abort_on_conflict && !stopped && st_pc >= 0 && seg_conflict[st_pc]) begin
      stop = 1'b1;
      stopped = 1'b1;
      stop_mark = 1'b1;
      cov_conflict_abort++;
    end

    if (!stall_now) begin
      st_hz  = st_pc;
      st_pc  = st_dec;
      st_dec = -1;
      if (issue_q.size() > 0 && (issue_q[0] < 0 || in_flight() < LBP_FLIGHT_DEPTH - 1)) begin
        st_dec = issue_q.pop_front();
      end
    end
    if (stop) begin
      foreach (issue_q[index]) if (issue_q[index] >= 0) seg_busy[issue_q[index]] = 1'b0;
      issue_q.delete();
    end

    // Hold at HZ: random, on the model's interlock decision in layered
    // order, or in flooding order until the segment's message word is
    // written. Nothing holds from the cycle after a stop to the next pass.
    next_hz = st_hz;
    next_stall = 1'b0;
    if (next_hz >= 0 && !stopped) begin
      if (eng_range(0, 99) < stall_pct) next_stall = 1'b1;
      if (hazard_terms(next_hz) != '0) next_stall = 1'b1;
      if (seg_mode(next_hz) == MODE_ITER && seg_ctl[next_hz][LBP_CTL_FLOODING]) begin
        int addr = seg_addr[next_hz];
        bit lands = st_wb >= 0 && seg_addr[st_wb] == addr;
        if (outstanding_m[addr] > (lands ? 1 : 0)) next_stall = 1'b1;
      end
    end
    stall_now = next_stall;

    // Sweep pipeline
    sw1_valid = sw0_valid;
    sw1_op = sw0_op;
    sw1_cand = sw0_cand;
    sw1_cand_known = sw0_cand_known;
    ctx_prior_sw1 <= sw0_valid ? sw0_prior : {(POSITIONS * LBP_MSG_W / 32) {eng_next()}};
    leg_gamma_sw1 <= sw0_valid ? sw0_gamma : {(POSITIONS * LBP_GAMMA_W / 32) {eng_next()}};
    sw0_valid = 1'b0;
    if (sweep_op_q.size() > 0) begin
      sw0_valid = 1'b1;
      sw0_op = sweep_op_q.pop_front();
      sw0_step = sweep_step_q.pop_front();
      sw0_mix = sweep_mix_q.pop_front();
      sw0_snap = sweep_snap_q.pop_front();
      sw0_gamma = gamma_word(sweep_gamma_q.pop_front());
      model_sweep_step(sw0_op, sw0_step, sw0_mix, sw0_snap, sw0_gamma);
      cov_sweep[sw0_op]++;
    end
    // KEY and APPLY come on the post-processor's port, which keeps the sweep
    // until the next leg sweep. The port not in use carries junk.
    if (sw0_valid) osd_sweeping = sw0_op == OP_KEY || sw0_op == OP_APPLY;
    sw0_step_drive = LBP_SWEEP_W'(sw0_valid ? sw0_step : eng_next());
    leg_osd_active <= osd_sweeping;
    leg_sweep_valid_sw0 <= sw0_valid && !osd_sweeping;
    leg_sweep_op_sw0 <= sw0_valid && !osd_sweeping ? LBP_SWEEP_OP_W'(sw0_op) : LBP_SWEEP_NONE;
    leg_sweep_step_sw0 <= osd_sweeping ? ~sw0_step_drive : sw0_step_drive;
    osd_sweep_valid_sw0 <= osd_sweeping ? sw0_valid : 1'b1;
    osd_sweep_op_sw0 <= osd_sweeping && sw0_valid ? LBP_SWEEP_OP_W'(sw0_op) : LBP_SWEEP_KEY;
    osd_sweep_step_sw0 <= osd_sweeping ? sw0_step_drive : ~sw0_step_drive;
    leg_sweep_mix_sw0 <= sw0_valid ? sw0_mix : 1'(eng_next());
    leg_capture_arm <= sw0_valid && sw0_op == OP_CAPTURE ? sw0_snap : 1'(eng_next());

    // Best reads and select flips
    best_data_now = best_rd_now;
    best_expect_data = best_expect_rd;
    best_known_data = best_known_rd;
    best_what_data = best_what_rd;
    best_rd_now = 1'b0;
    sel_flip <= 1'b0;
    if (flip_q > 0) begin
      flip_q--;
      sel_flip <= 1'b1;
      sel_m = !sel_m;
      cov_flip++;
    end else if (best_dump_q.size() > 0) begin
      bit dump = best_dump_q.pop_front();
      int index = best_index_q.pop_front();
      best_rd_now = 1'b1;
      expect_best(dump, index);
      cmt_best_rd_dump <= dump;
      cmt_best_rd_index <= 6'(index);
      if (dump) cov_best_dump++;
      else cov_best_sweep++;
    end
    cmt_best_rd <= best_rd_now;
    if (!best_rd_now) begin
      cmt_best_rd_dump  <= 1'(eng_next());
      cmt_best_rd_index <= 6'(eng_next());
    end

    // OUT pops the oldest segment once its group has passed FN. The pop is
    // chosen a cycle ahead, because the units take the early OUT valid.
    planned_out = -1;
    if (out_q.size() > 0 && seg_fn_ready[out_q[0]]) begin
      if (eng_range(0, 99) >= out_gap_pct) begin
        planned_out = out_q.pop_front();
        for (int index = 0; index < SLOTS; index++) begin
          seg_r_new[planned_out][index] = r_sign != 0 ? r_sign * r_magnitude :
              eng_range(0, 7) == 0 ? (eng_range(0, 1) == 1 ? r_magnitude : -r_magnitude) :
              eng_range(-r_magnitude, r_magnitude);
        end
        if (seg_group[planned_out] != last_popped_group) begin
          if (last_popped_size <= MAX_GROUP && seg_group_size[planned_out] <= MAX_GROUP) begin
            cov_pair[last_popped_size][seg_group_size[planned_out]]++;
          end
          last_popped_group = seg_group[planned_out];
          last_popped_size  = seg_group_size[planned_out];
        end
      end else begin
        cov_out_gap++;
      end
    end

    // Drive the issue stages; idle stages carry junk
    sch_stall <= stall_now;
    sch_stopped <= stopped;
    sch_valid_dec <= st_dec >= 0;
    sch_ctl_dec <= st_dec >= 0 ? seg_ctl[st_dec] : LBP_CTL_W'(eng_next());
    if (st_dec >= 0) ctx_seg_dec <= seg_words[st_dec];
    else if (eng_range(0, 1) == 1) ctx_seg_dec <= SEGS_W'({(SEGS_W / 32 + 1) {eng_next()}});
    sch_valid_pc <= st_pc >= 0;
    sch_addr_pc <= st_pc >= 0 ? LBP_SEG_ADDR_W'(seg_addr[st_pc]) : LBP_SEG_ADDR_W'(eng_next());
    sch_ctl_pc <= st_pc >= 0 ? seg_ctl[st_pc] : LBP_CTL_W'(eng_next());
    sch_valid_hz <= st_hz >= 0;
    sch_ctl_hz <= st_hz >= 0 ? seg_ctl[st_hz] : LBP_CTL_W'(eng_next());
    sch_valid_rx <= st_rx >= 0;
    sch_ctl_rx <= st_rx >= 0 ? seg_ctl[st_rx] : LBP_CTL_W'(eng_next());
    sch_valid_out_early <= planned_out >= 0;
    sch_valid_out <= st_out >= 0;
    for (int index = 0; index < SLOTS; index++) begin
      cnp_r_out[index*LBP_MSG_W+:LBP_MSG_W] <= st_out >= 0 ?
          LBP_MSG_W'(seg_r_new[st_out][index]) : LBP_MSG_W'(eng_next());
    end
    cnp_mark_out <= osd_row_flags(st_out);
    sch_valid_wx <= st_wx >= 0;
    sch_addr_wx <= st_wx >= 0 ? LBP_SEG_ADDR_W'(seg_addr[st_wx]) : LBP_SEG_ADDR_W'(eng_next());
    sch_valid_wb <= st_wb >= 0;
    sch_ctl_wb <= st_wb >= 0 ? seg_ctl[st_wb] : LBP_CTL_W'(eng_next());
  endtask

  task automatic engine_reset();
    foreach (seg_busy[index]) seg_busy[index] = 1'b0;
    st_dec = -1;
    st_pc = -1;
    st_hz = -1;
    st_rx = -1;
    st_cn1 = -1;
    st_cn2 = -1;
    st_out = -1;
    planned_out = -1;
    st_wx = -1;
    st_wb = -1;
    stall_now = 1'b0;
    stopped = 1'b0;
    stop_mark = 1'b0;
    issue_q.delete();
    out_q.delete();
    foreach (outstanding_m[addr]) outstanding_m[addr] = 0;
    sweep_op_q.delete();
    sweep_step_q.delete();
    sweep_mix_q.delete();
    sweep_snap_q.delete();
    sweep_gamma_q.delete();
    sw0_valid = 1'b0;
    sw1_valid = 1'b0;
    best_dump_q.delete();
    best_index_q.delete();
    flip_q = 0;
    best_rd_now = 1'b0;
    best_data_now = 1'b0;
    // Reset returns the select bit to 0; data arrays and RAMs keep contents
    // the model no longer vouches for
    sel_m = 1'b0;
    foreach (post_known[v]) post_known[v] = 1'b0;
    foreach (sol_known[array, v]) sol_known[array][v] = 1'b0;
    foreach (msg_known[addr]) msg_known[addr] = 1'b0;
    foreach (tag_m[v]) tag_m[v] = 0;
    foreach (snap_m[v]) snap_m[v] = 1'b0;
    foreach (snap_known[v]) snap_known[v] = 1'b1;
    foreach (state_known[v]) state_known[v] = 1'b1;
    foreach (count_m[v]) count_m[v] = 0;
    foreach (last_layer_m[v]) last_layer_m[v] = NO_LAYER;
    foreach (last_wb_cycle[v]) last_wb_cycle[v] = -10;
    hz_layer_m = NO_LAYER;
    tag_q_m = 0;
    last_popped_group = -1;
    last_popped_size = 0;

    sch_stall <= 1'b0;
    sch_stopped <= 1'b0;
    sch_valid_dec <= 1'b0;
    sch_valid_pc <= 1'b0;
    sch_valid_hz <= 1'b0;
    sch_valid_rx <= 1'b0;
    sch_valid_out_early <= 1'b0;
    sch_valid_out <= 1'b0;
    sch_valid_wx <= 1'b0;
    sch_valid_wb <= 1'b0;
    osd_sweeping = 1'b0;
    leg_osd_active <= 1'b0;
    leg_sweep_valid_sw0 <= 1'b0;
    leg_sweep_op_sw0 <= LBP_SWEEP_NONE;
    osd_sweep_valid_sw0 <= 1'b0;
    sel_flip <= 1'b0;
    cmt_best_rd <= 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_reset();
    end else begin
      engine_checks();
      engine_advance();
    end
  end

  // ==========================================================================
  // Sequencer tasks
  // ==========================================================================
  function automatic bit engine_idle();
    return issue_q.size() == 0 && out_q.size() == 0 && st_dec < 0 && st_pc < 0 && st_hz < 0 &&
        st_rx < 0 && st_cn1 < 0 && st_cn2 < 0 && planned_out < 0 && st_out < 0 && st_wx < 0 && st_wb < 0 &&
        sweep_op_q.size() == 0 && !sw0_valid && !sw1_valid && best_dump_q.size() == 0 &&
        flip_q == 0 && !best_rd_now && !best_data_now;
  endfunction

  task automatic wait_idle();
    do @(posedge clk); while (!engine_idle());
    repeat (LBP_SWEEP_LAT + 1) @(posedge clk);
  endtask

  // One pass: ITER or EVAL over the iteration section, OUTPUT over the
  // commit section. Each row group may be preceded by issue bubbles.
  task automatic push_pass(input int mode, input bit first_it, input int gap_pct);
    int first = mode == MODE_OUTPUT ? l_it : 0;
    int count = mode == MODE_OUTPUT ? l_cm : l_it;
    int group = next_group;
    for (int addr = first; addr < first + count; addr++) begin
      logic [LBP_CTL_W-1:0] ctl;
      bit iter = mode == MODE_ITER;
      bit layer_end = tab_last[addr] && tab_layer_last[addr];
      bit layer_start = iter && (addr == first || (tab_last[addr-1] && tab_layer_last[addr-1]));
      if (tab_first[addr]) begin
        if (tab_gap[addr] >= 0) repeat (tab_gap[addr]) issue_q.push_back(-1);
        else while (seq_range(0, 99) < gap_pct) issue_q.push_back(-1);
        group = next_group++;
      end
      ctl = make_ctl(mode, first_it && iter, tab_first[addr], tab_last[addr],
                     addr == first + count - 1, layer_end, iter && addr == first,
                     iter && addr == first + count - 1, layer_start);
      issue_q.push_back(make_segment(addr, ctl, group, tab_group_size[addr]));
    end
  endtask

  task automatic push_sweep(input int op, input bit mix, input int gamma_kind);
    int steps = op == OP_UPDATE ? LBP_ENTRIES : (op == OP_CAPTURE ? 1 : STEPS);
    for (int step = 0; step < steps; step++) begin
      sweep_op_q.push_back(op);
      sweep_step_q.push_back(step);
      sweep_mix_q.push_back(mix);
      sweep_snap_q.push_back(capture_snap);
      sweep_gamma_q.push_back(gamma_kind);
    end
    if (mix) cov_gamma[gamma_kind]++;
  endtask

  // Both orders, then random indices
  task automatic push_best_reads();
    for (int index = 0; index < STEPS; index++) begin
      best_dump_q.push_back(1'b0);
      best_index_q.push_back(index);
    end
    for (int index = LBP_VARS / POSITIONS - 1; index >= 0; index--) begin
      best_dump_q.push_back(1'b1);
      best_index_q.push_back(index);
    end
    for (int index = 0; index < 2 * STEPS; index++) begin
      best_dump_q.push_back(1'(seq_range(0, 1)));
      best_index_q.push_back(seq_range(0, STEPS - 1));
    end
  endtask

  task automatic new_priors();
    for (int v = 0; v < LBP_VARS; v++) begin
      case (seq_range(0, 5))
        0:       prior_m[v] = LBP_MSG_MAX;
        1:       prior_m[v] = -LBP_MSG_MAX;
        2:       prior_m[v] = 0;
        default: prior_m[v] = seq_range(-LBP_MSG_MAX, LBP_MSG_MAX);
      endcase
    end
  endtask

  // Posterior and D against the model
  task automatic check_state(input string when);
    for (int v = 0; v < LBP_VARS; v++) begin
      int seen_post = int'($signed(u_vpu.post_all[v*LBP_POST_W+:LBP_POST_W]));
      int seen_sum = int'($signed(peek_sum[v*LBP_DELTA_W+:LBP_DELTA_W]));
      if (post_known[v] && seen_post != post_m[v]) begin
        fail($sformatf("posterior %s, variable %0d", when, v), $sformatf("%0d", post_m[v]),
             $sformatf("%0d", seen_post));
      end
      if (post_known[v] && seen_sum != sum_m[v]) begin
        fail($sformatf("sum D %s, variable %0d", when, v), $sformatf("%0d", sum_m[v]),
             $sformatf("%0d", seen_sum));
      end
      if (state_known[v] && peek_tag[v*2+:2] !== 2'(tag_m[v])) begin
        fail($sformatf("iteration tag %s, variable %0d", when, v), $sformatf("%0d", tag_m[v]),
             $sformatf("%0d", peek_tag[v*2+:2]));
      end
      if (snap_known[v] && peek_snap[v] !== snap_m[v]) begin
        fail($sformatf("snapshot %s, variable %0d", when, v), $sformatf("%0d", snap_m[v]),
             $sformatf("%b", peek_snap[v]));
      end
      if (peek_count[v*4+:4] !== 4'(count_m[v])) begin
        fail($sformatf("pending count %s, variable %0d", when, v), $sformatf("%0d", count_m[v]),
             $sformatf("%0d", peek_count[v*4+:4]));
      end
      // OPEN is set exactly for the variables read by the layer last at HZ
      if (state_known[v] &&
          peek_open[v] !== (last_layer_m[v] != NO_LAYER && last_layer_m[v] == hz_layer_m)) begin
        fail($sformatf("open bit %s, variable %0d", when, v),
             $sformatf("%0d", last_layer_m[v] != NO_LAYER && last_layer_m[v] == hz_layer_m),
             $sformatf("%b", peek_open[v]));
      end
    end
  endtask

  task automatic check_init_clear();
    if (u_vpu.tag_q !== 2'd0) fail("init sweep clears the current tag", "0", $sformatf("%0d", u_vpu.tag_q));
    for (int v = 0; v < LBP_VARS; v++) begin
      if (peek_count[v*4+:4] !== 4'd0 || peek_open[v] !== 1'b0 || peek_snap[v] !== 1'b0 ||
          peek_tag[v*2+:2] !== 2'b00 || peek_sum[v*LBP_DELTA_W+:LBP_DELTA_W] !== '0) begin
        fail($sformatf("init sweep clears D, count, open, tag and snapshot, variable %0d", v),
             "0 0 0 0 0", $sformatf("%0d %0d %b %b %0d", peek_sum[v*LBP_DELTA_W+:LBP_DELTA_W],
                                    peek_count[v*4+:4], peek_open[v], peek_snap[v],
                                    peek_tag[v*2+:2]));
      end
    end
  endtask

  // Reset under traffic, released at a negative edge
  task automatic pulse_reset(input int delay);
    repeat (delay) @(posedge clk);
    if (!engine_idle()) cov_reset_busy++;
    @(negedge clk) rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic final_coverage();
    if (cov_same_cycle == 0) fail("same-cycle read and write", "at least one", "none");
    if (cov_masked == 0) fail("first-iteration masking of stored R", "at least one", "none");
    if (cov_conflict_seen == 0 || cov_conflict_abort == 0 || cov_abort_drain == 0) begin
      fail("bank conflicts", "seen, aborted and drained",
           $sformatf("%0d seen, %0d aborted, %0d drained", cov_conflict_seen, cov_conflict_abort,
                     cov_abort_drain));
    end
    if (cov_stall == 0) fail("holds at HZ", "at least one", "none");
    if (cov_wrap_overlap == 0) fail("passes across the iteration wrap", "at least one", "none");
    if (cov_out_gap == 0) fail("gaps at OUT", "at least one", "none");
    if (cov_pair[4][1] == 0 || cov_pair[4][3] == 0 || cov_pair[2][1] == 0) begin
      fail("group size pairs at OUT", "4-1, 4-3 and 2-1",
           $sformatf("%0d, %0d, %0d", cov_pair[4][1], cov_pair[4][3], cov_pair[2][1]));
    end
    for (int pb = 0; pb < PBANKS; pb++) begin
      if (cov_pb_read[pb] == 0) fail($sformatf("bank read, %s", bank_name(pb)), "hit", "none");
      for (int lane = 0; lane < LBP_LANES; lane++) begin
        if (cov_pb_lane_write[pb][lane] == 0) begin
          fail($sformatf("bank write, %s from lane %0d", bank_name(pb), lane), "hit", "none");
        end
      end
    end
    for (int op = OP_INIT; op <= OP_LEG_END; op++) begin
      if (cov_sweep[op] == 0) fail($sformatf("sweep op %0d", op), "run", "none");
    end
    if (cov_gamma[GAMMA_MAX] == 0 || cov_gamma[GAMMA_MIN] == 0 || cov_gamma[GAMMA_RANDOM] == 0 ||
        cov_gamma[GAMMA_EXTREME] == 0) begin
      fail("memory strengths", "random, +127, -128 and mixed extremes", "missing");
    end
    if (cov_best_sweep == 0 || cov_best_dump == 0 || cov_flip < 2) begin
      fail("best-bit reads and flips", "both orders and two flips",
           $sformatf("%0d, %0d, %0d", cov_best_sweep, cov_best_dump, cov_flip));
    end
    if (cov_bit_mode[MODE_EVAL] == 0 || cov_bit_mode[MODE_OUTPUT] == 0) begin
      fail("bit-mode passes", "EVAL and OUTPUT", "missing");
    end
    if (cov_reset_busy == 0) fail("reset under traffic", "busy at reset", "idle");
    if (cov_post_sat == 0) fail("saturated posteriors read", "at least one", "none");
    if (cov_hazard_set == 0 || cov_hazard_clear == 0) begin
      fail("interlock terms in layered order", "set and clear at HZ",
           $sformatf("%0d set, %0d clear", cov_hazard_set, cov_hazard_clear));
    end
    $display("coverage: same-cycle %0d, masked %0d, conflicts %0d/%0d, holds %0d, wrap %0d",
             cov_same_cycle, cov_masked, cov_conflict_seen, cov_conflict_abort, cov_stall,
             cov_wrap_overlap);
    $display("coverage: drained after a stop %0d, groups cut short %0d, folds beside a write %0d",
             cov_abort_drain, cov_cut_group, cov_fold_write);
    $display("coverage: saturated reads %0d, OUT gaps %0d, flips %0d, cycles %0d", cov_post_sat,
             cov_out_gap, cov_flip, cycle);
    if (cov_share_before == 0 || cov_share_same == 0 || cov_share_after == 0) begin
      fail("second read of a variable within a layer", "before, with and after the first write",
           $sformatf("%0d, %0d, %0d", cov_share_before, cov_share_same, cov_share_after));
    end
    if (cov_boundary_tight == 0) fail("read in the cycle after its write", "at least one", "none");
    if (cov_held_start_write == 0 || cov_held_write == 0) begin
      fail("writes on the entry of a held group", "with and without LAYER_START",
           $sformatf("%0d, %0d", cov_held_start_write, cov_held_write));
    end
    if (cov_start_fold == 0) fail("fold at a layer start", "at least one", "none");
    if (cov_wrap_hold == 0) fail("hold at the iteration wrap", "at least one", "none");
    if (cov_capture_snap == 0) fail("capture of a snapshot that differs from P", "at least one", "none");
    if (cov_capture_unread == 0) fail("snapshot capture of an unread variable", "at least one", "none");
    if (cov_count_max == 0) fail("twelve pending reads of one variable", "at least one", "none");
    if (cov_tag_wrap < 2) fail("iteration tags", "a wrap from 3 to 1", "none");
    $display("coverage: layered interlock set %0d, clear %0d, wrap holds %0d", cov_hazard_set,
             cov_hazard_clear, cov_wrap_hold);
    $display("coverage: shared reads %0d before, %0d same cycle, %0d after; tight %0d",
             cov_share_before, cov_share_same, cov_share_after, cov_boundary_tight);
    $display("coverage: held writes %0d (%0d at a layer start), folds %0d (%0d at a start)",
             cov_held_write, cov_held_start_write, cov_fold, cov_start_fold);
    $display("coverage: snapshot captures %0d (%0d unread), tag wraps %0d, count at 12 %0d",
             cov_capture_snap, cov_capture_unread, cov_tag_wrap, cov_count_max);
  endtask

  // ==========================================================================
  // Directed layered tables
  // ==========================================================================
  // Three variables in different planes: A (plane 0 bank 0 entry 5),
  // B (plane 3 bank 2 entry 1) and C (plane 7 bank 7 entry 15). Every slot
  // of a row names its own variable, so no segment conflicts.
  task automatic directed_table(input int kind, input int gap);
    int sizes[$];
    case (kind)
      // One layer: address 0 reads A and B, address 1 (after gap bubbles)
      // reads A and C
      DIR_SHARE: begin
        sizes = '{1, 1};
        gen_table(sizes, 0, 0);
        place_slot(0, 0, 0, 0, 5);
        place_slot(0, 1, 3, 2, 1);
        place_slot(1, 4, 0, 0, 5);
        place_slot(1, 5, 7, 7, 15);
        tab_gap[1] = gap;
      end
      // Layer 1 is one group of two segments (B, then A), layer 2 reads A at
      // its start and B in its second group, layer 3 reads A and C
      DIR_BOUNDARY: begin
        sizes = '{2 + LAYER_MARK, 1, 1 + LAYER_MARK, 1};
        gen_table(sizes, 0, 0);
        place_slot(0, 0, 3, 2, 1);
        place_slot(1, 2, 0, 0, 5);
        place_slot(2, 3, 0, 0, 5);
        place_slot(3, 6, 3, 2, 1);
        place_slot(4, 7, 0, 0, 5);
        place_slot(4, 1, 7, 7, 15);
      end
      // Twelve rows of layer 1 read A, all before the first write lands,
      // and layer 2 reads A once all twelve writes have landed
      DIR_COLUMN: begin
        sizes = '{8, 4 + LAYER_MARK, 1};
        gen_table(sizes, 0, 0);
        for (int addr = 0; addr < 12; addr++) place_slot(addr, addr % 8, 0, 0, 5);
        place_slot(12, 5, 0, 0, 5);
      end
      // One layer of one-segment groups written one a cycle. Even addresses
      // read A and F (plane 5 bank 6 entry 9), odd addresses read E (plane 0
      // bank 1 entry 5) only, so bank 0 of plane 0 sees no write in every
      // other WB cycle and must hold D and COUNT. The gap goes before odd
      // addresses.
      DIR_DISJOINT: begin
        sizes = '{1, 1, 1, 1, 1, 1 + LAYER_MARK};
        gen_table(sizes, 0, 0);
        for (int addr = 0; addr < 6; addr++) begin
          if (addr % 2 == 0) begin
            place_slot(addr, addr % 8, 0, 0, 5);
            place_slot(addr, 2, 5, 6, 9);
          end else begin
            place_slot(addr, 7 - addr, 0, 1, 5);
            tab_gap[addr] = gap;
          end
        end
      end
      // Two groups of layer 1 read A, and layer 2 starts with a read of A
      // that holds while both writes land
      default: begin
        sizes = '{1, 1 + LAYER_MARK, 1};
        gen_table(sizes, 0, 0);
        place_slot(0, 0, 0, 0, 5);
        place_slot(1, 1, 0, 0, 5);
        place_slot(1, 5, 3, 2, 1);
        place_slot(2, 2, 0, 0, 5);
        tab_gap[1] = gap;
      end
    endcase
  endtask

  // ==========================================================================
  // Command script
  // ==========================================================================
  // The simulator expands every task call in place, so the sequence is a
  // list of commands run by one interpreter loop to keep the build small.
  localparam int CMD_PHASE = 0;
  localparam int CMD_PASS = 1;
  localparam int CMD_WAIT = 2;
  localparam int CMD_SWEEP = 3;
  localparam int CMD_CHECK = 4;
  localparam int CMD_FLIP = 5;
  localparam int CMD_BEST = 6;
  localparam int CMD_TABLE = 7;
  localparam int CMD_CONFLICTS = 8;
  localparam int CMD_KNOB = 9;
  localparam int CMD_PRIORS = 10;
  localparam int CMD_INIT_CLEAR = 11;
  localparam int CMD_RESET = 12;
  localparam int CMD_ORDER = 13;
  localparam int CMD_DIRECTED = 14;
  localparam int CMD_INDEX = 15;
  localparam int CMD_APPLY_D = 16;
  localparam int CMD_FLAG_PCT = 17;

  localparam int DIR_SHARE = 0;
  localparam int DIR_BOUNDARY = 1;
  localparam int DIR_HELD = 2;
  localparam int DIR_COLUMN = 3;
  localparam int DIR_DISJOINT = 4;

  localparam int KNOB_STALL = 0;
  localparam int KNOB_OUT_GAP = 1;
  localparam int KNOB_R_SIGN = 2;
  localparam int KNOB_ABORT = 3;
  localparam int KNOB_LAYER = 4;
  localparam int KNOB_SNAP = 5;

  int cmd_code[$];
  int cmd_a[$];
  int cmd_b[$];
  int cmd_c[$];
  string cmd_text[$];
  int size_pool[$];

  function automatic void cmd(input int code, input int a = 0, input int b = 0, input int c = 0,
                              input string text = "");
    cmd_code.push_back(code);
    cmd_a.push_back(a);
    cmd_b.push_back(b);
    cmd_c.push_back(c);
    cmd_text.push_back(text);
  endfunction

  // Table from explicit group sizes, or from count random sizes when the
  // list is empty
  function automatic void table_cmd(input int sizes[$], input int count, input int valid_pct,
                                    input int commit);
    int first = size_pool.size();
    if (sizes.size() == 0) begin
      for (int group = 0; group < count; group++) size_pool.push_back(seq_range(1, MAX_GROUP));
    end else begin
      foreach (sizes[index]) size_pool.push_back(sizes[index]);
    end
    cmd(CMD_TABLE, first, size_pool.size() - first, commit, $sformatf("%0d", valid_pct));
  endfunction

  function automatic void sweep_cmd(input int op, input bit mix = 1'b0,
                                    input int gamma_kind = GAMMA_ZERO);
    cmd(CMD_SWEEP, op, int'(mix), gamma_kind);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, $sformatf("after sweep op %0d", op));
  endfunction

  function automatic void iteration_cmd(input bit first_it, input int gap_pct = 0);
    cmd(CMD_PASS, MODE_ITER, int'(first_it), gap_pct);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after an iteration");
    sweep_cmd(OP_UPDATE);
  endfunction

  // A layered leg run: iterations back to back with no drain, then the
  // UPDATE sweep that folds what no later read has folded
  function automatic void layered_run_cmd(input int iterations, input int gap_pct);
    cmd(CMD_PASS, MODE_ITER, 1, gap_pct);
    for (int iteration = 1; iteration < iterations; iteration++) begin
      cmd(CMD_PASS, MODE_ITER, 0, gap_pct);
    end
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, $sformatf("after a layered run of %0d", iterations));
    sweep_cmd(OP_UPDATE);
  endfunction

  function automatic void capture_cmd();
    sweep_cmd(OP_CAPTURE);
    cmd(CMD_FLIP, 1);
    cmd(CMD_WAIT);
    cmd(CMD_BEST);
    cmd(CMD_WAIT);
  endfunction

  function automatic void build_script();
    int none[$];

    // Routing and a flooding leg over random slot patterns; the init sweep
    // starts in the first cycle after reset
    cmd(CMD_PHASE, 0, 0, 0, "routing");
    cmd(CMD_PRIORS);
    table_cmd(none, 24, -1, 12);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    iteration_cmd(1'b1, 10);
    iteration_cmd(1'b0, 10);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 30);
    iteration_cmd(1'b0);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);

    // Capture, select flip, bit-mode passes, evaluation beside a leg end
    cmd(CMD_PHASE, 0, 0, 0, "capture");
    capture_cmd();
    cmd(CMD_PASS, MODE_EVAL, 0, 5);
    cmd(CMD_PASS, MODE_OUTPUT, 0, 5);
    cmd(CMD_WAIT);
    cmd(CMD_PASS, MODE_EVAL, 0, 0);
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_RANDOM);

    // Next leg: the stored messages are masked in its first iteration
    cmd(CMD_PHASE, 0, 0, 0, "second leg");
    iteration_cmd(1'b1);
    iteration_cmd(1'b0);
    capture_cmd();
    cmd(CMD_PASS, MODE_OUTPUT, 0, 0);
    cmd(CMD_WAIT);

    // One-signed messages and g = +127 drive P into saturation, and g = -128
    // then mirrors it past the other limit
    cmd(CMD_PHASE, 0, 0, 0, "leg end strengths");
    cmd(CMD_KNOB, KNOB_R_SIGN, 1);
    repeat (3) begin
      sweep_cmd(OP_LEG_END, 1'b1, GAMMA_MAX);
      iteration_cmd(1'b1);
    end
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_MIN);
    cmd(CMD_KNOB, KNOB_R_SIGN, -1);
    iteration_cmd(1'b1);
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_MAX);
    iteration_cmd(1'b1);
    cmd(CMD_KNOB, KNOB_R_SIGN, 0);
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_MIN);
    iteration_cmd(1'b1);
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_EXTREME);
    iteration_cmd(1'b1);
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_ZERO);
    iteration_cmd(1'b1);
    // Leg end without mixing only clears D, here after a pass left D set
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    sweep_cmd(OP_LEG_END, 1'b0, GAMMA_RANDOM);
    capture_cmd();
    capture_cmd();

    // Mixed group sizes, write order with gaps, passes across the wrap
    cmd(CMD_PHASE, 0, 0, 0, "mixed groups");
    table_cmd('{4, 1, 4, 3, 2, 1, 1, 4, 4, 2, 3, 1, 2, 4}, 0, 88, 4);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 40);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after three passes back to back");
    sweep_cmd(OP_UPDATE);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);
    table_cmd('{1, 2, 1, 3, 4, 1, 4, 3, 1}, 0, 100, 2);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after passes with a 3 to 1 wrap");
    sweep_cmd(OP_UPDATE);

    // Long rows: a 32-segment group next to short ones
    table_cmd('{32, 1, 2}, 0, 50, 1);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 20);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after long rows");
    sweep_cmd(OP_UPDATE);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);

    // One message word read in the cycle it is written
    cmd(CMD_PHASE, 0, 0, 0, "same-cycle read and write");
    table_cmd('{1}, 0, 100, 1);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    repeat (6) cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after single-segment passes");
    table_cmd('{2, 1}, 0, 100, 1);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    repeat (4) cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after two-group passes");
    sweep_cmd(OP_UPDATE);

    // Holds at HZ
    cmd(CMD_PHASE, 0, 0, 0, "holds");
    table_cmd(none, 20, -1, 8);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_KNOB, KNOB_STALL, 35);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 25);
    iteration_cmd(1'b1, 15);
    iteration_cmd(1'b0, 15);
    capture_cmd();
    cmd(CMD_PASS, MODE_EVAL, 0, 10);
    cmd(CMD_PASS, MODE_OUTPUT, 0, 10);
    cmd(CMD_WAIT);
    cmd(CMD_KNOB, KNOB_STALL, 0);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);

    // Bank conflicts in bit mode, where issue goes on
    cmd(CMD_PHASE, 0, 0, 0, "conflicts in bit mode");
    table_cmd(none, 30, -1, 30);
    cmd(CMD_CONFLICTS, 3);
    cmd(CMD_PASS, MODE_EVAL, 0, 5);
    cmd(CMD_PASS, MODE_OUTPUT, 0, 5);
    cmd(CMD_WAIT);

    // A conflict in ITER mode stops the issue and the issued segments finish
    cmd(CMD_PHASE, 0, 0, 0, "conflict abort");
    cmd(CMD_KNOB, KNOB_ABORT, 1);
    repeat (4) begin
      table_cmd('{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}, 0, 100, 0);
      cmd(CMD_CONFLICTS, 0);
      sweep_cmd(OP_LEG_END);
      cmd(CMD_PASS, MODE_ITER, 1, 0);
      cmd(CMD_WAIT);
      cmd(CMD_CHECK, 0, 0, 0, "after an aborted pass");
      sweep_cmd(OP_UPDATE);
    end
    cmd(CMD_KNOB, KNOB_ABORT, 0);

    // Reset in mid-traffic, then a clean window
    cmd(CMD_PHASE, 0, 0, 0, "reset under traffic");
    table_cmd(none, 20, -1, 4);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 20);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_BEST);
    cmd(CMD_RESET, seq_range(20, 60));
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);
    cmd(CMD_PRIORS);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    iteration_cmd(1'b1);
    iteration_cmd(1'b0);
    capture_cmd();
    cmd(CMD_PASS, MODE_EVAL, 0, 0);
    cmd(CMD_PASS, MODE_OUTPUT, 0, 0);
    cmd(CMD_WAIT);

    // Layered runs over random tables: random layers, one layer an
    // iteration, one group a layer; holds, OUT gaps and issue bubbles
    cmd(CMD_PHASE, 0, 0, 0, "layered runs");
    cmd(CMD_ORDER, 1);
    cmd(CMD_PRIORS);
    cmd(CMD_KNOB, KNOB_LAYER, 30);
    table_cmd(none, 24, -1, 4);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    layered_run_cmd(4, 10);
    cmd(CMD_KNOB, KNOB_SNAP, 1);
    capture_cmd();
    cmd(CMD_PASS, MODE_EVAL, 0, 0);
    cmd(CMD_WAIT);
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_RANDOM);
    cmd(CMD_KNOB, KNOB_STALL, 25);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 25);
    layered_run_cmd(3, 10);
    cmd(CMD_KNOB, KNOB_SNAP, 0);
    capture_cmd();
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_EXTREME);
    cmd(CMD_KNOB, KNOB_STALL, 0);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);
    cmd(CMD_KNOB, KNOB_LAYER, 0);
    table_cmd(none, 16, 100, 2);
    sweep_cmd(OP_LEG_END);
    layered_run_cmd(4, 0);
    cmd(CMD_KNOB, KNOB_LAYER, 100);
    table_cmd(none, 16, -1, 2);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 30);
    layered_run_cmd(3, 5);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);
    cmd(CMD_KNOB, KNOB_LAYER, 50);
    table_cmd('{32, 1, 2, 4, 1}, 0, 50, 1);
    sweep_cmd(OP_LEG_END);
    layered_run_cmd(3, 0);

    // Shared variables within a layer, the second read issued 0 to 12
    // cycles after the first, so it passes HZ before, with and after the
    // first write-back; the wrap then holds address 0
    cmd(CMD_PHASE, 0, 0, 0, "layered shared variables");
    for (int gap = 0; gap <= 12; gap++) begin
      cmd(CMD_DIRECTED, DIR_SHARE, gap);
      layered_run_cmd(2, 0);
    end

    // Dependent reads at a layer boundary, through LAYER_START and through
    // a clear open bit, and a layer start held while both writes it waits
    // for land on its entry
    cmd(CMD_PHASE, 0, 0, 0, "layered boundaries");
    cmd(CMD_DIRECTED, DIR_BOUNDARY, 0);
    layered_run_cmd(3, 0);
    for (int gap = 0; gap <= 4; gap++) begin
      cmd(CMD_DIRECTED, DIR_HELD, gap);
      layered_run_cmd(2, 0);
    end
    cmd(CMD_DIRECTED, DIR_COLUMN, 0);
    layered_run_cmd(2, 0);
    cmd(CMD_KNOB, KNOB_STALL, 30);
    cmd(CMD_DIRECTED, DIR_HELD, 1);
    layered_run_cmd(3, 0);
    cmd(CMD_DIRECTED, DIR_BOUNDARY, 0);
    layered_run_cmd(3, 0);
    cmd(CMD_KNOB, KNOB_STALL, 0);

    // Write-backs one a cycle to disjoint banks, back to back and with
    // bubbles, with and without holds
    cmd(CMD_PHASE, 0, 0, 0, "layered disjoint banks");
    for (int gap = 0; gap <= 2; gap++) begin
      cmd(CMD_DIRECTED, DIR_DISJOINT, gap);
      layered_run_cmd(3, 0);
    end
    cmd(CMD_KNOB, KNOB_STALL, 30);
    cmd(CMD_DIRECTED, DIR_DISJOINT, 0);
    layered_run_cmd(3, 0);
    cmd(CMD_KNOB, KNOB_STALL, 0);

    // Tags across legs and windows: runs of 1 to 3 iterations with captures
    // of snapshots, INIT in between, and variables that no row reads
    cmd(CMD_PHASE, 0, 0, 0, "layered tags");
    cmd(CMD_KNOB, KNOB_LAYER, 40);
    table_cmd(none, 10, 50, 2);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    cmd(CMD_KNOB, KNOB_SNAP, 1);
    layered_run_cmd(1, 0);
    capture_cmd();
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_RANDOM);
    layered_run_cmd(3, 0);
    capture_cmd();
    sweep_cmd(OP_LEG_END, 1'b1, GAMMA_MAX);
    layered_run_cmd(2, 0);
    capture_cmd();
    cmd(CMD_PASS, MODE_OUTPUT, 0, 0);
    cmd(CMD_WAIT);
    // A new window on another table: variables that only the old table
    // read must have lost their tags, because the three iterations bring
    // the current tag back to the value they were left with
    cmd(CMD_PRIORS);
    table_cmd(none, 10, 50, 2);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    layered_run_cmd(3, 0);
    capture_cmd();
    cmd(CMD_KNOB, KNOB_SNAP, 0);
    capture_cmd();
    cmd(CMD_KNOB, KNOB_SNAP, 1);
    layered_run_cmd(1, 0);
    capture_cmd();
    cmd(CMD_KNOB, KNOB_SNAP, 0);

    // A conflict stops a layered run in its first iteration, and a reset
    // lands in the middle of another; INIT then starts a clean window
    cmd(CMD_PHASE, 0, 0, 0, "layered abort and reset");
    cmd(CMD_KNOB, KNOB_ABORT, 1);
    // Groups of up to four segments, so that the stop can cut one short
    cmd(CMD_KNOB, KNOB_LAYER, 30);
    table_cmd('{2, 1, 3, 2, 4}, 0, 100, 0);
    cmd(CMD_CONFLICTS, 0);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after an aborted layered run");
    cmd(CMD_KNOB, KNOB_ABORT, 0);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    table_cmd(none, 20, -1, 2);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 20);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_RESET, seq_range(20, 60));
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);
    cmd(CMD_PRIORS);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    cmd(CMD_KNOB, KNOB_SNAP, 1);
    layered_run_cmd(2, 0);
    capture_cmd();
    cmd(CMD_KNOB, KNOB_SNAP, 0);

    // Back to flooding after a layered leg
    cmd(CMD_PHASE, 0, 0, 0, "flooding after layered");
    cmd(CMD_KNOB, KNOB_LAYER, 0);
    cmd(CMD_ORDER, 0);
    sweep_cmd(OP_INIT);
    cmd(CMD_INIT_CLEAR);
    iteration_cmd(1'b1);
    iteration_cmd(1'b0);
    capture_cmd();

    osd_script();
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    int sizes[$];
    int code;
    int a;
    int b;
    int c;
    string text;

    seed = lbp_seed_from_name(lbp_seed_name());
    seq_state = seed | 32'h1;
    eng_state = (seed ^ 32'h9e37_79b9) | 32'h1;
    $display("seed name %s, seed %08h", lbp_seed_name(), seed);
    foreach (cov_pair[a, b]) cov_pair[a][b] = 0;
    foreach (cov_pb_read[pb]) cov_pb_read[pb] = 0;
    foreach (cov_pb_lane_write[pb, lane]) cov_pb_lane_write[pb][lane] = 0;
    foreach (cov_sweep[op]) cov_sweep[op] = 0;
    foreach (cov_gamma[kind]) cov_gamma[kind] = 0;
    foreach (cov_bit_mode[mode]) cov_bit_mode[mode] = 0;
    foreach (seg_busy[index]) seg_busy[index] = 1'b0;

    build_script();
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    while (cmd_code.size() > 0) begin
      code = cmd_code.pop_front();
      a = cmd_a.pop_front();
      b = cmd_b.pop_front();
      c = cmd_c.pop_front();
      text = cmd_text.pop_front();
      case (code)
        CMD_PHASE: phase = text;
        CMD_PASS: push_pass(a, b[0], c);
        CMD_WAIT: wait_idle();
        CMD_SWEEP: push_sweep(a, b[0], c);
        CMD_CHECK: check_state(text);
        CMD_FLIP: flip_q = a;
        CMD_BEST: push_best_reads();
        CMD_TABLE: begin
          sizes.delete();
          for (int index = a; index < a + b; index++) sizes.push_back(size_pool[index]);
          gen_table(sizes, text.atoi(), c);
        end
        CMD_CONFLICTS: begin
          if (a == 0) begin
            inject_conflict(seq_range(2, l_it - 1));
          end else begin
            for (int addr = 0; addr < l_it + l_cm; addr++) begin
              if (seq_range(1, a) == 1) inject_conflict(addr);
            end
          end
        end
        CMD_KNOB: begin
          case (a)
            KNOB_STALL:   stall_pct = b;
            KNOB_OUT_GAP: out_gap_pct = b;
            KNOB_R_SIGN:  r_sign = b;
            KNOB_LAYER:   layer_pct = b;
            KNOB_SNAP:    capture_snap = b != 0;
            default:      abort_on_conflict = b != 0;
          endcase
        end
        CMD_PRIORS: new_priors();
        CMD_INIT_CLEAR: check_init_clear();
        CMD_RESET: pulse_reset(a);
        CMD_DIRECTED: directed_table(a, b);
        CMD_INDEX: osd_index_writes(a);
        CMD_APPLY_D: osd_set_d(a);
        CMD_FLAG_PCT: osd_flag_pct = a;
        CMD_ORDER: begin
          layered_order = a != 0;
          host_cfg_flooding = a == 0;
        end
        default: fail($sformatf("command %0d", code), "a known command", "unknown");
      endcase
    end

    phase = "coverage";
    final_coverage();
    osd_coverage();
    $display("TEST PASSED");
    $finish;
  end

  // ==========================================================================
  // Post-processor fields of D, KEY and APPLY sweeps, SCAN reads
  // ==========================================================================
  localparam int D_MASK = (1 << LBP_DELTA_W) - 1;
  localparam int INDEX_MASK = ((1 << LBP_D_INDEX_W) - 1) << LBP_D_INDEX_LSB;

  function automatic int d_bits(input int v);
    return sum_m[v] & D_MASK;
  endfunction

  function automatic int d_signed(input int bits);
    return bits >= (1 << (LBP_DELTA_W - 1)) ? bits - (1 << LBP_DELTA_W) : bits;
  endfunction

  // {LOCAL, INDEX} of a variable, as a SCAN read returns it
  function automatic int d_local_index(input int v);
    int bits = d_bits(v);
    return (((bits >> LBP_D_LOCAL) & 1) << LBP_D_INDEX_W) |
        ((bits >> LBP_D_INDEX_LSB) & ((1 << LBP_D_INDEX_W) - 1));
  endfunction

  // The effect of a KEY or APPLY step enters the model at SW0, as for the
  // other sweeps
  task automatic osd_model_step(input int op, input int step);
    osd_key_sw0 = '0;
    osd_key_known_sw0 = '0;
    osd_apply_sw0 = '0;
    osd_apply_known_sw0 = '0;
    for (int position = 0; position < POSITIONS; position++) begin
      int v = position_id(position, step);
      int bits = d_bits(v);
      bit best = sol_m[sel_m][v];
      bit known = post_known[v] && sol_known[sel_m][v];
      if (op == OP_KEY) begin
        osd_key_sw0[position*LBP_OSD_KEY_W+:LBP_OSD_KEY_W] = {
          1'(bits >> LBP_D_FAR), 1'(bits >> LBP_D_NEAR), best, LBP_POST_W'(post_m[v])
        };
        osd_key_known_sw0[position] = known;
        if (known && (bits & 3) != 0) cov_osd_key_marks++;
      end else begin
        bit local_bit = 1'(bits >> LBP_D_LOCAL);
        int column = (bits >> LBP_D_INDEX_LSB) & ((1 << LBP_D_INDEX_W) - 1);
        bit value = best ^ (local_bit & osd_apply_d[column]);
        osd_apply_sw0[position] = value;
        osd_apply_known_sw0[position] = known;
        sol_m[!sel_m][v] = value;
        sol_known[!sel_m][v] = known;
        if (known && value != best) cov_osd_apply_flips++;
      end
    end
  endtask

  // Runs first in every engine cycle: the post-processor's sweep pipeline
  // and the SCAN segment that moves from RX to CN1
  task automatic osd_advance();
    osd_scan_cn1 = (st_rx >= 0 && seg_mode(st_rx) == MODE_SCAN) ? st_rx : -1;
    osd_apply_valid_pipe[2] = osd_apply_valid_pipe[1];
    osd_apply_pipe[2] = osd_apply_pipe[1];
    osd_apply_known_pipe[2] = osd_apply_known_pipe[1];
    osd_apply_valid_pipe[1] = osd_apply_valid_pipe[0];
    osd_apply_pipe[1] = osd_apply_pipe[0];
    osd_apply_known_pipe[1] = osd_apply_known_pipe[0];
    osd_apply_valid_pipe[0] = sw0_valid && sw0_op == OP_APPLY;
    osd_apply_pipe[0] = osd_apply_sw0;
    osd_apply_known_pipe[0] = osd_apply_known_sw0;
    osd_key_now = sw0_valid && sw0_op == OP_KEY;
    osd_key_sw1 = osd_key_sw0;
    osd_key_known_sw1 = osd_key_known_sw0;
  endtask

  task automatic osd_checks();
    // KEY words at SW1
    if (osd_key_now) begin
      for (int position = 0; position < POSITIONS; position++) begin
        logic [LBP_OSD_KEY_W-1:0] want = osd_key_sw1[position*LBP_OSD_KEY_W+:LBP_OSD_KEY_W];
        logic [LBP_OSD_KEY_W-1:0] seen = vpu_key_sw1[position*LBP_OSD_KEY_W+:LBP_OSD_KEY_W];
        if (osd_key_known_sw1[position]) begin
          cov_osd_key++;
          if (seen !== want) begin
            fail($sformatf("KEY word at SW1, position %0d", position), $sformatf("%h", want),
                 $sformatf("%h", seen));
          end
        end
      end
    end

    // APPLY bits at SW3
    if (osd_apply_valid_pipe[2]) begin
      for (int position = 0; position < POSITIONS; position++) begin
        if (osd_apply_known_pipe[2][position]) begin
          cov_osd_apply_bits++;
          if (vpu_apply_sw3[position] !== osd_apply_pipe[2][position]) begin
            fail($sformatf("APPLY bit at SW3, position %0d", position),
                 $sformatf("%0d", osd_apply_pipe[2][position]),
                 $sformatf("%b", vpu_apply_sw3[position]));
          end
        end
      end
    end

    // SCAN word of every slot at CN1: {0, LOCAL and slot valid, INDEX}
    if (osd_scan_cn1 >= 0) begin
      int id = osd_scan_cn1;
      for (int index = 0; index < SLOTS; index++) begin
        logic [LBP_MSG_W-1:0] seen = vpu_q8_cn1[index*LBP_MSG_W+:LBP_MSG_W];
        string where = $sformatf("SCAN word at CN1, address %0d, lane %0d slot %0d", seg_addr[id],
                                 index / LBP_SLOTS, index % LBP_SLOTS);
        if (!seg_slot_valid[id][index]) begin
          if (seen[LBP_MSG_W-1:LBP_D_INDEX_W] !== 2'b00) begin
            fail({where, " (invalid slot)"}, "00 on bits 7:6", $sformatf("%b", seen[7:6]));
          end
        end else begin
          int v = var_id(index % LBP_SLOTS, seg_slot_bank[id][index], seg_slot_entry[id][index]);
          if (post_known[v] && seg_slot_clean[id][index]) begin
            int want = d_local_index(v);
            cov_osd_scan_slots++;
            if ((want >> LBP_D_INDEX_W) != 0) cov_osd_scan_local++;
            if (seen !== LBP_MSG_W'(want)) begin
              fail(where, $sformatf("%02h", want), $sformatf("%02h", seen));
            end
          end
        end
      end
    end
  endtask

  function automatic bit writes_back(input int mode);
    return mode == MODE_ITER || mode == MODE_MARK_NEAR || mode == MODE_MARK_FAR;
  endfunction

  // Row flags of a group at OUT, one a lane, from a generator of their own
  // so that the other stimulus does not move. ITER segments ignore them.
  function automatic logic [LBP_LANES-1:0] osd_row_flags(input int id);
    logic [LBP_LANES-1:0] flags;
    if (id < 0) return '0;
    if (!osd_group_flags.exists(seg_group[id])) begin
      for (int lane = 0; lane < LBP_LANES; lane++) begin
        osd_flag_state ^= osd_flag_state << 13;
        osd_flag_state ^= osd_flag_state >> 17;
        osd_flag_state ^= osd_flag_state << 5;
        flags[lane] = int'(osd_flag_state % 100) < osd_flag_pct;
      end
      osd_group_flags[seg_group[id]] = flags;
    end
    return osd_group_flags[seg_group[id]];
  endfunction

  // MARK write-back: the mark bit of every valid slot whose lane carries
  // the row flag. COUNT does not move and the message store is not written.
  // The shared bank of a conflicting segment marks an entry that is not
  // modeled, so the bank is forgotten.
  task automatic osd_mark_write_back(input int id);
    logic [LBP_LANES-1:0] flags = osd_row_flags(id);
    int mark = seg_mode(id) == MODE_MARK_FAR ? LBP_D_FAR : LBP_D_NEAR;
    for (int pb = 0; pb < PBANKS; pb++) begin
      if (seg_pb_multi[id][pb]) forget_bank(pb);
      else if (seg_pb_en[id][pb]) last_wb_cycle[pb*LBP_ENTRIES+seg_pb_entry[id][pb]] = cycle;
    end
    for (int index = 0; index < SLOTS; index++) begin
      if (seg_slot_valid[id][index] && seg_slot_clean[id][index] && flags[index/LBP_SLOTS]) begin
        int v = var_id(index % LBP_SLOTS, seg_slot_bank[id][index], seg_slot_entry[id][index]);
        int bits = d_bits(v);
        if (((bits >> mark) & 1) != 0) cov_osd_mark_repeat++;
        sum_m[v] = d_signed(bits | (1 << mark));
        cov_osd_marks++;
      end
    end
    outstanding_m[seg_addr[id]]--;
    seg_busy[id] = 1'b0;
  endtask

  // Index writes one a cycle: random variables and columns, then two writes
  // to one variable back to back and writes to neighbouring entries
  task automatic osd_index_writes(input int count);
    int targets[$];
    for (int k = 0; k < count; k++) targets.push_back(seq_range(0, LBP_VARS - 1));
    targets.push_back(targets[0]);
    targets.push_back(LBP_ENTRIES + 3);
    targets.push_back(LBP_ENTRIES + 4);
    targets.push_back(LBP_VARS - 1);
    foreach (targets[k]) begin
      int v = targets[k];
      int column = seq_range(0, (1 << LBP_D_INDEX_W) - 1);
      int bits = d_bits(v);
      @(posedge clk);
      osd_index_wr <= 1'b1;
      osd_index_wr_id <= LBP_VAR_W'(v);
      osd_index_wr_col <= LBP_OSD_COL_W'(column);
      bits = (bits & ~INDEX_MASK) | (column << LBP_D_INDEX_LSB) | (1 << LBP_D_LOCAL);
      sum_m[v] = d_signed(bits);
      cov_osd_index++;
    end
    @(posedge clk);
    osd_index_wr <= 1'b0;
    osd_index_wr_id <= LBP_VAR_W'(seq_next());
    osd_index_wr_col <= LBP_OSD_COL_W'(seq_next());
  endtask

  // d for an APPLY sweep: 0 random, 1 all ones, 2 none
  task automatic osd_set_d(input int kind);
    case (kind)
      1: osd_apply_d = '1;
      2: osd_apply_d = '0;
      default: osd_apply_d = {seq_next(), seq_next()};
    endcase
  endtask

  function automatic void osd_script();
    // Flooding: D holds the sums of a pass, index writes set LOCAL and INDEX
    // over them, KEY returns the fields, APPLY writes the non-best array,
    // which an EVAL pass and a LEG_END sweep then read, and a SCAN pass
    // returns the index words
    cmd(CMD_PHASE, 0, 0, 0, "post-processor fields");
    cmd(CMD_PRIORS);
    table_cmd('{3, 1, 4, 2, 1, 4, 3, 2, 1, 1, 4, 2, 3, 4, 1, 2}, 0, -1, 2);
    sweep_cmd(OP_INIT);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_WAIT);
    capture_cmd();
    cmd(CMD_INDEX, 300);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after index writes");
    sweep_cmd(OP_KEY);
    cmd(CMD_APPLY_D, 0);
    sweep_cmd(OP_APPLY);
    cmd(CMD_PASS, MODE_EVAL, 0, 5);
    cmd(CMD_PASS, MODE_SCAN, 0, 5);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after a SCAN pass");
    cmd(CMD_APPLY_D, 1);
    sweep_cmd(OP_APPLY);
    cmd(CMD_PASS, MODE_EVAL, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_APPLY_D, 2);
    sweep_cmd(OP_APPLY);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_INDEX, 50);
    cmd(CMD_KNOB, KNOB_STALL, 30);
    cmd(CMD_PASS, MODE_SCAN, 0, 10);
    cmd(CMD_WAIT);
    cmd(CMD_KNOB, KNOB_STALL, 0);
    cmd(CMD_CHECK, 0, 0, 0, "after a SCAN pass with holds");

    // Layered: a SCAN pass over open entries with D pending makes no fold
    // and moves no COUNT, OPEN, TAG or SNAP
    cmd(CMD_PHASE, 0, 0, 0, "post-processor reads in layered order");
    cmd(CMD_ORDER, 1);
    cmd(CMD_KNOB, KNOB_LAYER, 30);
    table_cmd('{2, 4, 1, 3, 4, 1, 2, 2, 3, 1, 4, 1, 3, 2, 4, 1}, 0, -1, 2);
    sweep_cmd(OP_INIT);
    cmd(CMD_PASS, MODE_ITER, 1, 0);
    cmd(CMD_PASS, MODE_ITER, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after a layered run");
    capture_cmd();
    cmd(CMD_INDEX, 100);
    cmd(CMD_WAIT);
    cmd(CMD_PASS, MODE_SCAN, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after a SCAN pass in layered order");
    sweep_cmd(OP_KEY);
    sweep_cmd(OP_UPDATE);
    cmd(CMD_KNOB, KNOB_LAYER, 0);
    cmd(CMD_ORDER, 0);
`ifdef LBP_TB_MARK_PASSES
    osd_mark_script();
`endif
  endfunction

  // MARK passes: the row flags at OUT set NEAR or FAR bits, a second pass
  // sets them again, and a variable in thirteen flagged rows keeps one NEAR
  // bit. The MARK_FAR pass reads NEAR bits on the bit lane. They need the
  // edge memory to route MARK write-backs, so the marks variant runs them.
  function automatic void osd_mark_script();
    cmd(CMD_PHASE, 0, 0, 0, "mark passes");
    cmd(CMD_PRIORS);
    table_cmd('{4, 2, 3, 1, 1, 2, 4, 3, 2, 4, 1, 3, 1, 4, 2, 1}, 0, -1, 2);
    sweep_cmd(OP_INIT);
    capture_cmd();
    cmd(CMD_PASS, MODE_MARK_NEAR, 0, 5);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after a MARK_NEAR pass");
    cmd(CMD_PASS, MODE_MARK_FAR, 0, 5);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after a MARK_FAR pass");
    sweep_cmd(OP_KEY);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 30);
    cmd(CMD_KNOB, KNOB_STALL, 20);
    cmd(CMD_PASS, MODE_MARK_NEAR, 0, 0);
    cmd(CMD_PASS, MODE_MARK_NEAR, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_KNOB, KNOB_OUT_GAP, 0);
    cmd(CMD_KNOB, KNOB_STALL, 0);
    cmd(CMD_CHECK, 0, 0, 0, "after MARK_NEAR passes with gaps and holds");
    cmd(CMD_FLAG_PCT, 100);
    cmd(CMD_DIRECTED, DIR_COLUMN, 0);
    sweep_cmd(OP_LEG_END);
    cmd(CMD_PASS, MODE_MARK_NEAR, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after a MARK_NEAR pass over thirteen rows of one variable");
    cmd(CMD_ORDER, 1);
    cmd(CMD_FLAG_PCT, 50);
    cmd(CMD_PASS, MODE_MARK_FAR, 0, 0);
    cmd(CMD_PASS, MODE_MARK_NEAR, 0, 0);
    cmd(CMD_WAIT);
    cmd(CMD_CHECK, 0, 0, 0, "after MARK passes in layered order");
    cmd(CMD_ORDER, 0);
  endfunction

  task automatic osd_coverage();
    if (cov_osd_key == 0 || cov_osd_key_marks == 0) begin
      fail("KEY words", "checked, some with bit 0 or 1 of D set",
           $sformatf("%0d, %0d", cov_osd_key, cov_osd_key_marks));
    end
    if (cov_osd_apply_bits == 0 || cov_osd_apply_flips == 0) begin
      fail("APPLY bits", "checked, some flipped", $sformatf("%0d, %0d", cov_osd_apply_bits,
                                                            cov_osd_apply_flips));
    end
`ifdef LBP_TB_MARK_PASSES
    if (cov_osd_marks == 0 || cov_osd_mark_repeat == 0) begin
      fail("MARK writes", "made, some on a set bit", $sformatf("%0d, %0d", cov_osd_marks,
                                                             cov_osd_mark_repeat));
    end
`endif
    if (cov_osd_scan_slots == 0 || cov_osd_scan_local == 0) begin
      fail("SCAN words at CN1", "checked, some with LOCAL set",
           $sformatf("%0d, %0d", cov_osd_scan_slots, cov_osd_scan_local));
    end
    $display("coverage: index writes %0d, KEY words %0d (%0d with bits of D), APPLY bits %0d",
             cov_osd_index, cov_osd_key, cov_osd_key_marks, cov_osd_apply_bits);
    $display("coverage: APPLY flips %0d, SCAN words %0d (%0d local), marks %0d (%0d repeated)",
             cov_osd_apply_flips, cov_osd_scan_slots, cov_osd_scan_local, cov_osd_marks,
             cov_osd_mark_repeat);
  endtask

endmodule
