// ============================================================================
// lbp_host.v : AXI4-Lite registers, job queue and host control
// ============================================================================

module lbp_host (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    host_job_start,
    host_job_id,
    host_job_windows,
    host_job_seed,
    host_job_dump,
    host_cfg_norm_a,
    host_cfg_norm_b,
    host_cfg_flooding,
    host_cfg_legs,
    host_cfg_sol_target,
    host_cfg_gamma_min,
    host_cfg_gamma_max,
    host_cfg_caps,
    host_cfg_osd_enable,
    host_cfg_osd_radius2,
    host_cfg_osd_order,
    host_cfg_osd_max_unsat,
    host_load_start,
    host_load_addr,
    host_load_words,
    host_swap_pending,
    host_job_running,
    ldr_busy,
    ldr_done,
    ldr_error,
    ldr_error_kind,
    ctx_shadow_valid,
    ctx_active_valid,
    ctx_swap_done,
    ing_win_complete,
    ing_win_age,
    ing_in_stall,
    ing_backlog,
    sch_hold_cycle,
    cmt_win_done,
    cmt_win_converged,
    cmt_win_failed,
    cmt_win_legs,
    cmt_win_iters,
    cmt_win_osd,
    cmt_job_done,
    cmt_job_error,
    cmt_job_err_code,
    m_res_tvalid,
    m_res_tready
);

  // The shared include files define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [LBP_REG_ADDR_W-1:0] s_axil_awaddr;
  input wire [LBP_REG_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire irq;

  output wire host_job_start;
  output wire [15:0] host_job_id;
  output wire [15:0] host_job_windows;
  output wire [31:0] host_job_seed;
  output wire host_job_dump;
  output wire [LBP_NORM_A_W-1:0] host_cfg_norm_a;
  output wire [LBP_NORM_B_W-1:0] host_cfg_norm_b;
  output wire host_cfg_flooding;
  output wire [LBP_LEG_W-1:0] host_cfg_legs;
  output wire [LBP_LEG_W-1:0] host_cfg_sol_target;
  output wire [LBP_GAMMA_W-1:0] host_cfg_gamma_min;
  output wire [LBP_GAMMA_W-1:0] host_cfg_gamma_max;
  output wire [LBP_MAX_LEGS*LBP_CAP_W-1:0] host_cfg_caps;
  output wire host_cfg_osd_enable;
  output wire host_cfg_osd_radius2;
  output wire [LBP_OSD_ORDER_W-1:0] host_cfg_osd_order;
  output wire [LBP_DEC_OSD_UNSAT_W-1:0] host_cfg_osd_max_unsat;
  output wire host_load_start;
  output wire [31:0] host_load_addr;
  output wire [19:0] host_load_words;
  output wire host_swap_pending;
  output wire host_job_running;

  input wire ldr_busy;
  input wire ldr_done;
  input wire ldr_error;
  input wire [LBP_LDERR_W-1:0] ldr_error_kind;
  input wire ctx_shadow_valid;
  input wire ctx_active_valid;
  input wire ctx_swap_done;
  input wire ing_win_complete;
  input wire [31:0] ing_win_age;
  input wire ing_in_stall;
  input wire [6:0] ing_backlog;
  input wire sch_hold_cycle;
  input wire cmt_win_done;
  input wire cmt_win_converged;
  input wire cmt_win_failed;
  input wire [LBP_LEG_W-1:0] cmt_win_legs;
  input wire [LBP_ITER_CNT_W-1:0] cmt_win_iters;
  input wire [LBP_OSD_CODE_W-1:0] cmt_win_osd;
  input wire cmt_job_done;
  input wire cmt_job_error;
  input wire [LBP_ERR_CODE_W-1:0] cmt_job_err_code;
  input wire m_res_tvalid;
  input wire m_res_tready;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer INDEX_W = LBP_REG_ADDR_W - 2;
  localparam integer DESC_W = 16 + 16 + 32 + 1;
  localparam integer QUEUE_COUNT_W = 3;

  // Register indices (byte offset / 4)
  localparam [INDEX_W-1:0] IX_ID = LBP_REG_ID[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_BUILD = LBP_REG_BUILD[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_CTRL = LBP_REG_CTRL[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STATUS = LBP_REG_STATUS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_IRQ_STATUS = LBP_REG_IRQ_STATUS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_IRQ_ENABLE = LBP_REG_IRQ_ENABLE[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_ERR_STATUS = LBP_REG_ERR_STATUS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_ERR_FIRST = LBP_REG_ERR_FIRST[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_LOAD_ADDR = LBP_REG_LOAD_ADDR[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_LOAD_WORDS = LBP_REG_LOAD_WORDS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_NORM = LBP_REG_DEC_NORM[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_MODE = LBP_REG_DEC_MODE[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_GAMMA = LBP_REG_DEC_GAMMA[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_OSD = LBP_REG_DEC_OSD[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_CAP0 = LBP_REG_DEC_CAP0[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_CAP1 = LBP_REG_DEC_CAP1[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_CAP2 = LBP_REG_DEC_CAP2[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_DEC_CAP3 = LBP_REG_DEC_CAP3[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_JOB_ID = LBP_REG_JOB_ID[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_JOB_WINS = LBP_REG_JOB_WINS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_JOB_SEED = LBP_REG_JOB_SEED[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_JOB_FLAGS = LBP_REG_JOB_FLAGS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_JOB = LBP_REG_STAT_JOB[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_WINS = LBP_REG_STAT_WINS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_ITERS = LBP_REG_STAT_ITERS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_LEGS = LBP_REG_STAT_LEGS[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_SAT = LBP_REG_STAT_SAT[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_FAIL = LBP_REG_STAT_FAIL[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_LAT = LBP_REG_STAT_LAT[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_HOLD = LBP_REG_STAT_HOLD[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_INST = LBP_REG_STAT_INST[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_OUTST = LBP_REG_STAT_OUTST[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_OSD_RUN = LBP_REG_STAT_OSD_RUN[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_STAT_OSD_SAT = LBP_REG_STAT_OSD_SAT[LBP_REG_ADDR_W-1:2];
  localparam [INDEX_W-1:0] IX_BACKLOG = LBP_REG_BACKLOG[LBP_REG_ADDR_W-1:2];

  // Writable bits
  localparam [31:0] MASK_IRQ = 32'h0000_001F;
  localparam [31:0] MASK_LOAD_ADDR = 32'hFFFF_FFF8;
  localparam [31:0] MASK_LOAD_WORDS = 32'h000F_FFFF;
  localparam [31:0] MASK_DEC_NORM = 32'h0000_0F1F;
  localparam [31:0] MASK_DEC_MODE = 32'h001F_0F01;
  localparam [31:0] MASK_DEC_GAMMA = 32'h0000_FFFF;
  localparam [31:0] MASK_DEC_OSD = 32'h7F1F_0101;
  localparam [31:0] MASK_DEC_CAP = 32'hFFFF_FFFF;
  localparam [31:0] MASK_JOB_ID = 32'h0000_FFFF;
  localparam [31:0] MASK_JOB_WINS = 32'h0000_FFFF;
  localparam [31:0] MASK_JOB_SEED = 32'hFFFF_FFFF;
  localparam [31:0] MASK_JOB_FLAGS = 32'h0000_0001;

  // Reset values
  localparam [31:0] RESET_DEC_NORM = 32'h0000_000C;
  localparam [31:0] RESET_DEC_MODE = 32'h0001_0001;
  localparam [31:0] RESET_DEC_CAP = 32'h1010_1010;

  // Identification
  localparam integer VARS_BLOCKS = LBP_VARS / 64;
  localparam integer CHECKS_BLOCKS = LBP_CHECKS / 64;
  localparam [31:0] BUILD_VALUE = {
    LBP_REVISION, CHECKS_BLOCKS[7:0], VARS_BLOCKS[7:0], LBP_LANES[7:0]
  };

  // Decoder settings limits
  localparam [LBP_LEG_W-1:0] SOL_TARGET_MIN = 5'd1;
  localparam [LBP_LEG_W-1:0] SOL_TARGET_MAX = 5'd16;
  localparam [LBP_CAP_W-1:0] CAP_MIN = 8'd1;
  localparam [LBP_OSD_ORDER_W-1:0] OSD_ORDER_MAX = LBP_OSD_MAX_ORDER[LBP_OSD_ORDER_W-1:0];
  localparam [LBP_DEC_OSD_UNSAT_W-1:0] OSD_UNSAT_MIN = 7'd1;
  localparam [LBP_DEC_OSD_UNSAT_W-1:0] OSD_UNSAT_MAX = LBP_OSD_COLS[LBP_DEC_OSD_UNSAT_W-1:0];

  function [31:0] write_merge;
    input [31:0] old_value;
    input [31:0] data;
    input [31:0] mask;
    begin
      write_merge = (old_value & ~mask) | (data & mask);
    end
  endfunction

  // --------------------------------------------------------------------------
  // AXI4-Lite port
  // --------------------------------------------------------------------------
  wire               wr_fire;
  wire [INDEX_W-1:0] wr_index_q;
  wire [       31:0] wr_data_q;
  wire [       31:0] wr_byte_mask;
  wire [INDEX_W-1:0] rd_index;
  reg  [       31:0] rd_value;

  lbp_host_axil #(
      .ADDR_W(LBP_REG_ADDR_W)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .reg_wr        (wr_fire),
      .reg_wr_index  (wr_index_q),
      .reg_wr_data   (wr_data_q),
      .reg_wr_mask   (wr_byte_mask),
      .reg_rd_index  (rd_index),
      .reg_rd_value  (rd_value)
  );

  // Write decode
  wire wr_ctrl;
  wire wr_irq_status;
  wire wr_irq_enable;
  wire wr_err_status;
  wire wr_load_addr;
  wire wr_load_words;
  wire wr_dec_norm;
  wire wr_dec_mode;
  wire wr_dec_gamma;
  wire wr_dec_osd;
  wire wr_dec_cap0;
  wire wr_dec_cap1;
  wire wr_dec_cap2;
  wire wr_dec_cap3;
  wire wr_job_id;
  wire wr_job_wins;
  wire wr_job_seed;
  wire wr_job_flags;

  assign wr_ctrl       = wr_fire & (wr_index_q == IX_CTRL) & wr_byte_mask[0];
  assign wr_irq_status = wr_fire & (wr_index_q == IX_IRQ_STATUS);
  assign wr_irq_enable = wr_fire & (wr_index_q == IX_IRQ_ENABLE);
  assign wr_err_status = wr_fire & (wr_index_q == IX_ERR_STATUS);
  assign wr_load_addr  = wr_fire & (wr_index_q == IX_LOAD_ADDR);
  assign wr_load_words = wr_fire & (wr_index_q == IX_LOAD_WORDS);
  assign wr_dec_norm   = wr_fire & (wr_index_q == IX_DEC_NORM);
  assign wr_dec_mode   = wr_fire & (wr_index_q == IX_DEC_MODE);
  assign wr_dec_gamma  = wr_fire & (wr_index_q == IX_DEC_GAMMA);
  assign wr_dec_osd    = wr_fire & (wr_index_q == IX_DEC_OSD);
  assign wr_dec_cap0   = wr_fire & (wr_index_q == IX_DEC_CAP0);
  assign wr_dec_cap1   = wr_fire & (wr_index_q == IX_DEC_CAP1);
  assign wr_dec_cap2   = wr_fire & (wr_index_q == IX_DEC_CAP2);
  assign wr_dec_cap3   = wr_fire & (wr_index_q == IX_DEC_CAP3);
  assign wr_job_id     = wr_fire & (wr_index_q == IX_JOB_ID);
  assign wr_job_wins   = wr_fire & (wr_index_q == IX_JOB_WINS);
  assign wr_job_seed   = wr_fire & (wr_index_q == IX_JOB_SEED);
  assign wr_job_flags  = wr_fire & (wr_index_q == IX_JOB_FLAGS);

  // --------------------------------------------------------------------------
  // Read-write registers
  // --------------------------------------------------------------------------
  reg [31:0] reg_irq_enable_q;
  reg [31:0] reg_load_addr_q;
  reg [31:0] reg_load_words_q;
  reg [31:0] reg_dec_norm_q;
  reg [31:0] reg_dec_mode_q;
  reg [31:0] reg_dec_gamma_q;
  reg [31:0] reg_dec_osd_q;
  reg [31:0] reg_dec_cap0_q;
  reg [31:0] reg_dec_cap1_q;
  reg [31:0] reg_dec_cap2_q;
  reg [31:0] reg_dec_cap3_q;
  reg [31:0] reg_job_id_q;
  reg [31:0] reg_job_wins_q;
  reg [31:0] reg_job_seed_q;
  reg [31:0] reg_job_flags_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_enable_q <= 32'd0;
      reg_load_addr_q  <= 32'd0;
      reg_load_words_q <= 32'd0;
      reg_dec_norm_q   <= RESET_DEC_NORM;
      reg_dec_mode_q   <= RESET_DEC_MODE;
      reg_dec_gamma_q  <= 32'd0;
      reg_dec_osd_q    <= LBP_DEC_OSD_RESET;
      reg_dec_cap0_q   <= RESET_DEC_CAP;
      reg_dec_cap1_q   <= RESET_DEC_CAP;
      reg_dec_cap2_q   <= RESET_DEC_CAP;
      reg_dec_cap3_q   <= RESET_DEC_CAP;
      reg_job_id_q     <= 32'd0;
      reg_job_wins_q   <= 32'd0;
      reg_job_seed_q   <= 32'd0;
      reg_job_flags_q  <= 32'd0;
    end else begin
      if (wr_irq_enable) begin
        reg_irq_enable_q <= write_merge(reg_irq_enable_q, wr_data_q, wr_byte_mask & MASK_IRQ);
      end
      if (wr_load_addr) begin
        reg_load_addr_q <= write_merge(reg_load_addr_q, wr_data_q, wr_byte_mask & MASK_LOAD_ADDR);
      end
      if (wr_load_words) begin
        reg_load_words_q <=
            write_merge(reg_load_words_q, wr_data_q, wr_byte_mask & MASK_LOAD_WORDS);
      end
      if (wr_dec_norm) begin
        reg_dec_norm_q <= write_merge(reg_dec_norm_q, wr_data_q, wr_byte_mask & MASK_DEC_NORM);
      end
      if (wr_dec_mode) begin
        reg_dec_mode_q <= write_merge(reg_dec_mode_q, wr_data_q, wr_byte_mask & MASK_DEC_MODE);
      end
      if (wr_dec_gamma) begin
        reg_dec_gamma_q <= write_merge(reg_dec_gamma_q, wr_data_q, wr_byte_mask & MASK_DEC_GAMMA);
      end
      if (wr_dec_osd) begin
        reg_dec_osd_q <= write_merge(reg_dec_osd_q, wr_data_q, wr_byte_mask & MASK_DEC_OSD);
      end
      if (wr_dec_cap0) begin
        reg_dec_cap0_q <= write_merge(reg_dec_cap0_q, wr_data_q, wr_byte_mask & MASK_DEC_CAP);
      end
      if (wr_dec_cap1) begin
        reg_dec_cap1_q <= write_merge(reg_dec_cap1_q, wr_data_q, wr_byte_mask & MASK_DEC_CAP);
      end
      if (wr_dec_cap2) begin
        reg_dec_cap2_q <= write_merge(reg_dec_cap2_q, wr_data_q, wr_byte_mask & MASK_DEC_CAP);
      end
      if (wr_dec_cap3) begin
        reg_dec_cap3_q <= write_merge(reg_dec_cap3_q, wr_data_q, wr_byte_mask & MASK_DEC_CAP);
      end
      if (wr_job_id) begin
        reg_job_id_q <= write_merge(reg_job_id_q, wr_data_q, wr_byte_mask & MASK_JOB_ID);
      end
      if (wr_job_wins) begin
        reg_job_wins_q <= write_merge(reg_job_wins_q, wr_data_q, wr_byte_mask & MASK_JOB_WINS);
      end
      if (wr_job_seed) begin
        reg_job_seed_q <= write_merge(reg_job_seed_q, wr_data_q, wr_byte_mask & MASK_JOB_SEED);
      end
      if (wr_job_flags) begin
        reg_job_flags_q <= write_merge(reg_job_flags_q, wr_data_q, wr_byte_mask & MASK_JOB_FLAGS);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job state
  // --------------------------------------------------------------------------
  reg                      job_running_q;
  reg                      job_error_q;
  reg                      job_end1_q;
  reg                      job_end2_q;
  reg                      job_end_error1_q;
  reg                      job_end_error2_q;
  wire                     job_ending;
  wire                     job_end;
  wire                     job_count;
  wire                     job_error_event;

  // Load and swap state
  reg                      load_running_q;
  reg                      swap_pending_q;
  wire                     load_busy;

  // Job queue
  wire                     queue_in_valid;
  wire                     queue_in_ready;
  wire [       DESC_W-1:0] queue_in_data;
  wire                     queue_out_valid;
  wire                     queue_pop;
  wire [       DESC_W-1:0] queue_out_data;
  wire [QUEUE_COUNT_W-1:0] queue_count;

  // --------------------------------------------------------------------------
  // CTRL requests, taken in the order LOAD, SWAP, PUSH
  // --------------------------------------------------------------------------
  wire                     load_req;
  wire                     load_reject;
  wire                     load_accept;
  wire                     swap_req;
  wire                     swap_reject;
  wire                     swap_accept;
  wire                     push_req;
  wire                     push_bad;
  wire                     push_full;

  assign load_busy = load_running_q | ldr_busy;

  assign load_req = wr_ctrl & wr_data_q[LBP_CTRL_LOAD];
  assign load_reject = load_req & (load_busy | swap_pending_q);
  assign load_accept = load_req & ~load_reject;

  // A load accepted in the same write invalidates the shadow first
  assign swap_req = wr_ctrl & wr_data_q[LBP_CTRL_SWAP];
  assign swap_reject = swap_req & (~ctx_shadow_valid | load_busy | load_accept | swap_pending_q);
  assign swap_accept = swap_req & ~swap_reject;

  // A job start in the same cycle pops first, so a full queue takes the push
  assign push_req = wr_ctrl & wr_data_q[LBP_CTRL_PUSH];
  assign push_bad = push_req & ((reg_job_wins_q[15:0] == 16'd0) | ~ctx_active_valid);
  assign push_full = push_req & ~queue_in_ready;

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------
  assign queue_in_valid = push_req & ~push_bad & queue_in_ready;
  assign queue_in_data = {
    reg_job_flags_q[0], reg_job_seed_q, reg_job_wins_q[15:0], reg_job_id_q[15:0]
  };

  // A job starts when none runs, the active context is valid and no swap
  // waits, so a swap that changes the geometry is never starved by jobs.
  assign queue_pop = queue_out_valid & ~job_running_q & ctx_active_valid & ~swap_pending_q;

  lbp_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(LBP_QUEUE_DEPTH)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_in_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  // --------------------------------------------------------------------------
  // Job start and decoder settings
  // --------------------------------------------------------------------------
  reg                                  job_start_q;
  reg     [                      15:0] job_id_q;
  reg     [                      15:0] job_wins_q;
  reg     [                      31:0] job_seed_q;
  reg                                  job_dump_q;
  reg     [          LBP_NORM_A_W-1:0] cfg_norm_a_q;
  reg     [          LBP_NORM_B_W-1:0] cfg_norm_b_q;
  reg                                  cfg_flooding_q;
  reg     [             LBP_LEG_W-1:0] cfg_legs_q;
  reg     [             LBP_LEG_W-1:0] cfg_sol_target_q;
  reg     [           LBP_GAMMA_W-1:0] cfg_gamma_min_q;
  reg     [           LBP_GAMMA_W-1:0] cfg_gamma_max_q;
  reg     [LBP_MAX_LEGS*LBP_CAP_W-1:0] cfg_caps_q;
  reg                                  cfg_osd_enable_q;
  reg                                  cfg_osd_radius2_q;
  reg     [       LBP_OSD_ORDER_W-1:0] cfg_osd_order_q;
  reg     [   LBP_DEC_OSD_UNSAT_W-1:0] cfg_osd_max_unsat_q;
  reg     [             LBP_LEG_W-1:0] sol_target;
  reg     [       LBP_OSD_ORDER_W-1:0] osd_order;
  reg     [   LBP_DEC_OSD_UNSAT_W-1:0] osd_max_unsat;
  reg     [LBP_MAX_LEGS*LBP_CAP_W-1:0] caps;
  wire    [LBP_MAX_LEGS*LBP_CAP_W-1:0] caps_raw;
  integer                              leg;

  assign caps_raw = {reg_dec_cap3_q, reg_dec_cap2_q, reg_dec_cap1_q, reg_dec_cap0_q};

  // A cap of 0 counts as 1, SOL_TARGET is held to 1 .. 16
  always @(*) begin
    for (leg = 0; leg < LBP_MAX_LEGS; leg = leg + 1) begin
      caps[leg*LBP_CAP_W+:LBP_CAP_W] = (caps_raw[leg*LBP_CAP_W+:LBP_CAP_W] == {LBP_CAP_W{1'b0}}) ?
          CAP_MIN : caps_raw[leg*LBP_CAP_W+:LBP_CAP_W];
    end
    sol_target = reg_dec_mode_q[20:16];
    if (sol_target == {LBP_LEG_W{1'b0}}) begin
      sol_target = SOL_TARGET_MIN;
    end else if (sol_target > SOL_TARGET_MAX) begin
      sol_target = SOL_TARGET_MAX;
    end
  end

  // CS_ORDER is held to 0 .. 16 and MAX_UNSAT to 1 .. 64
  always @(*) begin
    osd_order = reg_dec_osd_q[LBP_DEC_OSD_ORDER_LSB+:LBP_OSD_ORDER_W];
    if (osd_order > OSD_ORDER_MAX) begin
      osd_order = OSD_ORDER_MAX;
    end
    osd_max_unsat = reg_dec_osd_q[LBP_DEC_OSD_UNSAT_LSB+:LBP_DEC_OSD_UNSAT_W];
    if (osd_max_unsat == {LBP_DEC_OSD_UNSAT_W{1'b0}}) begin
      osd_max_unsat = OSD_UNSAT_MIN;
    end else if (osd_max_unsat > OSD_UNSAT_MAX) begin
      osd_max_unsat = OSD_UNSAT_MAX;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_start_q         <= 1'b0;
      job_id_q            <= 16'd0;
      job_wins_q          <= 16'd0;
      job_seed_q          <= 32'd0;
      job_dump_q          <= 1'b0;
      cfg_norm_a_q        <= {LBP_NORM_A_W{1'b0}};
      cfg_norm_b_q        <= {LBP_NORM_B_W{1'b0}};
      cfg_flooding_q      <= 1'b0;
      cfg_legs_q          <= {LBP_LEG_W{1'b0}};
      cfg_sol_target_q    <= {LBP_LEG_W{1'b0}};
      cfg_gamma_min_q     <= {LBP_GAMMA_W{1'b0}};
      cfg_gamma_max_q     <= {LBP_GAMMA_W{1'b0}};
      cfg_caps_q          <= {(LBP_MAX_LEGS * LBP_CAP_W) {1'b0}};
      cfg_osd_enable_q    <= 1'b0;
      cfg_osd_radius2_q   <= 1'b0;
      cfg_osd_order_q     <= {LBP_OSD_ORDER_W{1'b0}};
      cfg_osd_max_unsat_q <= OSD_UNSAT_MIN;
    end else begin
      job_start_q <= queue_pop;
      if (queue_pop) begin
        job_id_q            <= queue_out_data[15:0];
        job_wins_q          <= queue_out_data[31:16];
        job_seed_q          <= queue_out_data[63:32];
        job_dump_q          <= queue_out_data[64];
        cfg_norm_a_q        <= reg_dec_norm_q[4:0];
        cfg_norm_b_q        <= reg_dec_norm_q[11:8];
        cfg_flooding_q      <= reg_dec_mode_q[0];
        cfg_legs_q          <= {1'b0, reg_dec_mode_q[11:8]} + 5'd1;
        cfg_sol_target_q    <= sol_target;
        cfg_gamma_min_q     <= reg_dec_gamma_q[7:0];
        cfg_gamma_max_q     <= reg_dec_gamma_q[15:8];
        cfg_caps_q          <= caps;
        cfg_osd_enable_q    <= reg_dec_osd_q[LBP_DEC_OSD_ENABLE];
        cfg_osd_radius2_q   <= reg_dec_osd_q[LBP_DEC_OSD_RADIUS_M1];
        cfg_osd_order_q     <= osd_order;
        cfg_osd_max_unsat_q <= osd_max_unsat;
      end
    end
  end

  assign host_job_start         = job_start_q;
  assign host_job_id            = job_id_q;
  assign host_job_windows       = job_wins_q;
  assign host_job_seed          = job_seed_q;
  assign host_job_dump          = job_dump_q;
  assign host_cfg_norm_a        = cfg_norm_a_q;
  assign host_cfg_norm_b        = cfg_norm_b_q;
  assign host_cfg_flooding      = cfg_flooding_q;
  assign host_cfg_legs          = cfg_legs_q;
  assign host_cfg_sol_target    = cfg_sol_target_q;
  assign host_cfg_gamma_min     = cfg_gamma_min_q;
  assign host_cfg_gamma_max     = cfg_gamma_max_q;
  assign host_cfg_caps          = cfg_caps_q;
  assign host_cfg_osd_enable    = cfg_osd_enable_q;
  assign host_cfg_osd_radius2   = cfg_osd_radius2_q;
  assign host_cfg_osd_order     = cfg_osd_order_q;
  assign host_cfg_osd_max_unsat = cfg_osd_max_unsat_q;

  // --------------------------------------------------------------------------
  // Job end
  // --------------------------------------------------------------------------
  // The end is taken two cycles after cmt_job_done, when the latency of the
  // last window has reached the statistics. JOB_ACTIVE stays set until then.
  assign job_ending             = job_end1_q | job_end2_q;
  assign job_end                = cmt_job_done & job_running_q & ~job_ending;
  assign job_count              = job_running_q & ~job_ending;

  // The commit unit holds its error flag until the next job end
  assign job_error_event        = cmt_job_done & cmt_job_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_running_q    <= 1'b0;
      job_error_q      <= 1'b0;
      job_end1_q       <= 1'b0;
      job_end2_q       <= 1'b0;
      job_end_error1_q <= 1'b0;
      job_end_error2_q <= 1'b0;
    end else begin
      job_end1_q       <= job_end;
      job_end2_q       <= job_end1_q;
      job_end_error1_q <= job_error_q | job_error_event;
      job_end_error2_q <= job_end_error1_q;
      if (queue_pop) begin
        job_running_q <= 1'b1;
        job_error_q   <= 1'b0;
      end else begin
        if (job_end2_q) begin
          job_running_q <= 1'b0;
        end
        if (job_count && job_error_event) begin
          job_error_q <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  wire [15:0] stat_job;
  wire [31:0] stat_windows;
  wire [31:0] stat_iters;
  wire [31:0] stat_legs;
  wire [31:0] stat_sat;
  wire [31:0] stat_fail;
  wire [31:0] stat_latency;
  wire [31:0] stat_holds;
  wire [31:0] stat_in_stall;
  wire [31:0] stat_out_stall;
  wire [31:0] stat_osd_run;
  wire [31:0] stat_osd_sat;
  wire        cmt_out_stall;

  assign cmt_out_stall = m_res_tvalid & ~m_res_tready;

  lbp_host_stats u_stats (
      .clk              (clk),
      .rst_n            (rst_n),
      .stat_clear       (queue_pop),
      .stat_count       (job_count),
      .stat_latch       (job_end2_q),
      .stat_job_id      (job_id_q),
      .ing_win_complete (ing_win_complete),
      .ing_win_age      (ing_win_age),
      .ing_in_stall     (ing_in_stall),
      .sch_hold_cycle   (sch_hold_cycle),
      .cmt_win_done     (cmt_win_done),
      .cmt_win_converged(cmt_win_converged),
      .cmt_win_failed   (cmt_win_failed),
      .cmt_win_legs     (cmt_win_legs),
      .cmt_win_iters    (cmt_win_iters),
      .cmt_win_osd      (cmt_win_osd),
      .cmt_out_stall    (cmt_out_stall),
      .stat_job         (stat_job),
      .stat_windows     (stat_windows),
      .stat_iters       (stat_iters),
      .stat_legs        (stat_legs),
      .stat_sat         (stat_sat),
      .stat_fail        (stat_fail),
      .stat_latency     (stat_latency),
      .stat_holds       (stat_holds),
      .stat_in_stall    (stat_in_stall),
      .stat_out_stall   (stat_out_stall),
      .stat_osd_run     (stat_osd_run),
      .stat_osd_sat     (stat_osd_sat)
  );

  // --------------------------------------------------------------------------
  // Loads and swaps
  // --------------------------------------------------------------------------
  reg        load_start_q;
  reg [31:0] load_addr_q;
  reg [19:0] load_words_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_running_q <= 1'b0;
      load_start_q   <= 1'b0;
      load_addr_q    <= 32'd0;
      load_words_q   <= 20'd0;
      swap_pending_q <= 1'b0;
    end else begin
      load_start_q <= load_accept;
      if (load_accept) begin
        load_running_q <= 1'b1;
        load_addr_q    <= reg_load_addr_q;
        load_words_q   <= reg_load_words_q[19:0];
      end else if (ldr_done || ldr_error) begin
        load_running_q <= 1'b0;
      end
      if (swap_accept) begin
        swap_pending_q <= 1'b1;
      end else if (ctx_swap_done) begin
        swap_pending_q <= 1'b0;
      end
    end
  end

  assign host_load_start = load_start_q;
  assign host_load_addr = load_addr_q;
  assign host_load_words = load_words_q;

  // The users form the swap request, which waits for the end of the
  // running job when the swap changes the geometry
  assign host_swap_pending = swap_pending_q;
  assign host_job_running = job_running_q;

  // --------------------------------------------------------------------------
  // Interrupts and errors
  // --------------------------------------------------------------------------
  reg  [ LBP_IRQ_W-1:0] irq_event;
  wire [ LBP_IRQ_W-1:0] irq_clear;
  wire [ LBP_IRQ_W-1:0] irq_enable_mask;
  wire [ LBP_IRQ_W-1:0] irq_enable_next;
  wire [ LBP_IRQ_W-1:0] irq_status;
  reg  [LBP_ERRS_W-1:0] err_event;
  wire [LBP_ERRS_W-1:0] err_clear;
  wire [LBP_ERRS_W-1:0] err_status;
  wire [           3:0] err_first;

  always @(*) begin
    irq_event = {LBP_IRQ_W{1'b0}};
    irq_event[LBP_IRQ_JOB_DONE] = job_end2_q;
    irq_event[LBP_IRQ_JOB_ERROR] = job_end2_q & job_end_error2_q;
    irq_event[LBP_IRQ_LOAD_DONE] = ldr_done;
    irq_event[LBP_IRQ_LOAD_ERR] = ldr_error;
    irq_event[LBP_IRQ_SWAP_DONE] = ctx_swap_done;

    err_event = {LBP_ERRS_W{1'b0}};
    err_event[LBP_ERRS_CONFLICT] = job_count & job_error_event & (cmt_job_err_code == LBP_JOB_CONFLICT);
    err_event[LBP_ERRS_WATCHDOG] = job_count & job_error_event & (cmt_job_err_code == LBP_JOB_WATCHDOG);
    err_event[LBP_ERRS_FRAMING] = job_count & job_error_event & (cmt_job_err_code == LBP_JOB_FRAMING);
    err_event[LBP_ERRS_Q_FULL] = push_full;
    err_event[LBP_ERRS_BAD_DESC] = push_bad;
    err_event[LBP_ERRS_HEADER] = ldr_error & (ldr_error_kind == LBP_LDERR_HEADER);
    err_event[LBP_ERRS_PRIOR] = ldr_error & (ldr_error_kind == LBP_LDERR_PRIOR);
    err_event[LBP_ERRS_CRC] = ldr_error & (ldr_error_kind == LBP_LDERR_CRC);
    err_event[LBP_ERRS_RRESP] = ldr_error & (ldr_error_kind == LBP_LDERR_RRESP);
    err_event[LBP_ERRS_SWAP_REJ] = swap_reject;
    err_event[LBP_ERRS_LOAD_REJ] = load_reject;
  end

  assign irq_clear = {LBP_IRQ_W{wr_irq_status}} & wr_data_q[LBP_IRQ_W-1:0] &
      wr_byte_mask[LBP_IRQ_W-1:0];
  assign irq_enable_mask = {LBP_IRQ_W{wr_irq_enable}} & wr_byte_mask[LBP_IRQ_W-1:0];
  assign irq_enable_next = (reg_irq_enable_q[LBP_IRQ_W-1:0] & ~irq_enable_mask) |
      (wr_data_q[LBP_IRQ_W-1:0] & irq_enable_mask);
  assign err_clear = {LBP_ERRS_W{wr_err_status}} & wr_data_q[LBP_ERRS_W-1:0] &
      wr_byte_mask[LBP_ERRS_W-1:0];

  lbp_host_status #(
      .IRQ_W (LBP_IRQ_W),
      .ERRS_W(LBP_ERRS_W)
  ) u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .irq_event      (irq_event),
      .irq_clear      (irq_clear),
      .irq_enable_next(irq_enable_next),
      .irq_status     (irq_status),
      .irq            (irq),
      .err_event      (err_event),
      .err_clear      (err_clear),
      .err_status     (err_status),
      .err_first      (err_first)
  );

  // --------------------------------------------------------------------------
  // Register read
  // --------------------------------------------------------------------------
  always @(*) begin
    case (rd_index)
      IX_ID:           rd_value = LBP_ID_VALUE;
      IX_BUILD:        rd_value = BUILD_VALUE;
      IX_STATUS: begin
        rd_value = {
          24'd0,
          queue_count,
          swap_pending_q,
          ctx_active_valid,
          ctx_shadow_valid & ~load_busy,
          load_busy,
          job_running_q
        };
      end
      IX_IRQ_STATUS:   rd_value = {{(32 - LBP_IRQ_W) {1'b0}}, irq_status};
      IX_IRQ_ENABLE:   rd_value = reg_irq_enable_q;
      IX_ERR_STATUS:   rd_value = {{(32 - LBP_ERRS_W) {1'b0}}, err_status};
      IX_ERR_FIRST:    rd_value = {28'd0, err_first};
      IX_LOAD_ADDR:    rd_value = reg_load_addr_q;
      IX_LOAD_WORDS:   rd_value = reg_load_words_q;
      IX_DEC_NORM:     rd_value = reg_dec_norm_q;
      IX_DEC_MODE:     rd_value = reg_dec_mode_q;
      IX_DEC_GAMMA:    rd_value = reg_dec_gamma_q;
      IX_DEC_OSD:      rd_value = reg_dec_osd_q;
      IX_DEC_CAP0:     rd_value = reg_dec_cap0_q;
      IX_DEC_CAP1:     rd_value = reg_dec_cap1_q;
      IX_DEC_CAP2:     rd_value = reg_dec_cap2_q;
      IX_DEC_CAP3:     rd_value = reg_dec_cap3_q;
      IX_JOB_ID:       rd_value = reg_job_id_q;
      IX_JOB_WINS:     rd_value = reg_job_wins_q;
      IX_JOB_SEED:     rd_value = reg_job_seed_q;
      IX_JOB_FLAGS:    rd_value = reg_job_flags_q;
      IX_STAT_JOB:     rd_value = {16'd0, stat_job};
      IX_STAT_WINS:    rd_value = stat_windows;
      IX_STAT_ITERS:   rd_value = stat_iters;
      IX_STAT_LEGS:    rd_value = stat_legs;
      IX_STAT_SAT:     rd_value = stat_sat;
      IX_STAT_FAIL:    rd_value = stat_fail;
      IX_STAT_LAT:     rd_value = stat_latency;
      IX_STAT_HOLD:    rd_value = stat_holds;
      IX_STAT_INST:    rd_value = stat_in_stall;
      IX_STAT_OUTST:   rd_value = stat_out_stall;
      IX_STAT_OSD_RUN: rd_value = stat_osd_run;
      IX_STAT_OSD_SAT: rd_value = stat_osd_sat;
      IX_BACKLOG:      rd_value = {25'd0, ing_backlog};
      default:         rd_value = 32'd0;
    endcase
  end

endmodule
