// ============================================================================
// lbp_sched_reference.svh : scheduler reference state and invariants
// ============================================================================

// Included in a formal harness that names its lbp_sched instance dut and
// declares the scheduler's outputs, l_it_fixed and the size localparams.

  // Expected address of the next ITER or MARK read at HZ, those segments
  // between that read and OUT, and segments counted per pass. ITER and MARK
  // segments are written back, the other modes end at RX.
  function automatic logic write_mode(input logic [LBP_CTL_MODE_W-1:0] mode);
    return mode == LBP_MODE_ITER || mode == LBP_MODE_MARK_NEAR || mode == LBP_MODE_MARK_FAR;
  endfunction

  logic hz_read;
  logic [ADDR_W-1:0] hz_expected = '0;
  logic [COUNT_W-1:0] segs_out;
  logic [COUNT_W-1:0] queue_held;
  logic [TOTAL_W-1:0] issued = '0;
  logic [TOTAL_W-1:0] written = '0;
  logic iter_pass = 1'b0;

  assign hz_read = sch_valid_hz && !sch_stall && write_mode(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);

  always @(posedge clk) begin
    if (!rst_n || sch_pass_start) begin
      hz_expected <= '0;
      issued      <= '0;
      written     <= '0;
    end else begin
      if (hz_read) begin
        hz_expected <= (hz_expected == ADDR_W'(l_it_fixed - 1)) ? '0 : hz_expected + 1'b1;
      end
      issued  <= issued + TOTAL_W'(hz_read);
      written <= written + TOTAL_W'(sch_valid_wb);
    end
    if (sch_pass_start) iter_pass <= write_mode(dut.pass_mode_q);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      segs_out   <= '0;
      queue_held <= '0;
    end else begin
      segs_out   <= segs_out + COUNT_W'(hz_read) - COUNT_W'(sch_valid_out);
      queue_held <= queue_held + COUNT_W'(sch_valid_cn2) - COUNT_W'(sch_valid_out);
    end
  end

  // Invariants that tie the scheduler to the reference state
  logic active;
  logic iter_active;
  logic rx_iter;
  logic [7:0] stage_sum;
  logic [7:0] ready_sum;
  logic [ADDR_W-1:0] end_addr;
  logic [ADDR_W-1:0] pc_expected;
  logic [ADDR_W-1:0] dec_expected;
  logic [ADDR_W-1:0] tf_expected;
  logic [9:0] out_expected;

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
    return (addr == end_addr) ? '0 : addr + 1'b1;
  endfunction

  assign active = dut.pass_active_q && !dut.pass_start_q;
  assign iter_active = active && write_mode(dut.pass_mode_q);
  assign rx_iter = write_mode(sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);
  assign end_addr = ADDR_W'(l_it_fixed - 1);
  assign stage_sum = 8'(sch_valid_dec) + 8'(sch_valid_pc) + 8'(sch_valid_hz) + 8'(sch_valid_rx) +
      8'(sch_valid_cn1) + 8'(sch_valid_cn2) + 8'(queue_held) + 8'(sch_valid_wx) +
      8'(sch_valid_wb) + 8'(dut.bit_retire_rx1_q) + 8'(dut.bit_retire_rx2_q);
  assign ready_sum = 8'(dut.ready_count_q) + 8'(dut.group_segs_q) +
      (dut.valid_fn_q ? 8'(dut.fn_segs_q) : 8'd0);
  assign pc_expected = sch_valid_hz ? next_addr(hz_expected) : hz_expected;
  assign dec_expected = sch_valid_pc ? next_addr(pc_expected) : pc_expected;
  assign tf_expected = sch_valid_dec ? next_addr(dec_expected) : dec_expected;
  assign out_expected = (10'(dut.out_addr_q) + 10'(segs_out)) % 10'(l_it_fixed);

  always @(posedge clk) begin
    if (rst_n) begin
      // Counts of the pipeline, the OUT queue and the flight
      p_queue_ptrs : assert (dut.queue_wr_q - dut.queue_rd_q == queue_held[PTR_W-1:0] &&
                             queue_held <= FLIGHT);
      p_queue_ready : assert (8'(queue_held) == ready_sum && dut.ready_count_q <= FLIGHT &&
                              dut.group_segs_q <= FLIGHT && dut.fn_segs_q <= FLIGHT &&
                              sch_valid_out == (dut.ready_count_q != '0));
      p_flight_count : assert (8'(dut.flight_count_q) == stage_sum && dut.flight_count_q <= FLIGHT);
      p_segs_out : assert (segs_out == COUNT_W'(sch_valid_rx && rx_iter) + COUNT_W'(sch_valid_cn1) +
                           COUNT_W'(sch_valid_cn2) + queue_held);
      p_written_count : assert (issued - written == TOTAL_W'(segs_out) + TOTAL_W'(sch_valid_wx) +
                                TOTAL_W'(sch_valid_wb));

      // Stall terms, loaded ahead of the flags they stand for
      p_stall_iter : assert (sch_stall_iter == (!dut.pass_flood_q &&
                             dut.pass_mode_q == LBP_MODE_ITER && sch_valid_hz &&
                             !dut.pass_abort_q));
      p_stall_scan : assert (sch_stall_scan == (dut.pass_mode_q == LBP_MODE_SCAN &&
                             sch_valid_hz && !dut.pass_abort_q));

      // Idle scheduler and pass start
      if (!dut.pass_active_q) begin
        p_idle : assert (dut.flight_count_q == '0 && !dut.iss_active_q && !dut.pass_start_q);
      end
      if (dut.pass_start_q) begin
        p_start : assert (dut.flight_count_q == '0 && !dut.decide_q && dut.out_addr_q == '0);
        if (dut.pass_mode_q != LBP_MODE_OUTPUT) begin
          p_start_walk : assert (dut.iss_addr_q == '0 && dut.iss_end_q == end_addr);
        end
      end

      // Modes: one pass in flight at a time
      if (active) begin
        if (sch_valid_dec) p_mode_dec : assert (dut.ctl_dec_q[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == dut.pass_mode_q);
        if (sch_valid_pc) p_mode_pc : assert (sch_ctl_pc[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == dut.pass_mode_q);
        if (sch_valid_hz) p_mode_hz : assert (sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == dut.pass_mode_q);
        if (sch_valid_rx) p_mode_rx : assert (sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == dut.pass_mode_q);
        p_iter_pass : assert (iter_pass == write_mode(dut.pass_mode_q));
      end
      p_mode_range : assert (dut.pass_mode_q <= LBP_MODE_SCAN && (!dut.pass_run_q ||
                             (dut.pass_mode_q == LBP_MODE_ITER && !dut.pass_flood_q)));
      if (sch_valid_cn1 || sch_valid_cn2 || queue_held != '0 || sch_valid_wx || sch_valid_wb) begin
        p_mode_back : assert (iter_active);
      end
      if (dut.bit_retire_rx1_q || dut.bit_retire_rx2_q) begin
        p_mode_bits : assert (active && !write_mode(dut.pass_mode_q));
      end

      // Address walk of an ITER or MARK pass, from OUT back to TF
      if (iter_active) begin
        p_walk_end : assert (dut.iss_end_q == end_addr && hz_expected <= end_addr &&
                             dut.out_addr_q <= end_addr);
        if (sch_valid_hz) p_walk_hz : assert (sch_addr_hz == hz_expected);
        if (sch_valid_pc) p_walk_pc : assert (sch_addr_pc == pc_expected);
        if (sch_valid_dec) p_walk_dec : assert (dut.addr_dec_q == dec_expected);
        if (dut.iss_active_q) p_walk_tf : assert (dut.iss_addr_q == tf_expected);
        p_walk_out : assert (out_expected == 10'(hz_expected));
        // A pass that is not a layered run reads each address once
        if (!dut.pass_run_q) begin
          p_walk_once : assert (written <= issued && issued <= TOTAL_W'(l_it_fixed) &&
                                (issued == TOTAL_W'(l_it_fixed) ||
                                 TOTAL_W'(hz_expected) == issued) &&
                                issued + TOTAL_W'(sch_valid_hz) + TOTAL_W'(sch_valid_pc) +
                                TOTAL_W'(sch_valid_dec) + (dut.iss_active_q ?
                                TOTAL_W'(l_it_fixed) - TOTAL_W'(dut.iss_addr_q) : '0) <=
                                TOTAL_W'(l_it_fixed));
        end
        if (sch_valid_wx) begin
          p_walk_wx : assert (sch_addr_wx <= end_addr && next_addr(sch_addr_wx) == dut.out_addr_q);
        end
        if (sch_valid_wb) begin
          p_walk_wb : assert (sch_addr_wb <= end_addr &&
                              next_addr(sch_addr_wb) ==
                              (sch_valid_wx ? sch_addr_wx : dut.out_addr_q));
        end
      end

    end
  end
