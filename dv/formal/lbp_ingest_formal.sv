// ============================================================================
// lbp_ingest_formal.sv : formal harness for lbp_ingest
// ============================================================================

module lbp_ingest_formal (
    clk,
    rst_n,
    s_syn_tvalid,
    s_syn_tdata,
    s_syn_tuser,
    s_syn_tlast,
    host_job_start,
    host_job_windows,
    ctx_r_d,
    ctx_w,
    ctx_c,
    leg_win_take,
    cmt_win_release,
    cmt_fold_apply,
    chk_fold,
    cmt_job_done,
    cmt_job_error
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int WORD_W = 64;
  localparam int WIN_W = 16;
  localparam int RD_W = 11;
  localparam int ROUND_W = 8;
  localparam int PTR_W = 7;
  localparam int STAMP_W = 32;
  localparam int RING_BEATS = LBP_RING_BEATS;

  input logic clk;
  input logic rst_n;
  input logic s_syn_tvalid;
  input logic [WORD_W-1:0] s_syn_tdata;
  input logic s_syn_tuser;
  input logic s_syn_tlast;
  input logic host_job_start;
  input logic [WIN_W-1:0] host_job_windows;
  input logic [RD_W-1:0] ctx_r_d;
  input logic [ROUND_W-1:0] ctx_w;
  input logic [ROUND_W-1:0] ctx_c;
  input logic leg_win_take;
  input logic cmt_win_release;
  input logic cmt_fold_apply;
  input logic [LBP_CHECKS-1:0] chk_fold;
  input logic cmt_job_done;
  input logic cmt_job_error;

  logic s_syn_tready;
  logic ing_win_ready;
  logic [WIN_W-1:0] ing_win_index;
  logic ing_win_last;
  logic ing_win_error;
  logic [LBP_CHECKS-1:0] ing_syndrome;
  logic ing_win_complete;
  logic [STAMP_W-1:0] ing_win_age;
  logic ing_in_stall;
  logic [PTR_W-1:0] ing_backlog;

  lbp_ingest dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_syn_tvalid    (s_syn_tvalid),
      .s_syn_tready    (s_syn_tready),
      .s_syn_tdata     (s_syn_tdata),
      .s_syn_tuser     (s_syn_tuser),
      .s_syn_tlast     (s_syn_tlast),
      .host_job_start  (host_job_start),
      .host_job_windows(host_job_windows),
      .ctx_r_d         (ctx_r_d),
      .ctx_w           (ctx_w),
      .ctx_c           (ctx_c),
      .leg_win_take    (leg_win_take),
      .cmt_win_release (cmt_win_release),
      .cmt_fold_apply  (cmt_fold_apply),
      .chk_fold        (chk_fold),
      .cmt_job_done    (cmt_job_done),
      .cmt_job_error   (cmt_job_error),
      .ing_win_ready   (ing_win_ready),
      .ing_win_index   (ing_win_index),
      .ing_win_last    (ing_win_last),
      .ing_win_error   (ing_win_error),
      .ing_syndrome    (ing_syndrome),
      .ing_win_complete(ing_win_complete),
      .ing_win_age     (ing_win_age),
      .ing_in_stall    (ing_in_stall),
      .ing_backlog     (ing_backlog)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Stream source: TVALID and payload held until TREADY
  logic in_wait = 1'b0;
  logic [WORD_W+1:0] in_last;

  always @(posedge clk) begin
    in_wait <= rst_n && s_syn_tvalid && !s_syn_tready;
    in_last <= {s_syn_tuser, s_syn_tlast, s_syn_tdata};
  end

  always @(*) if (in_wait) assume (s_syn_tvalid && {s_syn_tuser, s_syn_tlast, s_syn_tdata} == in_last);

  // Window users: a take needs a ready window, a release a taken one, and a
  // job starts only when none runs
  logic job_active = 1'b0;
  logic taken = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      taken      <= 1'b0;
    end else begin
      if (host_job_start) job_active <= 1'b1;
      else if (cmt_job_done) job_active <= 1'b0;
      if (leg_win_take) taken <= 1'b1;
      else if (cmt_win_release || cmt_job_done || host_job_start) taken <= 1'b0;
    end
  end

  always @(*) begin
    if (leg_win_take) assume (ing_win_ready && !taken);
    if (cmt_win_release) assume (taken);
    if (cmt_fold_apply) assume (cmt_win_release);
    if (host_job_start) assume (!job_active);
    if (cmt_job_done) assume (job_active && !host_job_start);
    if (cmt_job_error) assume (cmt_job_done);
  end

  // Geometry of a loaded table and a pushed job
  logic [RD_W-1:0] beats_per_round;

  assign beats_per_round = (ctx_r_d + 11'd63) >> 6;

  always @(*) begin
    if (host_job_start) begin
      assume (ctx_r_d >= 1 && ctx_r_d <= LBP_CHECKS);
      assume (ctx_w >= 1 && ctx_c >= 1 && ctx_c <= ctx_w);
      assume (ctx_w * ctx_r_d <= LBP_CHECKS);
      assume (ctx_w * beats_per_round <= LBP_WINDOW_BEATS);
      assume (host_job_windows >= 1);
    end
  end

  // Ring positions relative to the tail
  logic [PTR_W-1:0] stored;
  logic [PTR_W-1:0] read_offset;
  logic accept;

  assign stored      = dut.ing_wr_ptr_q - dut.ing_tail_q;
  assign read_offset = dut.ing_rd_ptr_q - dut.ing_tail_q;
  assign accept      = s_syn_tvalid && s_syn_tready;

  // Properties: ring
  always @(posedge clk) begin
    if (rst_n) begin
      p_backlog_range : assert (stored <= RING_BEATS && ing_backlog == stored);
      p_ready_rule : assert (!started || s_syn_tready == (stored < RING_BEATS));
      if (accept) p_no_overwrite : assert (stored < RING_BEATS);
      if (dut.ing_rd_go_rr) p_read_stored : assert (read_offset < stored);
      if (!dut.ing_rd_stop_q) p_read_in_ring : assert (read_offset <= stored);
      p_tail_forward : assert (PTR_W'(dut.ing_tail_next - dut.ing_tail_q) <= stored);
      p_stall_flag : assert (ing_in_stall == (s_syn_tvalid && !s_syn_tready));
    end
    if (!rst_n) p_reset_ready : assert (!s_syn_tready);
  end

  // Invariants that close the induction: job geometry, reader position and
  // the base of the next window
  logic reader_live;
  logic [PTR_W-1:0] base_offset;

  assign reader_live = dut.ing_job_active_q && !dut.ing_rd_stop_q;
  assign base_offset = dut.ing_rd_next_base_q - dut.ing_tail_q;

  always @(posedge clk) begin
    if (rst_n) begin
      p_job_flag : assert (dut.ing_job_active_q == job_active);
      if (dut.ing_job_active_q) begin
        p_job_rounds : assert (dut.ing_job_c_q >= 1 && dut.ing_job_c_q <= dut.ing_job_w_last_q + 8'd1);
      end
      if (reader_live) begin
        p_reader_round : assert (dut.ing_rd_round_q <= dut.ing_job_w_last_q);
        p_reader_fresh : assert (!dut.ing_discard_q || dut.ing_rd_fresh_q);
        if (dut.ing_rd_fresh_q) begin
          p_reader_at_tail : assert (dut.ing_rd_ptr_q == dut.ing_tail_q && dut.ing_rd_round_q == 0);
        end
        if (dut.ing_rd_round_q >= dut.ing_job_c_q) begin
          p_base_in_ring : assert (base_offset <= read_offset);
        end
      end
      if (!dut.ing_job_active_q) p_reader_stopped : assert (dut.ing_rd_stop_q);
    end
  end

endmodule
