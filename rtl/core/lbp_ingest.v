// ============================================================================
// lbp_ingest.v : syndrome ingest and window builder
// ============================================================================

module lbp_ingest (
    clk,
    rst_n,
    s_syn_tvalid,
    s_syn_tready,
    s_syn_tdata,
    s_syn_tuser,
    s_syn_tlast,
    host_job_start,
    host_job_windows,
    ctx_r_d,
    ctx_w,
    ctx_c,
    leg_take_ready,
    leg_take_error,
    host_swap_pending,
    host_job_running,
    ctx_geom_match,
    cmt_win_release,
    cmt_fold_apply,
    chk_fold,
    cmt_job_done,
    cmt_job_error,
    ing_win_ready,
    ing_win_index,
    ing_win_last,
    ing_win_error,
    ing_syndrome,
    ing_win_complete,
    ing_win_age,
    ing_in_stall,
    ing_backlog
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Widths and encodings
  // ==========================================================================
  localparam integer WORD_W = 64;
  localparam integer SHIFT_W = 6;
  localparam integer RING_AW = 6;
  localparam integer PTR_W = RING_AW + 1;
  localparam integer WIN_W = 16;
  localparam integer RD_W = 11;
  localparam integer ROUND_W = 8;
  localparam integer BEAT_W = RD_W - SHIFT_W;
  localparam integer OFFSET_W = LBP_CHECK_W + 1;
  localparam integer WORD_IDX_W = OFFSET_W - SHIFT_W;
  localparam integer BUFFERS = 2;
  localparam integer STAMP_W = 32;

  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [STAMP_W-1:0] STAMP_ONE = 1;
  localparam [PTR_W-1:0] RING_FULL = {1'b1, {RING_AW{1'b0}}};
  localparam [WIN_W-1:0] WIN_ONE = 1;
  localparam [WIN_W:0] WIN_TWO = 2;
  localparam [ROUND_W-1:0] ROUND_ONE = 1;
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [RD_W-1:0] RD_ONE = 1;
  localparam [OFFSET_W-1:0] OFFSET_BEAT = {
    {(OFFSET_W - SHIFT_W - 1) {1'b0}}, 1'b1, {SHIFT_W{1'b0}}
  };

  // Window buffer states
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILL = 2'd1;
  localparam [1:0] BUF_FULL = 2'd2;
  localparam [1:0] BUF_TAKEN = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire s_syn_tvalid;
  output wire s_syn_tready;
  input wire [WORD_W-1:0] s_syn_tdata;
  input wire s_syn_tuser;
  input wire s_syn_tlast;
  input wire host_job_start;
  input wire [WIN_W-1:0] host_job_windows;
  input wire [RD_W-1:0] ctx_r_d;
  input wire [ROUND_W-1:0] ctx_w;
  input wire [ROUND_W-1:0] ctx_c;
  input wire leg_take_ready;
  input wire leg_take_error;
  input wire host_swap_pending;
  input wire host_job_running;
  input wire ctx_geom_match;
  input wire cmt_win_release;
  input wire cmt_fold_apply;
  input wire [LBP_CHECKS-1:0] chk_fold;
  input wire cmt_job_done;
  input wire cmt_job_error;
  output wire ing_win_ready;
  output wire [WIN_W-1:0] ing_win_index;
  output wire ing_win_last;
  output wire ing_win_error;
  output wire [LBP_CHECKS-1:0] ing_syndrome;
  output wire ing_win_complete;
  output wire [STAMP_W-1:0] ing_win_age;
  output wire ing_in_stall;
  output wire [PTR_W-1:0] ing_backlog;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Ring
  reg  [         PTR_W-1:0] ing_wr_ptr_q;
  reg  [         PTR_W-1:0] ing_tail_q;
  reg  [         PTR_W-1:0] ing_tail_next;
  reg                       ing_ring_full_q;
  reg  [LBP_RING_BEATS-1:0] ing_ring_user_q;
  reg  [LBP_RING_BEATS-1:0] ing_ring_last_q;
  reg                       ing_discard_q;
  reg                       ing_in_stall_q;
  wire                      ing_accept;
  wire [         PTR_W-1:0] ing_wr_ptr_next;
  wire [         PTR_W-1:0] ing_count_next;
  wire                      ing_tail_avail;
  wire                      ing_tail_user;
  wire                      ing_discard_step;
  wire                      ing_discard_stop;
  wire [        WORD_W-1:0] ing_ring_data_aw;

  // Acceptance cycle of every beat in the ring
  reg  [       STAMP_W-1:0] ing_cycle_q;
  wire [       STAMP_W-1:0] ing_stamp_aw;

  // Job
  reg                       ing_job_active_q;
  reg  [         WIN_W-1:0] ing_job_last_win_q;
  reg  [      OFFSET_W-1:0] ing_job_r_d_q;
  reg  [       ROUND_W-1:0] ing_job_w_last_q;
  reg  [       ROUND_W-1:0] ing_job_c_q;
  reg  [        BEAT_W-1:0] ing_job_beat_last_q;
  reg  [        WORD_W-1:0] ing_job_tail_mask_q;
  reg                       ing_job_frame_err_q;
  wire                      ing_job_reset;
  wire [          RD_W-1:0] ing_start_r_d_m1;

  // Reader (RR stage)
  reg                       ing_rd_fresh_q;
  reg  [         PTR_W-1:0] ing_rd_ptr_q;
  reg  [         PTR_W-1:0] ing_rd_next_base_q;
  reg  [         WIN_W-1:0] ing_rd_win_q;
  reg  [       ROUND_W-1:0] ing_rd_round_q;
  reg  [        BEAT_W-1:0] ing_rd_beat_q;
  reg  [      OFFSET_W-1:0] ing_rd_round_bit_q;
  reg  [      OFFSET_W-1:0] ing_rd_bit_q;
  reg                       ing_complete_q;
  wire                      ing_rd_avail_rr;
  wire                      ing_rd_buf_open_rr;
  wire                      ing_rd_go_rr;
  wire                      ing_user_rr;
  wire                      ing_last_rr;
  wire                      ing_beat_last_rr;
  wire                      ing_round_commit_rr;
  wire                      ing_win_end_rr;
  wire                      ing_job_end_rr;
  wire                      ing_frame_err_rr;
  wire                      ing_keep_rr;
  wire [         PTR_W-1:0] ing_rd_ptr_inc_rr;
  wire [         PTR_W-1:0] ing_next_base_rr;
  wire [         PTR_W-1:0] ing_rd_ptr_new_rr;
  wire [      OFFSET_W-1:0] ing_round_bit_new_rr;

  // Assembly write (AW stage)
  reg                       ing_write_aw;
  reg                       ing_end_aw;
  reg                       ing_err_aw;
  reg                       ing_buf_aw;
  reg  [    WORD_IDX_W-1:0] ing_word_aw;
  wire                      ing_wr_valid_aw;
  reg  [       SHIFT_W-1:0] ing_shift_aw;
  reg  [        WORD_W-1:0] ing_mask_aw;

  // Window buffers
  wire [     2*BUFFERS-1:0] ing_buf_state;
  wire [     2*BUFFERS-1:0] ing_start_state;
  wire [               1:0] ing_head_state;
  wire [               1:0] ing_other_state;
  wire [               1:0] ing_rd_state_rr;
  wire [       BUFFERS-1:0] ing_end_hit;
  wire [       BUFFERS-1:0] ing_take_hit;
  wire [       BUFFERS-1:0] ing_release_hit;
  wire [       BUFFERS-1:0] ing_buf_err;
  reg                       ing_head_q;
  reg  [         WIN_W-1:0] ing_head_win_q;
  wire                      ing_other;
  wire [           WIN_W:0] ing_head_win_plus2;
  wire                      ing_reassign;
  wire                      ing_fold_valid;
  wire [       BUFFERS-1:0] ing_win_clear;
  wire                      host_swap_req;
  wire                      leg_win_take;
  genvar buf_index;

  // ==========================================================================
  // Stream slave and ring
  // ==========================================================================
  // TREADY is gated by the synchronized reset itself so that the first
  // cycle after release already accepts a beat, as the reset rules require.
  assign s_syn_tready    = rst_n & ~ing_ring_full_q;
  assign ing_accept      = s_syn_tvalid & s_syn_tready;
  assign ing_in_stall    = ing_in_stall_q;
  assign ing_wr_ptr_next = ing_wr_ptr_q + {{(PTR_W - 1) {1'b0}}, ing_accept};
  assign ing_count_next  = ing_wr_ptr_next - ing_tail_next;
  assign ing_backlog     = ing_wr_ptr_q - ing_tail_q;

  lbp_ram_2p #(
      .WIDTH(WORD_W),
      .DEPTH(LBP_RING_BEATS)
  ) u_ring (
      .clk    (clk),
      .rd_en  (ing_rd_go_rr),
      .rd_addr(ing_rd_ptr_q[RING_AW-1:0]),
      .rd_data(ing_ring_data_aw),
      .wr_en  (ing_accept),
      .wr_addr(ing_wr_ptr_q[RING_AW-1:0]),
      .wr_data(s_syn_tdata)
  );

  // The window latency starts at the port, and a beat can wait in the ring
  // for a long time, so every beat keeps the cycle of its acceptance.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cycle_q <= {STAMP_W{1'b0}};
    end else begin
      ing_cycle_q <= ing_cycle_q + STAMP_ONE;
    end
  end

  lbp_ram_2p #(
      .WIDTH(STAMP_W),
      .DEPTH(LBP_RING_BEATS)
  ) u_stamps (
      .clk    (clk),
      .rd_en  (ing_rd_go_rr),
      .rd_addr(ing_rd_ptr_q[RING_AW-1:0]),
      .rd_data(ing_stamp_aw),
      .wr_en  (ing_accept),
      .wr_addr(ing_wr_ptr_q[RING_AW-1:0]),
      .wr_data(ing_cycle_q)
  );

  // Beat flags
  always @(posedge clk) begin
    if (ing_accept) begin
      ing_ring_user_q[ing_wr_ptr_q[RING_AW-1:0]] <= s_syn_tuser;
      ing_ring_last_q[ing_wr_ptr_q[RING_AW-1:0]] <= s_syn_tlast;
    end
  end

  // Discard after an error
  // The beat at the tail is dropped unless it carries TUSER, which stops
  // the discard and stays as the first beat of the next job.
  assign ing_tail_avail   = ing_tail_q != ing_wr_ptr_q;
  assign ing_tail_user    = ing_ring_user_q[ing_tail_q[RING_AW-1:0]];
  assign ing_discard_step = ing_discard_q & ing_tail_avail & ~ing_tail_user;
  assign ing_discard_stop = ing_discard_q & ing_tail_avail & ing_tail_user;

  // Release point
  // A faulty beat is dropped with its job, except a TUSER beat that came
  // after the first, which starts the next job. The first beat of a job
  // carries TUSER as well, so the discard would stop on it.
  always @(*) begin
    if (ing_rd_go_rr && ing_frame_err_rr) begin
      ing_tail_next = ing_keep_rr ? ing_rd_ptr_q : ing_rd_ptr_inc_rr;
    end else if (ing_rd_go_rr && ing_win_end_rr) begin
      ing_tail_next = ing_rd_ptr_new_rr;
    end else if (ing_discard_step) begin
      ing_tail_next = ing_tail_q + PTR_ONE;
    end else begin
      ing_tail_next = ing_tail_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_wr_ptr_q    <= {PTR_W{1'b0}};
      ing_tail_q      <= {PTR_W{1'b0}};
      ing_ring_full_q <= 1'b0;
      ing_discard_q   <= 1'b0;
      ing_in_stall_q  <= 1'b0;
    end else begin
      ing_wr_ptr_q    <= ing_wr_ptr_next;
      ing_tail_q      <= ing_tail_next;
      ing_ring_full_q <= ing_count_next == RING_FULL;
      ing_in_stall_q  <= s_syn_tvalid & ~s_syn_tready;
      if ((cmt_job_done && cmt_job_error) || (ing_rd_go_rr && ing_frame_err_rr)) begin
        ing_discard_q <= 1'b1;
      end else if (ing_discard_stop) begin
        ing_discard_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Job geometry
  // ==========================================================================
  assign ing_job_reset    = cmt_job_done | host_job_start;
  assign ing_start_r_d_m1 = ctx_r_d - RD_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_job_active_q    <= 1'b0;
      ing_job_last_win_q  <= {WIN_W{1'b0}};
      ing_job_r_d_q       <= {OFFSET_W{1'b0}};
      ing_job_w_last_q    <= {ROUND_W{1'b0}};
      ing_job_c_q         <= {ROUND_W{1'b0}};
      ing_job_beat_last_q <= {BEAT_W{1'b0}};
      ing_job_tail_mask_q <= {WORD_W{1'b0}};
      ing_job_frame_err_q <= 1'b0;
    end else if (host_job_start) begin
      ing_job_active_q    <= 1'b1;
      ing_job_last_win_q  <= host_job_windows - WIN_ONE;
      ing_job_r_d_q       <= ctx_r_d[OFFSET_W-1:0];
      ing_job_w_last_q    <= ctx_w - ROUND_ONE;
      ing_job_c_q         <= ctx_c;
      ing_job_beat_last_q <= ing_start_r_d_m1[RD_W-1:SHIFT_W];
      ing_job_tail_mask_q <= ~({WORD_W{1'b1}} << ing_start_r_d_m1[SHIFT_W-1:0] << 1);
      ing_job_frame_err_q <= 1'b0;
    end else if (cmt_job_done) begin
      ing_job_active_q    <= 1'b0;
      ing_job_frame_err_q <= 1'b0;
    end else if (ing_rd_go_rr && ing_frame_err_rr) begin
      ing_job_frame_err_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Reader (RR): framing check, ring read, window position
  // ==========================================================================
  assign ing_rd_avail_rr = ing_rd_ptr_q != ing_wr_ptr_q;
  assign ing_rd_state_rr = ing_buf_state[{ing_rd_win_q[0], 1'b0}+:2];
  assign ing_rd_buf_open_rr = ing_rd_state_rr == BUF_FILL;

  // These terms alone stop the reader. After a framing error the discard
  // runs and the window's buffer leaves FILL, and after the job's last
  // window the reader points at a buffer that stays out of FILL until the
  // next job starts.
  assign ing_rd_go_rr = ing_job_active_q & ~ing_discard_q & ing_rd_buf_open_rr &
      ing_rd_avail_rr & ~ing_job_reset;

  // Framing
  assign ing_user_rr = ing_ring_user_q[ing_rd_ptr_q[RING_AW-1:0]];
  assign ing_last_rr = ing_ring_last_q[ing_rd_ptr_q[RING_AW-1:0]];
  assign ing_beat_last_rr = ing_rd_beat_q == ing_job_beat_last_q;
  assign ing_frame_err_rr = (ing_user_rr != ing_rd_fresh_q) | (ing_last_rr != ing_beat_last_rr);
  assign ing_keep_rr = ing_user_rr & ~ing_rd_fresh_q;

  // Position
  assign ing_round_commit_rr = ing_beat_last_rr & (ing_rd_round_q + ROUND_ONE == ing_job_c_q);
  assign ing_win_end_rr = ing_beat_last_rr & (ing_rd_round_q == ing_job_w_last_q);
  assign ing_job_end_rr = ing_win_end_rr & (ing_rd_win_q == ing_job_last_win_q);
  assign ing_rd_ptr_inc_rr = ing_rd_ptr_q + PTR_ONE;

  // The next window starts at round C of this one. When C equals W that
  // round begins right after this window, so the base is taken directly.
  assign ing_next_base_rr = ing_round_commit_rr ? ing_rd_ptr_inc_rr : ing_rd_next_base_q;
  assign ing_rd_ptr_new_rr   = (ing_win_end_rr && !ing_job_end_rr) ? ing_next_base_rr :
      ing_rd_ptr_inc_rr;
  assign ing_round_bit_new_rr = ing_rd_round_bit_q + ing_job_r_d_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rd_fresh_q     <= 1'b0;
      ing_rd_ptr_q       <= {PTR_W{1'b0}};
      ing_rd_next_base_q <= {PTR_W{1'b0}};
      ing_rd_win_q       <= {WIN_W{1'b0}};
      ing_rd_round_q     <= {ROUND_W{1'b0}};
      ing_rd_beat_q      <= {BEAT_W{1'b0}};
      ing_rd_round_bit_q <= {OFFSET_W{1'b0}};
      ing_rd_bit_q       <= {OFFSET_W{1'b0}};
      ing_complete_q     <= 1'b0;
    end else begin
      ing_complete_q <= ing_rd_go_rr & ing_win_end_rr & ~ing_frame_err_rr;

      if (host_job_start) begin
        ing_rd_fresh_q     <= 1'b1;
        ing_rd_ptr_q       <= ing_tail_next;
        ing_rd_win_q       <= {WIN_W{1'b0}};
        ing_rd_round_q     <= {ROUND_W{1'b0}};
        ing_rd_beat_q      <= {BEAT_W{1'b0}};
        ing_rd_round_bit_q <= {OFFSET_W{1'b0}};
        ing_rd_bit_q       <= {OFFSET_W{1'b0}};
      end else if (cmt_job_done) begin
        ing_rd_fresh_q <= 1'b0;
      end else if (ing_rd_go_rr && !ing_frame_err_rr) begin
        ing_rd_fresh_q <= 1'b0;
        ing_rd_ptr_q   <= ing_rd_ptr_new_rr;
        if (ing_round_commit_rr) begin
          ing_rd_next_base_q <= ing_rd_ptr_inc_rr;
        end

        // Beat, round and window counters
        if (!ing_beat_last_rr) begin
          ing_rd_beat_q <= ing_rd_beat_q + BEAT_ONE;
          ing_rd_bit_q  <= ing_rd_bit_q + OFFSET_BEAT;
        end else if (!ing_win_end_rr) begin
          ing_rd_beat_q      <= {BEAT_W{1'b0}};
          ing_rd_round_q     <= ing_rd_round_q + ROUND_ONE;
          ing_rd_round_bit_q <= ing_round_bit_new_rr;
          ing_rd_bit_q       <= ing_round_bit_new_rr;
        end else begin
          ing_rd_beat_q      <= {BEAT_W{1'b0}};
          ing_rd_round_q     <= {ROUND_W{1'b0}};
          ing_rd_round_bit_q <= {OFFSET_W{1'b0}};
          ing_rd_bit_q       <= {OFFSET_W{1'b0}};
          ing_rd_win_q       <= ing_rd_win_q + WIN_ONE;
        end
      end else if (ing_rd_fresh_q) begin
        // Until the first beat is read the job starts at the tail, which
        // moves while a discard is still running.
        ing_rd_ptr_q <= ing_tail_next;
      end
    end
  end

  // The age goes with the complete pulse, which falls in the AW cycle of
  // the window's last beat
  assign ing_win_complete = ing_complete_q;
  assign ing_win_age      = ing_cycle_q - ing_stamp_aw;

  // ==========================================================================
  // RR to AW
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_write_aw <= 1'b0;
      ing_end_aw   <= 1'b0;
      ing_err_aw   <= 1'b0;
      ing_buf_aw   <= 1'b0;
    end else begin
      ing_write_aw <= ing_rd_go_rr & ~ing_frame_err_rr;
      ing_end_aw   <= ing_rd_go_rr & (ing_win_end_rr | ing_frame_err_rr);
      ing_err_aw   <= ing_rd_go_rr & ing_frame_err_rr;
      if (ing_rd_go_rr) begin
        ing_buf_aw <= ing_rd_win_q[0];
      end
    end
  end

  always @(posedge clk) begin
    if (ing_rd_go_rr) begin
      ing_word_aw  <= ing_rd_bit_q[OFFSET_W-1:SHIFT_W];
      ing_shift_aw <= ing_rd_bit_q[SHIFT_W-1:0];
      ing_mask_aw  <= ing_beat_last_rr ? ing_job_tail_mask_q : {WORD_W{1'b1}};
    end
  end

  // ==========================================================================
  // Window buffer control
  // ==========================================================================
  // Buffer b holds windows b, b + 2, b + 4 and so on. The head buffer holds
  // the oldest window not yet released, and the other buffer the next one.
  assign ing_other = ~ing_head_q;
  assign ing_head_state = ing_buf_state[{ing_head_q, 1'b0}+:2];
  assign ing_other_state = ing_buf_state[{ing_other, 1'b0}+:2];
  assign ing_head_win_plus2 = {1'b0, ing_head_win_q} + WIN_TWO;
  assign ing_reassign = ~ing_job_frame_err_q & (ing_head_win_plus2 <= {1'b0, ing_job_last_win_q});
  assign ing_fold_valid = cmt_win_release & cmt_fold_apply & (ing_other_state != BUF_FREE);

  // Take, formed as in the leg controller. A swap that changes the geometry
  // waits for the end of the running job.
  assign host_swap_req = host_swap_pending & ~(host_job_running & ~ctx_geom_match);
  assign leg_win_take = ~host_swap_req & ing_win_ready &
      (leg_take_ready | (leg_take_error & ing_win_error));

  // Per-buffer events
  assign ing_end_hit = {ing_end_aw & ing_buf_aw, ing_end_aw & ~ing_buf_aw};
  assign ing_take_hit = {BUFFERS{leg_win_take}} & {ing_head_q, ~ing_head_q};
  assign ing_release_hit = {BUFFERS{cmt_win_release}} & {ing_head_q, ~ing_head_q};
  assign ing_win_clear = {BUFFERS{host_job_start}} | ing_release_hit;

  assign ing_start_state = {(host_job_windows > WIN_ONE) ? BUF_FILL : BUF_FREE, BUF_FILL};

  generate
    for (buf_index = 0; buf_index < BUFFERS; buf_index = buf_index + 1) begin : g_buf
      reg [1:0] ing_state_q;
      reg       ing_err_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ing_state_q <= BUF_FREE;
          ing_err_q   <= 1'b0;
        end else if (host_job_start) begin
          ing_state_q <= ing_start_state[buf_index*2+:2];
          ing_err_q   <= 1'b0;
        end else if (cmt_job_done) begin
          ing_state_q <= BUF_FREE;
          ing_err_q   <= 1'b0;
        end else if (ing_release_hit[buf_index]) begin
          // Release moves the buffer on two windows
          ing_state_q <= ing_reassign ? BUF_FILL : BUF_FREE;
          ing_err_q   <= 1'b0;
        end else if (ing_take_hit[buf_index]) begin
          ing_state_q <= BUF_TAKEN;
        end else if (ing_end_hit[buf_index]) begin
          ing_state_q <= BUF_FULL;
          ing_err_q   <= ing_err_aw;
        end
      end

      assign ing_buf_state[buf_index*2+:2] = ing_state_q;
      assign ing_buf_err[buf_index]        = ing_err_q;
    end
  endgenerate

  // Head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_head_q     <= 1'b0;
      ing_head_win_q <= {WIN_W{1'b0}};
    end else if (host_job_start) begin
      ing_head_q     <= 1'b0;
      ing_head_win_q <= {WIN_W{1'b0}};
    end else if (cmt_win_release) begin
      ing_head_q     <= ing_other;
      ing_head_win_q <= ing_head_win_q + WIN_ONE;
    end
  end

  // The head moves to a window only when the window before it is released,
  // which is also when its fold arrives, so a full head buffer is ready.
  assign ing_win_ready = ing_job_active_q & (ing_head_state == BUF_FULL);
  assign ing_win_index = ing_head_win_q;
  assign ing_win_last = ing_head_win_q == ing_job_last_win_q;
  assign ing_win_error = ing_buf_err[ing_head_q];

  // ==========================================================================
  // Window buffers
  // ==========================================================================
  // A job start clears both buffers, so a beat still in AW must not land
  assign ing_wr_valid_aw = ing_write_aw & ~host_job_start;

  lbp_ingest_window u_window (
      .clk             (clk),
      .win_clear       (ing_win_clear),
      .win_wr_valid    (ing_wr_valid_aw),
      .win_wr_buf      (ing_buf_aw),
      .win_wr_word     (ing_word_aw),
      .win_wr_shift    (ing_shift_aw),
      .win_wr_mask     (ing_mask_aw),
      .win_wr_data     (ing_ring_data_aw),
      .win_fold_valid  (ing_fold_valid),
      .win_fold_buf    (ing_other),
      .win_fold_data   (chk_fold),
      .win_out_buf     (ing_head_q),
      .win_out_syndrome(ing_syndrome)
  );

endmodule
