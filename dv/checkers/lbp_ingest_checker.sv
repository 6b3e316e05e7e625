// ============================================================================
// lbp_ingest_checker.sv : bound assertions for lbp_ingest
// ============================================================================

module lbp_ingest_checker #(
    parameter int CHECKS = 256,
    parameter int RING_BEATS = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_syn_tvalid,
    input logic              s_syn_tready,
    input logic [      63:0] s_syn_tdata,
    input logic              s_syn_tuser,
    input logic              s_syn_tlast,
    input logic              host_job_start,
    input logic [      15:0] host_job_windows,
    input logic [      10:0] ctx_r_d,
    input logic [       7:0] ctx_w,
    input logic [       7:0] ctx_c,
    input logic              leg_win_take,
    input logic              cmt_win_release,
    input logic              cmt_job_done,
    input logic              ing_win_ready,
    input logic [      15:0] ing_win_index,
    input logic              ing_win_last,
    input logic              ing_win_error,
    input logic [CHECKS-1:0] ing_syndrome,
    input logic              ing_win_complete,
    input logic              ing_in_stall,
    input logic [       6:0] ing_backlog,
    input logic [       6:0] ring_wr_ptr,
    input logic [       6:0] ring_tail,
    input logic [       6:0] ring_tail_next,
    input logic [       6:0] ring_rd_ptr,
    input logic              ring_read,
    input logic [      63:0] ring_rd_data
);

  logic              accept;
  logic              job_active_q;
  logic              taken_q;
  logic [CHECKS-1:0] taken_syndrome_q;
  logic [      15:0] taken_index_q;
  logic              taken_last_q;
  logic              taken_error_q;

  // Reference reader
  logic [          63:0] ring_word       [RING_BEATS];
  logic [RING_BEATS-1:0] ring_user;
  logic [RING_BEATS-1:0] ring_last;
  logic [RING_BEATS-1:0] ring_seen;
  int                    ref_beats;
  int                    ref_rounds;
  int                    ref_windows;
  logic [           6:0] ref_step;
  int                    ref_beat;
  int                    ref_round;
  int                    ref_window;
  int                    ref_offset;
  logic [           6:0] ref_base;
  logic                  ref_started;
  logic                  ref_stopped;
  logic [           6:0] ref_expect;
  logic [           5:0] read_slot;
  logic                  ref_frame_error;
  logic                  ref_window_end;
  logic                  read_q;
  logic [          63:0] read_word_q;
  logic                  release_unread;

  assign accept = s_syn_tvalid && s_syn_tready;

  // Take and job bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q     <= 1'b0;
      taken_q          <= 1'b0;
      taken_syndrome_q <= '0;
      taken_index_q    <= '0;
      taken_last_q     <= 1'b0;
      taken_error_q    <= 1'b0;
    end else begin
      if (host_job_start) job_active_q <= 1'b1;
      else if (cmt_job_done) job_active_q <= 1'b0;
      if (leg_win_take && ing_win_ready) begin
        taken_q          <= 1'b1;
        taken_syndrome_q <= ing_syndrome;
        taken_index_q    <= ing_win_index;
        taken_last_q     <= ing_win_last;
        taken_error_q    <= ing_win_error;
      end else if (cmt_win_release || cmt_job_done || host_job_start) begin
        taken_q <= 1'b0;
      end
    end
  end

  // Reset
  // The internal reset can start low from a random initial value, with no
  // falling edge, and then the flops reset only at the first clock edge. The
  // flop outputs are checked at every edge in reset but that first one.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_syn_tready);
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !ing_win_ready);
  a_reset_empty :
  assert property (@(posedge clk) reset_seen && !rst_n |-> ing_backlog == 0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_syn_tready, ing_win_ready, ing_win_complete, ing_in_stall, ing_backlog}
  ));
  a_known_window :
  assert property (@(posedge clk) disable iff (!rst_n) ing_win_ready |-> !$isunknown(
      {ing_win_index, ing_win_last, ing_win_error}
  ));

  // Syndrome stream, held by the source
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_syn_tvalid && !s_syn_tready |=> s_syn_tvalid);
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_syn_tvalid && !s_syn_tready |=> $stable(
      s_syn_tdata
  ) && $stable(
      s_syn_tuser
  ) && $stable(
      s_syn_tlast
  ));

  // Ring occupancy
  a_backlog_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ing_backlog) <= RING_BEATS);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> int'(ing_backlog) < RING_BEATS);
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_syn_tready == (int'(ing_backlog) < RING_BEATS));
  a_backlog_grows_by_accept :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> int'(ing_backlog) <= int'($past(
      ing_backlog
  )) + int'($past(
      accept
  )));
  // The stall flag is registered
  a_stall_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ing_in_stall == $past(s_syn_tvalid && !s_syn_tready));

  // Ring positions counted from the tail: the reader reads only stored
  // beats, and the tail never passes the newest beat
  logic [6:0] ring_stored;
  logic [6:0] ring_read_offset;
  logic [6:0] ring_tail_step;

  assign ring_stored      = ring_wr_ptr - ring_tail;
  assign ring_read_offset = ring_rd_ptr - ring_tail;
  assign ring_tail_step   = ring_tail_next - ring_tail;

  a_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n) ring_read |-> ring_read_offset < ring_stored);
  a_read_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_active_q && !ref_stopped |-> ring_read_offset <= ring_stored);
  a_tail_forward :
  assert property (@(posedge clk) disable iff (!rst_n) ring_tail_step <= ring_stored);

  // --------------------------------------------------------------------------
  // Reference reader and ring contents
  // --------------------------------------------------------------------------
  // A job's first window starts at the oldest beat in the ring, window
  // w + 1 starts C rounds after window w, and the reader stays idle after
  // a framing error and after the job's last window
  assign read_slot = ring_rd_ptr[5:0];
  assign ref_expect = ref_started ? 7'(ref_base + 7'(ref_offset)) : ring_tail;
  assign ref_frame_error = ring_user[read_slot] != !ref_started ||
      ring_last[read_slot] != (ref_beat == ref_beats - 1);
  assign ref_window_end = ref_beat == ref_beats - 1 && ref_round == ref_rounds - 1;

  always_ff @(posedge clk) begin
    if (accept) begin
      ring_word[ring_wr_ptr[5:0]] <= s_syn_tdata;
      ring_user[ring_wr_ptr[5:0]] <= s_syn_tuser;
      ring_last[ring_wr_ptr[5:0]] <= s_syn_tlast;
    end
    if (ring_read) read_word_q <= ring_word[read_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_seen   <= '0;
      ref_started <= 1'b0;
      ref_stopped <= 1'b1;
      read_q      <= 1'b0;
    end else begin
      read_q <= ring_read;
      if (ring_read) ring_seen[read_slot] <= 1'b1;
      if (accept) ring_seen[ring_wr_ptr[5:0]] <= 1'b0;

      if (host_job_start) begin
        ref_beats   <= (int'(ctx_r_d) + 63) / 64;
        ref_rounds  <= int'(ctx_w);
        ref_windows <= int'(host_job_windows);
        ref_step    <= 7'(int'(ctx_c) * ((int'(ctx_r_d) + 63) / 64));
        ref_beat    <= 0;
        ref_round   <= 0;
        ref_window  <= 0;
        ref_offset  <= 0;
        ref_started <= 1'b0;
        ref_stopped <= 1'b0;
      end else if (cmt_job_done) begin
        ref_stopped <= 1'b1;
      end else if (ring_read && ref_frame_error) begin
        ref_stopped <= 1'b1;
      end else if (ring_read) begin
        ref_started <= 1'b1;
        if (!ref_started) ref_base <= ring_tail;
        if (!ref_window_end) begin
          ref_beat   <= ref_beat == ref_beats - 1 ? 0 : ref_beat + 1;
          ref_round  <= ref_beat == ref_beats - 1 ? ref_round + 1 : ref_round;
          ref_offset <= ref_offset + 1;
        end else begin
          ref_beat    <= 0;
          ref_round   <= 0;
          ref_offset  <= 0;
          ref_window  <= ref_window + 1;
          ref_base    <= 7'(ref_expect - 7'(ref_offset) + ref_step);
          ref_stopped <= ref_window == ref_windows - 1;
        end
      end
    end
  end

  // Slots the tail passes in a read cycle, other than the one read
  always_comb begin
    release_unread = 1'b0;
    for (int slot = 0; slot < RING_BEATS; slot++) begin
      if (7'(6'(6'(slot) - ring_tail[5:0])) < ring_tail_step &&
          6'(slot) != read_slot && !ring_seen[slot]) begin
        release_unread = 1'b1;
      end
    end
  end

  a_reader_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) ref_stopped |-> !ring_read);
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) ring_read |-> ring_rd_ptr == ref_expect);
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> ring_rd_data == read_word_q);
  a_release_read :
  assert property (@(posedge clk) disable iff (!rst_n) ring_read |-> !release_unread);

  // Window handshake
  a_ready_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) ing_win_ready |-> job_active_q);
  a_take_drops_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_win_take && ing_win_ready |=> !ing_win_ready);
  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) taken_q |-> !ing_win_ready);
  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_win_release |-> taken_q);

  // A taken window stays put until its release
  a_taken_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_q |-> ing_syndrome == taken_syndrome_q && ing_win_index == taken_index_q &&
      ing_win_last == taken_last_q && ing_win_error == taken_error_q);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_zero_syndrome : cover property (@(posedge clk) disable iff (!rst_n)
      leg_win_take && !ing_win_error && ing_syndrome == '0);
  c_framing_window : cover property (@(posedge clk) disable iff (!rst_n)
      leg_win_take && ing_win_error);
  c_ring_full : cover property (@(posedge clk) disable iff (!rst_n) s_syn_tvalid && !s_syn_tready);
  c_read_ring_full : cover property (@(posedge clk) disable iff (!rst_n)
      ring_read && int'(ing_backlog) == RING_BEATS);

endmodule
