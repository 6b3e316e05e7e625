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
    leg_take_ready,
    leg_take_error,
    host_swap_pending,
    host_job_running,
    ctx_geom_match,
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
  input logic leg_take_ready;
  input logic leg_take_error;
  input logic host_swap_pending;
  input logic host_job_running;
  input logic ctx_geom_match;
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
      .leg_take_ready  (leg_take_ready),
      .leg_take_error  (leg_take_error),
      .host_swap_pending(host_swap_pending),
      .host_job_running(host_job_running),
      .ctx_geom_match  (ctx_geom_match),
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
  logic stall_last = 1'b0;

  always @(posedge clk) begin
    in_wait    <= rst_n && s_syn_tvalid && !s_syn_tready;
    in_last    <= {s_syn_tuser, s_syn_tlast, s_syn_tdata};
    stall_last <= rst_n && s_syn_tvalid && !s_syn_tready;
  end

  always @(*) if (in_wait) assume (s_syn_tvalid && {s_syn_tuser, s_syn_tlast, s_syn_tdata} == in_last);

  // Window users: the take, formed in the ingest, never meets a taken
  // window, a release needs a taken one, and a job starts only when none
  // runs
  logic job_active = 1'b0;
  logic taken = 1'b0;
  logic leg_win_take;

  assign leg_win_take = dut.leg_win_take;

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
    if (leg_win_take) assume (!taken);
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
  logic [PTR_W-1:0] tail_step;
  logic accept;
  logic read;

  assign stored      = dut.ing_wr_ptr_q - dut.ing_tail_q;
  assign read_offset = dut.ing_rd_ptr_q - dut.ing_tail_q;
  assign tail_step   = dut.ing_tail_next - dut.ing_tail_q;
  assign accept      = s_syn_tvalid && s_syn_tready;
  assign read        = dut.ing_rd_go_rr;

  // ==========================================================================
  // Reference reader
  // ==========================================================================
  // Counts of pushes and of the reader's place. The first window of a job
  // starts at the oldest beat in the ring and window w + 1 starts C rounds
  // after window w. The reader must stay idle after a framing error and
  // after the job's last window.
  logic [  PTR_W-1:0] ref_pushes;
  logic               ref_started;
  logic               ref_stopped;
  logic [  PTR_W-1:0] ref_base;
  logic [  PTR_W-1:0] ref_offset;
  logic [        2:0] ref_beat;
  logic [ROUND_W-1:0] ref_round;
  logic [        2:0] ref_beat_last;
  logic [ROUND_W-1:0] ref_round_last;
  logic [  PTR_W-1:0] ref_step;
  logic [  WIN_W-1:0] ref_window;
  logic [  WIN_W-1:0] ref_window_last;
  logic [  PTR_W-1:0] ref_expect;
  logic               ref_window_end;

  // Count times beats per round, at most 4 in this build, without a
  // multiplier to keep the solver linear
  function automatic logic [11:0] in_beats(input logic [ROUND_W-1:0] count,
                                           input logic [2:0] beat_last);
    logic [11:0] rounds;
    rounds = 12'(count);
    case (beat_last)
      3'd0:    in_beats = rounds;
      3'd1:    in_beats = rounds << 1;
      3'd2:    in_beats = (rounds << 1) + rounds;
      default: in_beats = rounds << 2;
    endcase
  endfunction

  assign ref_expect     = ref_started ? PTR_W'(ref_base + ref_offset) : dut.ing_tail_q;
  assign ref_window_end = ref_beat == ref_beat_last && ref_round == ref_round_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_pushes  <= '0;
      ref_started <= 1'b0;
      ref_stopped <= 1'b1;
    end else begin
      if (accept) ref_pushes <= ref_pushes + 1'b1;

      if (host_job_start) begin
        ref_started     <= 1'b0;
        ref_stopped     <= 1'b0;
        ref_offset      <= '0;
        ref_beat        <= '0;
        ref_round       <= '0;
        ref_beat_last   <= 3'(beats_per_round - 1'b1);
        ref_round_last  <= ctx_w - 1'b1;
        ref_step        <= PTR_W'(ctx_c * beats_per_round);
        ref_window      <= '0;
        ref_window_last <= host_job_windows - 1'b1;
      end else if (cmt_job_done) begin
        ref_stopped <= 1'b1;
      end else if (read && dut.ing_frame_err_rr) begin
        ref_stopped <= 1'b1;
      end else if (read) begin
        ref_started <= 1'b1;
        if (!ref_started) ref_base <= dut.ing_tail_q;
        if (ref_beat != ref_beat_last) begin
          ref_beat   <= ref_beat + 1'b1;
          ref_offset <= ref_offset + 1'b1;
        end else if (!ref_window_end) begin
          ref_beat   <= '0;
          ref_round  <= ref_round + 1'b1;
          ref_offset <= ref_offset + 1'b1;
        end else begin
          ref_beat    <= '0;
          ref_round   <= '0;
          ref_offset  <= '0;
          ref_window  <= ref_window + 1'b1;
          ref_base    <= ref_expect + ref_step - ref_offset;
          ref_stopped <= ref_window == ref_window_last;
        end
      end
    end
  end

  // ==========================================================================
  // Tracked beat
  // ==========================================================================
  // One push, chosen freely, is followed from its acceptance until the
  // tail passes it
  (* anyseq *) logic pick;
  logic              track_live;
  logic              track_read;
  logic [ PTR_W-1:0] track_ptr;
  logic [WORD_W-1:0] track_data;
  logic [ PTR_W-1:0] track_offset;
  logic              track_release;
  logic              track_hit;
  logic              track_hit_q;
  logic [WORD_W-1:0] track_expect_q;

  assign track_offset  = track_ptr - dut.ing_tail_q;
  assign track_release = track_live && track_offset < tail_step;
  assign track_hit     = track_live && read && dut.ing_rd_ptr_q == track_ptr;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_live  <= 1'b0;
      track_hit_q <= 1'b0;
    end else begin
      track_hit_q    <= track_hit;
      track_expect_q <= track_data;
      if (track_hit) track_read <= 1'b1;
      if (track_release) track_live <= 1'b0;
      if (accept && pick && (!track_live || track_release)) begin
        track_live <= 1'b1;
        track_read <= 1'b0;
        track_ptr  <= ref_pushes;
        track_data <= s_syn_tdata;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Ring occupancy and reader bounds
  always @(posedge clk) begin
    if (rst_n) begin
      p_backlog_range : assert (stored <= RING_BEATS && ing_backlog == stored);
      p_ready_rule : assert (!started || s_syn_tready == (stored < RING_BEATS));
      if (accept) p_no_overwrite : assert (stored < RING_BEATS);
      if (read) p_read_stored : assert (read_offset < stored);
      if (!ref_stopped) p_read_in_ring : assert (read_offset <= stored);
      p_tail_forward : assert (tail_step <= stored);
      p_stall_flag : assert (ing_in_stall == stall_last);
    end
    if (!rst_n) p_reset_ready : assert (!s_syn_tready);
  end

  // Ring data: every read is at the reference place and returns the word
  // pushed there, the reader stays idle once stopped, and a beat leaves
  // the ring unread only in a discard
  always @(posedge clk) begin
    if (rst_n) begin
      p_push_count : assert (dut.ing_wr_ptr_q == ref_pushes);
      if (read) p_read_order : assert (dut.ing_rd_ptr_q == ref_expect);
      if (ref_stopped) p_stopped_idle : assert (!read);
      if (track_hit_q) p_read_data : assert (dut.ing_ring_data_aw == track_expect_q);
      if (track_live) p_track_stored : assert (track_offset < stored);
      if (track_release) p_release_read : assert (track_read || track_hit || dut.ing_discard_step);
    end
  end

  // ==========================================================================
  // Invariants that close the induction
  // ==========================================================================
  // Job geometry, reader position and the base of the next window
  logic reader_live;
  logic [PTR_W-1:0] base_offset;

  assign reader_live = dut.ing_job_active_q && !ref_stopped;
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
      if (!dut.ing_job_active_q) p_reader_stopped : assert (ref_stopped);
    end
  end

  // Reference reader against the reader's counters, and the tracked word
  // in the RAM
  always @(posedge clk) begin
    if (rst_n) begin
      if (track_live) p_track_word : assert (dut.u_ring.g_array.mem[track_ptr[5:0]] == track_data);
      if (dut.ing_job_active_q) begin
        p_ref_beat_last : assert (ref_beat_last == dut.ing_job_beat_last_q && ref_beat_last < 4);
        p_ref_round_last : assert (ref_round_last == dut.ing_job_w_last_q);
        p_ref_window : assert (ref_window == dut.ing_rd_win_q &&
            ref_window_last == dut.ing_job_last_win_q);
        p_ref_step : assert (ref_step == in_beats(dut.ing_job_c_q, ref_beat_last));
        p_ref_size : assert (in_beats(ref_round_last, ref_beat_last) < LBP_WINDOW_BEATS);
      end
      if (reader_live) p_ref_fresh : assert (ref_started != dut.ing_rd_fresh_q);
      if (reader_live && !ref_started) begin
        p_ref_first : assert (ref_offset == 0 && ref_beat == 0 && ref_round == 0 &&
            dut.ing_rd_beat_q == 0);
      end
      if (reader_live && ref_started && track_live && track_offset < read_offset) begin
        p_track_passed : assert (track_read);
      end
      if (reader_live && ref_started) begin
        p_ref_base : assert (ref_base == dut.ing_tail_q);
        p_ref_beat : assert (ref_beat == dut.ing_rd_beat_q);
        p_ref_round : assert (ref_round == dut.ing_rd_round_q);
        p_ref_place : assert (dut.ing_rd_ptr_q == PTR_W'(ref_base + ref_offset));
        p_ref_offset : assert (ref_beat <= ref_beat_last &&
            ref_offset == PTR_W'(in_beats(ref_round, ref_beat_last) + ref_beat));
        if (ref_round >= dut.ing_job_c_q) begin
          p_ref_next : assert (dut.ing_rd_next_base_q == PTR_W'(ref_base + ref_step));
        end
      end
    end
  end

  // Window buffers against the reader: a buffer of a window before the
  // reader's is full or taken, the reader's window and the next one fill,
  // and a buffer past the job's last window is free. After a framing error
  // the reader's buffer leaves FILL with the error's end mark.
  logic [WIN_W:0] win_read;
  logic [WIN_W:0] win_head;
  logic [WIN_W:0] win_last;
  logic [    1:0] head_state;
  logic [    1:0] other_state;
  logic [    1:0] read_state;
  logic           head_end_due;
  logic           other_end_due;

  assign win_read      = {1'b0, dut.ing_rd_win_q};
  assign win_head      = {1'b0, dut.ing_head_win_q};
  assign win_last      = {1'b0, dut.ing_job_last_win_q};
  assign head_state    = dut.ing_head_state;
  assign other_state   = dut.ing_other_state;
  assign read_state    = dut.ing_rd_state_rr;
  assign head_end_due  = dut.ing_end_aw && dut.ing_buf_aw == dut.ing_head_q;
  assign other_end_due = dut.ing_end_aw && dut.ing_buf_aw != dut.ing_head_q;

  function automatic logic buffer_ok(input logic [WIN_W:0] window, input logic [1:0] state,
                                     input logic end_due, input logic head);
    logic done;
    logic error;
    done  = state == 2'd2 || (head && state == 2'd3);
    error = dut.ing_job_frame_err_q;
    if (window > win_last) buffer_ok = state == 2'd0;
    else if (window < win_read) begin
      buffer_ok = done || (end_due && state == 2'd1 && window + 1'b1 == win_read);
    end else if (!error) buffer_ok = state == 2'd1;
    else if (window == win_read) buffer_ok = done || (end_due && state == 2'd1 && dut.ing_discard_q);
    else buffer_ok = state == 2'd1 || state == 2'd0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dut.ing_job_active_q) begin
      p_head_buffer : assert (dut.ing_head_q == dut.ing_head_win_q[0] && ~&win_last[WIN_W-1:0]);
      p_head_taken : assert (taken == (head_state == 2'd3) && other_state != 2'd3);
      p_window_range : assert (win_head <= win_read + 1'b1 && win_read <= win_head + 2'd2 &&
          win_read <= win_last + 1'b1 && win_head <= win_last + 1'b1);
      p_head_state : assert (buffer_ok(win_head, head_state, head_end_due, 1'b1));
      p_other_state : assert (buffer_ok(win_head + 1'b1, other_state, other_end_due, 1'b0));
      if (dut.ing_rd_fresh_q && !dut.ing_job_frame_err_q) begin
        p_fresh_window : assert (win_read == 0 && win_head == 0);
      end
      if (!dut.ing_job_frame_err_q) begin
        p_window_stop : assert (ref_stopped == (win_read == win_last + 1'b1));
        p_window_read : assert (win_head <= win_read);
      end else begin
        p_error_stop : assert (ref_stopped && win_read <= win_head + 1'b1);
        p_error_buffer : assert (read_state != 2'd1 || (dut.ing_end_aw && dut.ing_discard_q));
      end
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
`ifdef RING_COVER
  // A full ring takes 64 pushes, so the cover run fixes the geometry to one
  // beat a round, offers a well-framed beat in every cycle and holds the
  // data and fold words at zero to stay short
  always @(*) begin
    assume (s_syn_tdata == '0 && chk_fold == '0);
    assume (s_syn_tvalid && s_syn_tlast && s_syn_tuser == (ref_pushes == 0));
    assume (!leg_win_take && !cmt_win_release && !cmt_job_done);
    if (host_job_start) assume (ctx_r_d == 11'd8 && ctx_w == 8'd32 && ctx_c == 8'd1);
  end
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      c_read_ring_full : cover (read && stored == RING_BEATS);
      c_track_read_full : cover (track_hit && stored == RING_BEATS && track_offset != 0);
    end
  end

endmodule
