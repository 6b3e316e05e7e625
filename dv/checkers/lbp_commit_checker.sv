// ============================================================================
// lbp_commit_checker.sv : bound assertions for lbp_commit
// ============================================================================

module lbp_commit_checker #(
    parameter int STEPS   = 16,
    parameter int STEP_W  = 4,
    parameter int GROUPS  = 13,
    parameter int LEG_W   = 5,
    parameter int UNSAT_W = 11
) (
    input logic               clk,
    input logic               rst_n,
    input logic               leg_win_done,
    input logic               leg_win_error,
    input logic [  LEG_W-1:0] sel_found,
    input logic [UNSAT_W-1:0] sel_best_unsat,
    input logic               cmt_front_valid,
    input logic               cmt_pass_req,
    input logic               cmt_ctx_busy,
    input logic               cmt_obs_rd,
    input logic [ GROUPS-1:0] cmt_obs_rd_copies,
    input logic [GROUPS*STEP_W-1:0] cmt_obs_step_copies,
    input logic               cmt_sweep_on,
    input logic [ STEP_W-1:0] cmt_sweep_step,
    input logic               cmt_best_rd,
    input logic               cmt_best_rd_dump,
    input logic               cmt_win_release,
    input logic               cmt_fold_apply,
    input logic               cmt_dump_busy,
    input logic               cmt_push_valid,
    input logic               cmt_push_ready,
    input logic               m_res_tvalid,
    input logic               m_res_tready,
    input logic [       63:0] m_res_tdata,
    input logic               m_res_tlast,
    input logic               cmt_win_done,
    input logic               cmt_job_done,
    input logic [        2:0] leg_win_osd,
    input logic [        2:0] cmt_win_osd
);

  localparam int FIELD_BEATS = 3;
  localparam int FAIR_LIMIT = 3;
  localparam int DUMP_BIT = 36;
  localparam int ERROR_BIT = 34;
  localparam int CONV_BIT = 32;
  localparam int FAIL_BIT = 33;
  localparam int UNSAT_LSB = 32;
  localparam int SOLS_LSB = 43;
  localparam int OSD_LSB = 37;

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
        cmt_job_done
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

  // Beat wait under a fair sink. The formal proof assumes TREADY is never
  // low for more than FAIR_LIMIT cycles in a row, and the testbench sink may
  // stall longer, so the bound is claimed only for a beat in whose wait
  // every TREADY-low run stayed within FAIR_LIMIT. The age runs from the
  // first cycle of TVALID to the handshake, so a beat that is withdrawn
  // keeps ageing while TREADY is high.
  int   sink_low;
  int   out_age;
  int   sink_low_peak;
  logic out_waiting;
  logic out_fair;

  assign out_waiting = (m_res_tvalid || out_age != 0) && !pop;
  assign out_fair    = sink_low_peak <= FAIR_LIMIT && sink_low <= FAIR_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_low      <= 0;
      out_age       <= 0;
      sink_low_peak <= 0;
    end else begin
      sink_low      <= m_res_tready ? 0 : sink_low + 1;
      out_age       <= out_waiting ? out_age + 1 : 0;
      sink_low_peak <= out_waiting ? ((sink_low > sink_low_peak) ? sink_low : sink_low_peak) : 0;
    end
  end

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fair |-> out_age <= sink_low && out_age <= FAIR_LIMIT);

  c_out_wait_fair :
  cover property (@(posedge clk) disable iff (!rst_n) pop && out_age >= 1 && out_fair);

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
  // The best-bit read of a step is made in the cycle of its observable
  // read, and the masks return in the cycle after
  a_obs_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_obs_rd |-> cmt_ctx_busy && cmt_best_rd && !cmt_best_rd_dump);
  a_obs_data_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_obs_rd |=> cmt_ctx_busy);

  // Every observable group RAM takes the sweep registers' value from its
  // own copy
  a_obs_copies : assert property (@(posedge clk) disable iff (!rst_n)
      cmt_obs_rd_copies == {GROUPS{cmt_sweep_on}} &&
      cmt_obs_step_copies == {GROUPS{cmt_sweep_step}});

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


  // --------------------------------------------------------------------------
  // Converged flag
  // --------------------------------------------------------------------------
  // The selector's best at each taken summary, in record order. A record's
  // CONVERGED bit is set exactly when its summary was not an error and the
  // best had no unsatisfied check, and neither CONVERGED nor FAILED is set
  // on an error record.
  typedef struct packed {
    logic               sat;
    logic               error;
    logic [2:0]         osd;
    logic [LEG_W-1:0]   found;
    logic [UNSAT_W-1:0] unsat;
  } summary_t;

  summary_t summaries  [$];
  summary_t head;
  logic     have_head;
  logic     head_error;
  logic [2:0] record_osd;

  assign have_head = summaries.size() != 0;
  assign head      = have_head ? summaries[0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summaries.delete();
      head_error <= 1'b0;
      record_osd <= '0;
    end else begin
      if (pop && beat_q == 0) begin
        head_error <= m_res_tdata[ERROR_BIT];
        record_osd <= m_res_tdata[OSD_LSB+:3];
      end
      if (record_end && have_head) void'(summaries.pop_front());
      if (leg_win_done && !cmt_front_valid) begin
        summaries.push_back('{sat: !leg_win_error && sel_best_unsat == '0, error: leg_win_error,
                            osd: leg_win_osd, found: sel_found, unsat: sel_best_unsat});
      end
    end
  end

  a_record_has_summary :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid |-> have_head)
  else $error("record beat without a window summary");

  a_converged_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && beat_q == 0 && m_res_tdata[CONV_BIT] |-> head.sat)
  else $error("CONVERGED set, but the selector's best had %0d unsatisfied checks", head.unsat);

  a_converged_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && beat_q == 0 && !m_res_tdata[ERROR_BIT] |->
      m_res_tdata[CONV_BIT] == head.sat && m_res_tdata[FAIL_BIT] == !head.sat)
  else
    $error(
        "CONVERGED %0b FAILED %0b against a best of %0d unsatisfied checks",
        m_res_tdata[CONV_BIT],
        m_res_tdata[FAIL_BIT],
        head.unsat
    );

  a_converged_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && beat_q == 0 && m_res_tdata[ERROR_BIT] |->
      !m_res_tdata[CONV_BIT] && !m_res_tdata[FAIL_BIT])
  else $error("error record with CONVERGED or FAILED set");

  a_converged_error_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && beat_q == 0 && head.error |-> m_res_tdata[ERROR_BIT])
  else $error("error summary reported without ERROR");

  // The outcome of the post-processor rides in beat 0 and goes to the
  // statistics with the window's end. An error record carries none, also
  // when the OUTPUT pass turned a decoded window into one.
  a_osd_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && beat_q == 0 |->
      m_res_tdata[OSD_LSB+:3] == (m_res_tdata[ERROR_BIT] ? 3'd0 : head.osd))
  else $error("OSD field %0d against an outcome of %0d", m_res_tdata[OSD_LSB+:3], head.osd);

  a_osd_to_host :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_win_done |-> cmt_win_osd == record_osd)
  else $error("outcome %0d to the host, %0d in the record", cmt_win_osd, record_osd);

  a_converged_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && beat_q == 2 && !head_error |->
      m_res_tdata[UNSAT_LSB+:UNSAT_W] == head.unsat && m_res_tdata[SOLS_LSB+:LEG_W] == head.found)
  else $error("UNSAT or SOLUTIONS differ from the selector's values at the summary");

endmodule
