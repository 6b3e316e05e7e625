// ============================================================================
// lbp_commit_checker.sv : bound assertions for lbp_commit
// ============================================================================

module lbp_commit_checker #(
    parameter int STEPS = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        leg_win_done,
    input logic        leg_win_error,
    input logic        cmt_front_valid,
    input logic        cmt_pass_req,
    input logic        cmt_ctx_busy,
    input logic        cmt_obs_rd,
    input logic        cmt_best_rd,
    input logic        cmt_best_rd_dump,
    input logic        cmt_win_release,
    input logic        cmt_fold_apply,
    input logic        cmt_dump_busy,
    input logic        cmt_push_valid,
    input logic        cmt_push_ready,
    input logic        m_res_tvalid,
    input logic        m_res_tready,
    input logic [63:0] m_res_tdata,
    input logic        m_res_tlast,
    input logic        cmt_win_done,
    input logic        cmt_job_done,
    input logic        cmt_out_stall
);

  localparam int FIELD_BEATS = 3;
  localparam int DUMP_BIT = 36;
  localparam int ERROR_BIT = 34;

  logic pop;
  logic record_end;
  int   beat_q;
  logic dump_q;
  logic dump_now;
  int   record_beats;

  assign pop          = m_res_tvalid && m_res_tready;
  assign record_end   = pop && m_res_tlast;
  assign dump_now     = (beat_q == 0) ? m_res_tdata[DUMP_BIT] : dump_q;
  assign record_beats = dump_now ? FIELD_BEATS + STEPS : FIELD_BEATS;

  // Record position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 0;
      dump_q <= 1'b0;
    end else if (pop) begin
      beat_q <= m_res_tlast ? 0 : beat_q + 1;
      if (beat_q == 0) dump_q <= m_res_tdata[DUMP_BIT];
    end
  end

  // The internal reset can start low at power-on without a falling edge,
  // and then the flops reset only at the first clock edge, so that edge is
  // not checked
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !m_res_tvalid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_res_tvalid,
        cmt_pass_req,
        cmt_ctx_busy,
        cmt_obs_rd,
        cmt_best_rd,
        cmt_win_release,
        cmt_fold_apply,
        cmt_dump_busy,
        cmt_win_done,
        cmt_job_done,
        cmt_out_stall
      }
  ));
  a_known_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid |-> !$isunknown(
      {m_res_tdata, m_res_tlast}
  ));

  // Result stream, held by the unit
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && !m_res_tready |=> m_res_tvalid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid && !m_res_tready |=> $stable(
      m_res_tdata
  ) && $stable(
      m_res_tlast
  ));
  a_stall_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_out_stall == (m_res_tvalid && !m_res_tready));

  // Record length
  a_record_length :
  assert property (@(posedge clk) disable iff (!rst_n) record_end |-> beat_q + 1 == record_beats);
  a_record_not_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !m_res_tlast |-> beat_q + 1 < record_beats);
  a_error_no_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && beat_q == 0 && m_res_tdata[ERROR_BIT] |-> !m_res_tdata[DUMP_BIT]);

  // Output FIFO never refuses a push
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_push_valid |-> cmt_push_ready);

  // Window summaries arrive one at a time, and a decoded window only after
  // the previous record has left, because its capture waits on dump busy
  a_summary_taken :
  assert property (@(posedge clk) disable iff (!rst_n) leg_win_done |-> !cmt_front_valid);
  a_summary_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_win_done && !leg_win_error |-> !cmt_dump_busy);

  // Context and best-bit reads
  a_pass_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_pass_req |=> !cmt_pass_req);
  a_pass_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_pass_req |-> cmt_ctx_busy);
  // An observable request leads its read by one cycle, and the best-bit
  // read of the step is made in the cycle of that read
  a_obs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_obs_rd |-> cmt_ctx_busy);
  a_obs_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_obs_rd |=> cmt_ctx_busy && cmt_best_rd && !cmt_best_rd_dump);
  a_obs_data_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_obs_rd |=> ##1 cmt_ctx_busy);

  // Release and completion order
  a_fold_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_fold_apply |-> cmt_win_release);
  a_record_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid |-> cmt_dump_busy);
  a_win_done_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_win_done |-> $past(record_end));
  a_record_reports :
  assert property (@(posedge clk) disable iff (!rst_n) record_end |=> cmt_win_done);
  a_job_done_after_win :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_job_done |-> $past(cmt_win_done));

endmodule
