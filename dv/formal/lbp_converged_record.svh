// ============================================================================
// lbp_converged_record.svh : converged flag model of the result record
// ============================================================================

// Included after lbp_commit_harness.svh in a formal harness that declares
// held, set from a window summary until the release of its window. The
// harness adds the front and record invariants p_front and p_record_error.

  // ==========================================================================
  // Window model
  // ==========================================================================
  // The selector's values taken with each summary, carried with the window
  // from the summary to its record. The record fields are checked where
  // the beats enter the output FIFO, whose order is proved by lbp_fifo.
  localparam logic [1:0] REC_IDLE = 2'd0;
  localparam logic [1:0] REC_EMIT = 2'd1;
  localparam logic [1:0] SRC_BEAT0 = 2'd0;
  localparam logic [1:0] SRC_BEAT2 = 2'd2;

  typedef struct packed {
    logic                   sat;
    logic                   error;
    logic [LBP_LEG_W-1:0]   found;
    logic [LBP_UNSAT_W-1:0] unsat;
  } summary_t;

  summary_t taken;
  summary_t front;
  summary_t record;
  logic record_sat_q;
  logic record_loaded;

  assign taken = '{
          sat: !leg_win_error && sel_best_unsat == '0,
          error: leg_win_error,
          found: sel_found,
          unsat: sel_best_unsat
      };

  always @(posedge clk) begin
    if (leg_win_done) front <= taken;
    if (dut.cmt_handoff) record <= front;
    if (!rst_n) begin
      record_sat_q  <= 1'b0;
      record_loaded <= 1'b0;
    end else begin
      if (dut.cmt_rec_accepted) record_sat_q <= record.sat;
      if (dut.cmt_handoff) record_loaded <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every summary is taken. A record beat 0 has CONVERGED set exactly when
  // its summary was not an error and the selector's best had no
  // unsatisfied check, FAILED set in the other non-error case, and neither
  // on an error record (an aborted OUTPUT pass turns the record into one).
  // Beat 2 carries the selector's UNSAT and SOLUTIONS of that cycle.
  logic [WORD_W-1:0] beat0;
  logic [WORD_W-1:0] beat2;
  logic push0;
  logic push2;
  logic beat0_error;

  assign beat0 = dut.cmt_rec_beat0_q;
  assign beat2 = dut.cmt_rec_beat2_q;
  assign push0 = dut.cmt_valid_pu && dut.cmt_src_pu == SRC_BEAT0;
  assign push2 = dut.cmt_valid_pu && dut.cmt_src_pu == SRC_BEAT2;
  assign beat0_error = beat0[LBP_REC_ERR_BIT];

  always @(posedge clk) begin
    if (rst_n) begin
      if (leg_win_done) p_done_taken : assert (!dut.cmt_front_valid_q);
      if (push0 && dut.cmt_data_pu[LBP_REC_CONV_BIT]) p_converged_source : assert (record.sat);
      if (push0 && !dut.cmt_data_pu[LBP_REC_ERR_BIT]) begin
        p_converged_exact :
        assert (dut.cmt_data_pu[LBP_REC_CONV_BIT] == record.sat &&
                                    dut.cmt_data_pu[LBP_REC_FAIL_BIT] == !record.sat);
      end
      if (push0 && dut.cmt_data_pu[LBP_REC_ERR_BIT]) begin
        p_error_quiet :
        assert (!dut.cmt_data_pu[LBP_REC_CONV_BIT] && !dut.cmt_data_pu[LBP_REC_FAIL_BIT]);
      end
      if (push0 && record.error) p_error_kept : assert (dut.cmt_data_pu[LBP_REC_ERR_BIT]);
      if (push2 && !beat0_error) begin
        p_fields_source :
        assert (dut.cmt_data_pu[LBP_REC_UNSAT_LSB+:LBP_UNSAT_W] == record.unsat &&
                                  dut.cmt_data_pu[LBP_REC_SOLS_LSB+:LBP_LEG_W] == record.found);
      end
      if (cmt_win_done && cmt_win_converged) p_win_converged : assert (record_sat_q);
    end
  end

  // Invariants that close the induction
  always @(posedge clk) begin
    if (rst_n) begin
      p_held :
      assert (held == (dut.cmt_front_valid_q || dut.cmt_release_q ||
                                (dut.cmt_rec_state_q != REC_IDLE && dut.cmt_rec_error_q)));
      if (dut.cmt_release_q || (dut.cmt_rec_state_q != REC_IDLE && dut.cmt_rec_error_q)) begin
        p_release_alone : assert (!dut.cmt_front_valid_q);
      end
      p_rec_state : assert (dut.cmt_rec_state_q <= 2'd2);
      p_error_last :
      assert ((!dut.cmt_rec_error_q || dut.cmt_rec_job_end_q) &&
                             (!dut.cmt_front_error_q || dut.cmt_front_last_q));
      if (dut.cmt_win_conv_q) p_win_state : assert (record_sat_q);
      p_fifo_flags :
      assert (dut.u_out_fifo.fifo_count_q <= 3'd4 &&
                             dut.u_out_fifo.fifo_valid_q == (dut.u_out_fifo.fifo_count_q != 3'd0));
      if (dut.cmt_valid_pu || dut.cmt_rec_state_q != REC_IDLE ||
          dut.u_out_fifo.fifo_count_q != 3'd0) begin
        p_record_loaded : assert (record_loaded);
      end
      if (record_loaded) begin
        if (!beat0_error) begin
          p_record_fields :
          assert (beat0[LBP_REC_CONV_BIT] == record.sat &&
                                    beat0[LBP_REC_FAIL_BIT] == !record.sat &&
                                    beat2[LBP_REC_UNSAT_LSB+:LBP_UNSAT_W] == record.unsat &&
                                    beat2[LBP_REC_SOLS_LSB+:LBP_LEG_W] == record.found);
        end else begin
          p_record_quiet : assert (!beat0[LBP_REC_CONV_BIT] && !beat0[LBP_REC_FAIL_BIT]);
        end
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      c_converged : cover (push0 && dut.cmt_data_pu[LBP_REC_CONV_BIT]);
      c_failed : cover (push0 && dut.cmt_data_pu[LBP_REC_FAIL_BIT]);
      c_abort_cleared : cover (push0 && record.sat && dut.cmt_data_pu[LBP_REC_ERR_BIT]);
      c_win_converged : cover (cmt_win_done && cmt_win_converged);
    end
  end
