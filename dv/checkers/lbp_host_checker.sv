// ============================================================================
// lbp_host_checker.sv : bound assertions for lbp_host
// ============================================================================

module lbp_host_checker #(
    parameter int LEGS_W = 5,
    parameter int CAPS_W = 128,
    parameter int CAP_W  = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic [      11:0] s_axil_awaddr,
    input logic              s_axil_wvalid,
    input logic              s_axil_wready,
    input logic [      31:0] s_axil_wdata,
    input logic [       3:0] s_axil_wstrb,
    input logic              s_axil_bvalid,
    input logic              s_axil_bready,
    input logic [       1:0] s_axil_bresp,
    input logic              s_axil_arvalid,
    input logic              s_axil_arready,
    input logic [      11:0] s_axil_araddr,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready,
    input logic [      31:0] s_axil_rdata,
    input logic [       1:0] s_axil_rresp,
    input logic              irq,
    input logic              host_job_start,
    input logic [      15:0] host_job_id,
    input logic [      15:0] host_job_windows,
    input logic [      31:0] host_job_seed,
    input logic              host_job_dump,
    input logic [LEGS_W-1:0] host_cfg_legs,
    input logic [LEGS_W-1:0] host_cfg_sol_target,
    input logic [CAPS_W-1:0] host_cfg_caps,
    input logic [       4:0] host_cfg_norm_a,
    input logic [       3:0] host_cfg_norm_b,
    input logic              host_cfg_flooding,
    input logic [       7:0] host_cfg_gamma_min,
    input logic [       7:0] host_cfg_gamma_max,
    input logic              host_load_start,
    input logic              host_swap_pending,
    input logic              host_job_running,
    input logic              ldr_busy,
    input logic              ldr_done,
    input logic              ldr_error,
    input logic              ctx_active_valid,
    input logic              ctx_swap_done,
    input logic              cmt_job_done,
    input logic              stat_latch,
    input logic              queue_push,
    input logic [      64:0] queue_push_desc,
    input logic [        4:0] irq_event,
    input logic [       10:0] err_event,
    input logic [        2:0] queue_count,
    input logic              host_cfg_osd_enable,
    input logic              host_cfg_osd_radius2,
    input logic [       4:0] host_cfg_osd_order,
    input logic [       6:0] host_cfg_osd_max_unsat,
    input logic [      31:0] dec_osd
);

  localparam int FAIR_LIMIT = 3;

  logic aw_taken;
  logic w_taken;
  logic ar_taken;
  logic job_open;
  logic load_open;

  // The internal reset can start low at power-on without a falling edge,
  // and then the flops reset only at the first clock edge, so that edge is
  // not checked
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_reset_quiet : assert property (@(posedge clk) reset_seen && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq && !host_job_start && !host_load_start && !host_swap_pending &&
      !host_job_running);

  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                   s_axil_rvalid, irq, host_job_start, host_load_start, host_swap_pending,
                   host_job_running}));

  // --------------------------------------------------------------------------
  // AXI4-Lite handshakes
  // --------------------------------------------------------------------------
  // Master side, held until accepted
  a_aw_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}));
  a_ar_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // Slave side, held until taken
  a_b_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  a_r_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));
  a_b_okay : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == 2'b00);
  a_r_okay : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // One write and one read at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
      ar_taken <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        aw_taken <= 1'b0;
        w_taken  <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_taken <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_taken <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready) ar_taken <= 1'b0;
      else if (s_axil_arvalid && s_axil_arready) ar_taken <= 1'b1;
    end
  end

  a_one_aw : assert property (@(posedge clk) disable iff (!rst_n) aw_taken |-> !s_axil_awready);
  a_one_w : assert property (@(posedge clk) disable iff (!rst_n) w_taken |-> !s_axil_wready);
  a_one_ar : assert property (@(posedge clk) disable iff (!rst_n) ar_taken |-> !s_axil_arready);
  a_b_after_both : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_taken && w_taken);
  a_r_after_ar : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> ar_taken);

  // Response waits under a fair master. The formal proof assumes BREADY and
  // RREADY are never low for more than FAIR_LIMIT cycles in a row, and the
  // testbench masters may stall longer, so each bound is claimed only for a
  // wait in which every READY-low run stayed within FAIR_LIMIT. The low
  // counts are those of the cycles before the current one.
  int b_low;
  int r_low;
  int b_late;
  int r_late;
  int ar_late;
  int b_low_peak;
  int r_low_peak;
  int ar_r_low_peak;
  logic b_waiting;
  logic r_waiting;
  logic ar_waiting;
  logic b_fair;
  logic r_fair;
  logic ar_fair;

  assign b_waiting  = aw_taken && w_taken && !(s_axil_bvalid && s_axil_bready);
  assign r_waiting  = ar_taken && !(s_axil_rvalid && s_axil_rready);
  assign ar_waiting = s_axil_arvalid && !s_axil_arready;
  assign b_fair     = b_low_peak <= FAIR_LIMIT && b_low <= FAIR_LIMIT;
  assign r_fair     = r_low_peak <= FAIR_LIMIT && r_low <= FAIR_LIMIT;
  assign ar_fair    = ar_r_low_peak <= FAIR_LIMIT && r_low <= FAIR_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_low         <= 0;
      r_low         <= 0;
      b_late        <= 0;
      r_late        <= 0;
      ar_late       <= 0;
      b_low_peak    <= 0;
      r_low_peak    <= 0;
      ar_r_low_peak <= 0;
    end else begin
      b_low         <= s_axil_bready ? 0 : b_low + 1;
      r_low         <= s_axil_rready ? 0 : r_low + 1;
      b_late        <= b_waiting ? b_late + 1 : 0;
      r_late        <= r_waiting ? r_late + 1 : 0;
      ar_late       <= ar_waiting ? ar_late + 1 : 0;
      b_low_peak    <= b_waiting ? ((b_low > b_low_peak) ? b_low : b_low_peak) : 0;
      r_low_peak    <= r_waiting ? ((r_low > r_low_peak) ? r_low : r_low_peak) : 0;
      ar_r_low_peak <= ar_waiting ? ((r_low > ar_r_low_peak) ? r_low : ar_r_low_peak) : 0;
    end
  end

  // B within one cycle of AW and W plus the BREADY stall, R in the cycle
  // after AR plus the RREADY stall, and AR held off only by an R that
  // RREADY holds
  a_b_bound : assert property (@(posedge clk) disable iff (!rst_n)
      b_fair |-> b_late <= b_low + 1 && b_late <= FAIR_LIMIT + 1);
  a_r_bound : assert property (@(posedge clk) disable iff (!rst_n)
      r_fair |-> r_late <= r_low && r_late <= FAIR_LIMIT);
  a_ar_bound : assert property (@(posedge clk) disable iff (!rst_n)
      ar_fair |-> ar_late <= FAIR_LIMIT + 1 && (!ar_waiting || ar_late <= r_low));

  c_b_wait_fair : cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && s_axil_bready && b_late >= 2 && b_fair);
  c_r_wait_fair : cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rready && r_late >= 1 && r_fair);
  c_ar_wait_fair : cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready && ar_late >= 1 && ar_fair);

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= 1'b0;
    end else if (host_job_start) begin
      job_open <= 1'b1;
    end else if (cmt_job_done) begin
      job_open <= 1'b0;
    end
  end

  a_start_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |=> !host_job_start);
  a_start_idle : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |-> !job_open);
  a_start_context : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |-> $past(ctx_active_valid));
  a_start_windows : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |-> host_job_windows != 16'd0);

  // The statistics delay the input stall term by the four cycles from the
  // last record beat to the latch, two of them from here
  a_stat_latch_offset : assert property (@(posedge clk) disable iff (!rst_n)
      stat_latch |-> $past(cmt_job_done, 2));

  // Every queued descriptor starts one job, in push order
  logic [64:0] job_model[$];
  logic [64:0] job_head;
  logic        job_model_empty;

  assign job_model_empty = job_model.size() == 0;
  assign job_head        = job_model_empty ? '0 : job_model[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_model.delete();
    end else begin
      if (host_job_start && !job_model_empty) void'(job_model.pop_front());
      if (queue_push) job_model.push_back(queue_push_desc);
    end
  end

  a_job_order : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |-> !job_model_empty &&
      {host_job_dump, host_job_seed, host_job_windows, host_job_id} == job_head);

  // Settings and descriptor hold for the whole job
  a_settings_hold : assert property (@(posedge clk) disable iff (!rst_n)
      job_open && !host_job_start |-> $stable({host_cfg_legs, host_cfg_sol_target, host_cfg_caps,
      host_cfg_norm_a, host_cfg_norm_b, host_cfg_flooding, host_cfg_gamma_min,
      host_cfg_gamma_max, host_job_id, host_job_windows, host_job_seed, host_job_dump}));
  a_osd_hold : assert property (@(posedge clk) disable iff (!rst_n)
      job_open && !host_job_start |-> $stable({host_cfg_osd_enable, host_cfg_osd_radius2,
      host_cfg_osd_order, host_cfg_osd_max_unsat}));

  // DEC_OSD as it stood when the job was taken from the queue, with
  // CS_ORDER held to 16 and MAX_UNSAT to 1 .. 64
  logic [4:0] osd_order_raw;
  logic [6:0] osd_unsat_raw;
  logic [4:0] osd_order_legal;
  logic [6:0] osd_unsat_legal;

  assign osd_order_raw   = dec_osd[20:16];
  assign osd_unsat_raw   = dec_osd[30:24];
  assign osd_order_legal = (osd_order_raw > 5'd16) ? 5'd16 : osd_order_raw;
  assign osd_unsat_legal = (osd_unsat_raw == 7'd0) ? 7'd1 :
      (osd_unsat_raw > 7'd64) ? 7'd64 : osd_unsat_raw;

  a_osd_latch : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |-> host_cfg_osd_enable == $past(dec_osd[0]) &&
      host_cfg_osd_radius2 == $past(dec_osd[8]) && host_cfg_osd_order == $past(osd_order_legal) &&
      host_cfg_osd_max_unsat == $past(osd_unsat_legal))
  else $error("DEC_OSD not copied at the job start");

  a_osd_range : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start || job_open |-> host_cfg_osd_order <= 5'd16 &&
      host_cfg_osd_max_unsat >= 7'd1 && host_cfg_osd_max_unsat <= 7'd64);

  a_legs_range : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |-> host_cfg_legs >= 1 && host_cfg_legs <= 16);
  a_target_range : assert property (@(posedge clk) disable iff (!rst_n)
      host_job_start |-> host_cfg_sol_target >= 1 && host_cfg_sol_target <= 16);

  for (genvar leg = 0; leg < CAPS_W / CAP_W; leg++) begin : g_cap
    a_cap_nonzero : assert property (@(posedge clk) disable iff (!rst_n)
        host_job_start |-> host_cfg_caps[leg*CAP_W+:CAP_W] != '0);
  end

  // --------------------------------------------------------------------------
  // Loads and swaps
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open <= 1'b0;
    end else if (host_load_start) begin
      load_open <= 1'b1;
    end else if (ldr_done || ldr_error) begin
      load_open <= 1'b0;
    end
  end

  a_load_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      host_load_start |=> !host_load_start);
  a_load_idle : assert property (@(posedge clk) disable iff (!rst_n)
      host_load_start |-> !load_open && !ldr_busy);
  a_load_no_swap : assert property (@(posedge clk) disable iff (!rst_n)
      host_load_start |-> !host_swap_pending);

  // A pending swap ends only with its completion
  a_swap_hold : assert property (@(posedge clk) disable iff (!rst_n)
      $fell(host_swap_pending) |-> $past(ctx_swap_done));
  a_swap_no_load : assert property (@(posedge clk) disable iff (!rst_n)
      host_swap_pending |-> !load_open);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  localparam int QUEUE_DEPTH = 4;

  c_irq_job_done : cover property (@(posedge clk) disable iff (!rst_n) irq_event[0]);
  c_irq_job_error : cover property (@(posedge clk) disable iff (!rst_n) irq_event[1]);
  c_irq_load_done : cover property (@(posedge clk) disable iff (!rst_n) irq_event[2]);
  c_irq_load_error : cover property (@(posedge clk) disable iff (!rst_n) irq_event[3]);
  c_irq_swap_done : cover property (@(posedge clk) disable iff (!rst_n) irq_event[4]);

  c_err_conflict : cover property (@(posedge clk) disable iff (!rst_n) err_event[0]);
  c_err_watchdog : cover property (@(posedge clk) disable iff (!rst_n) err_event[1]);
  c_err_framing : cover property (@(posedge clk) disable iff (!rst_n) err_event[2]);
  c_err_queue_full : cover property (@(posedge clk) disable iff (!rst_n) err_event[3]);
  c_err_bad_descriptor : cover property (@(posedge clk) disable iff (!rst_n) err_event[4]);
  c_err_header : cover property (@(posedge clk) disable iff (!rst_n) err_event[5]);
  c_err_prior : cover property (@(posedge clk) disable iff (!rst_n) err_event[6]);
  c_err_crc : cover property (@(posedge clk) disable iff (!rst_n) err_event[7]);
  c_err_rresp : cover property (@(posedge clk) disable iff (!rst_n) err_event[8]);
  c_err_swap_rejected : cover property (@(posedge clk) disable iff (!rst_n) err_event[9]);
  c_err_load_rejected : cover property (@(posedge clk) disable iff (!rst_n) err_event[10]);

  c_job_queue_full : cover property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) == QUEUE_DEPTH);

endmodule
