// ============================================================================
// lbp_host_stats.v : per-job statistics and window latency
// ============================================================================

module lbp_host_stats (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        stat_clear,
    input  wire        stat_count,
    input  wire        stat_latch,
    input  wire [15:0] stat_job_id,
    input  wire        ing_win_complete,
    input  wire [31:0] ing_win_age,
    input  wire        ing_in_stall,
    input  wire        sch_hold_cycle,
    input  wire        cmt_win_done,
    input  wire        cmt_win_converged,
    input  wire        cmt_win_failed,
    input  wire [ 4:0] cmt_win_legs,
    input  wire [11:0] cmt_win_iters,
    input  wire [ 2:0] cmt_win_osd,
    input  wire        cmt_out_stall,
    output wire [15:0] stat_job,
    output wire [31:0] stat_windows,
    output wire [31:0] stat_iters,
    output wire [31:0] stat_legs,
    output wire [31:0] stat_sat,
    output wire [31:0] stat_fail,
    output wire [31:0] stat_latency,
    output wire [31:0] stat_holds,
    output wire [31:0] stat_in_stall,
    output wire [31:0] stat_out_stall,
    output wire [31:0] stat_osd_run,
    output wire [31:0] stat_osd_sat
);

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam integer TS_DEPTH = 4;
  localparam integer TS_PTR_W = 2;
  localparam [TS_PTR_W:0] TS_FULL = TS_DEPTH[TS_PTR_W:0];
  localparam [TS_PTR_W-1:0] TS_PTR_ONE = 1;
  localparam [TS_PTR_W:0] TS_COUNT_ONE = 1;

  // Post-processor outcomes of a record
  localparam [2:0] OSD_INCONSISTENT = 3'd2;
  localparam [2:0] OSD_SOLVED = 3'd3;
  localparam [2:0] OSD_NOT_BETTER = 3'd4;

  // Counters saturate instead of wrapping
  function [31:0] sat_add;
    input [31:0] count;
    input [11:0] amount;
    reg [32:0] sum;
    begin
      sum     = {1'b0, count} + {21'd0, amount};
      sat_add = sum[32] ? COUNT_MAX : sum[31:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Window timestamps
  // --------------------------------------------------------------------------
  // A window can complete while older records are still leaving, so the
  // acceptance cycles of the windows' last beats wait in a small queue until
  // their record ends. The ingest reports how long before the complete
  // pulse that beat was accepted. The queue is emptied when a job ends,
  // which drops windows whose record an error replaced.
  //
  // The age is registered before use to keep its subtraction out of the
  // ring read path. Both ends of a latency are then taken one cycle late:
  // the queue holds the cycle after the acceptance, and the pop comes with
  // cmt_win_done, one cycle after the last record beat. A whole decode lies
  // between a window's complete pulse and its record, so its push always
  // comes first.
  reg  [        31:0] ts_cycle_q;
  reg                 ts_complete_q;
  reg  [        31:0] ts_age_q;
  reg  [        31:0] ts_mem_q      [0:TS_DEPTH-1];
  reg  [TS_PTR_W-1:0] ts_wr_ptr_q;
  reg  [TS_PTR_W-1:0] ts_rd_ptr_q;
  reg  [  TS_PTR_W:0] ts_count_q;
  wire                ts_push;
  wire                ts_pop;
  reg                 lat_valid_q;
  reg  [        31:0] lat_value_q;

  assign ts_push = ts_complete_q & (ts_count_q != TS_FULL);
  assign ts_pop  = stat_count & cmt_win_done & (ts_count_q != {(TS_PTR_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_cycle_q    <= 32'd0;
      ts_complete_q <= 1'b0;
      ts_age_q      <= 32'd0;
      ts_wr_ptr_q   <= {TS_PTR_W{1'b0}};
      ts_rd_ptr_q   <= {TS_PTR_W{1'b0}};
      ts_count_q    <= {(TS_PTR_W + 1) {1'b0}};
      lat_valid_q   <= 1'b0;
      lat_value_q   <= 32'd0;
    end else begin
      ts_cycle_q    <= ts_cycle_q + 32'd1;
      ts_complete_q <= ing_win_complete;
      if (ing_win_complete) begin
        ts_age_q <= ing_win_age;
      end
      lat_valid_q <= ts_pop;
      if (ts_pop) begin
        lat_value_q <= ts_cycle_q - ts_mem_q[ts_rd_ptr_q];
      end

      if (stat_latch) begin
        ts_wr_ptr_q <= {TS_PTR_W{1'b0}};
        ts_rd_ptr_q <= {TS_PTR_W{1'b0}};
        ts_count_q  <= {(TS_PTR_W + 1) {1'b0}};
      end else begin
        if (ts_push) begin
          ts_wr_ptr_q <= ts_wr_ptr_q + TS_PTR_ONE;
        end
        if (ts_pop) begin
          ts_rd_ptr_q <= ts_rd_ptr_q + TS_PTR_ONE;
        end
        case ({
          ts_push, ts_pop
        })
          2'b10:   ts_count_q <= ts_count_q + TS_COUNT_ONE;
          2'b01:   ts_count_q <= ts_count_q - TS_COUNT_ONE;
          default: ts_count_q <= ts_count_q;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (ts_push) begin
      ts_mem_q[ts_wr_ptr_q] <= ts_cycle_q - ts_age_q;
    end
  end

  // --------------------------------------------------------------------------
  // Job counters
  // --------------------------------------------------------------------------
  reg  [31:0] acc_windows_q;
  reg  [31:0] acc_iters_q;
  reg  [31:0] acc_legs_q;
  reg  [31:0] acc_sat_q;
  reg  [31:0] acc_fail_q;
  reg  [31:0] acc_latency_q;
  reg  [31:0] acc_holds_q;
  reg  [31:0] acc_out_stall_q;
  reg  [31:0] acc_osd_run_q;
  reg  [31:0] acc_osd_sat_q;
  wire        win_count;
  wire        osd_run;
  wire        osd_solved;

  assign win_count = stat_count & cmt_win_done;
  assign osd_solved = cmt_win_osd == OSD_SOLVED;
  assign osd_run = (cmt_win_osd == OSD_INCONSISTENT) | osd_solved | (cmt_win_osd == OSD_NOT_BETTER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_windows_q   <= 32'd0;
      acc_iters_q     <= 32'd0;
      acc_legs_q      <= 32'd0;
      acc_sat_q       <= 32'd0;
      acc_fail_q      <= 32'd0;
      acc_latency_q   <= 32'd0;
      acc_holds_q     <= 32'd0;
      acc_out_stall_q <= 32'd0;
      acc_osd_run_q   <= 32'd0;
      acc_osd_sat_q   <= 32'd0;
    end else if (stat_clear) begin
      acc_windows_q   <= 32'd0;
      acc_iters_q     <= 32'd0;
      acc_legs_q      <= 32'd0;
      acc_sat_q       <= 32'd0;
      acc_fail_q      <= 32'd0;
      acc_latency_q   <= 32'd0;
      acc_holds_q     <= 32'd0;
      acc_out_stall_q <= 32'd0;
      acc_osd_run_q   <= 32'd0;
      acc_osd_sat_q   <= 32'd0;
    end else begin
      if (win_count) begin
        acc_windows_q <= sat_add(acc_windows_q, 12'd1);
        acc_iters_q   <= sat_add(acc_iters_q, cmt_win_iters);
        acc_legs_q    <= sat_add(acc_legs_q, {7'd0, cmt_win_legs});
        acc_sat_q     <= sat_add(acc_sat_q, {11'd0, cmt_win_converged});
        acc_fail_q    <= sat_add(acc_fail_q, {11'd0, cmt_win_failed});
        acc_osd_run_q <= sat_add(acc_osd_run_q, {11'd0, osd_run});
        acc_osd_sat_q <= sat_add(acc_osd_sat_q, {11'd0, osd_solved});
      end
      // The latency of a window is taken one cycle after its record ends
      if (lat_valid_q && lat_value_q > acc_latency_q) begin
        acc_latency_q <= lat_value_q;
      end
      if (stat_count) begin
        acc_holds_q     <= sat_add(acc_holds_q, {11'd0, sch_hold_cycle});
        acc_out_stall_q <= sat_add(acc_out_stall_q, {11'd0, cmt_out_stall});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input stalls
  // --------------------------------------------------------------------------
  // The input stall count of a job closes in the cycle in which the port
  // accepts the last beat of its last record. The latch comes four cycles
  // after that acceptance (two in the commit unit up to cmt_job_done, two in
  // the host), so the stall term is delayed by the same four cycles and runs
  // on across job starts and idle time. The ingest registers the term, which
  // is the first of the four.
  localparam integer IN_STALL_DELAY = 3;

  reg  [IN_STALL_DELAY-1:0] in_stall_pipe_q;
  reg  [              31:0] acc_in_stall_q;
  wire                      in_stall_late;
  wire [              31:0] in_stall_total;

  assign in_stall_late  = in_stall_pipe_q[IN_STALL_DELAY-1];
  assign in_stall_total = sat_add(acc_in_stall_q, {11'd0, in_stall_late});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stall_pipe_q <= {IN_STALL_DELAY{1'b0}};
      acc_in_stall_q  <= 32'd0;
    end else begin
      in_stall_pipe_q <= {in_stall_pipe_q[IN_STALL_DELAY-2:0], ing_in_stall};
      if (stat_latch) begin
        acc_in_stall_q <= 32'd0;
      end else begin
        acc_in_stall_q <= in_stall_total;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers seen by software
  // --------------------------------------------------------------------------
  reg [15:0] reg_job_q;
  reg [31:0] reg_windows_q;
  reg [31:0] reg_iters_q;
  reg [31:0] reg_legs_q;
  reg [31:0] reg_sat_q;
  reg [31:0] reg_fail_q;
  reg [31:0] reg_latency_q;
  reg [31:0] reg_holds_q;
  reg [31:0] reg_in_stall_q;
  reg [31:0] reg_out_stall_q;
  reg [31:0] reg_osd_run_q;
  reg [31:0] reg_osd_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_job_q       <= 16'd0;
      reg_windows_q   <= 32'd0;
      reg_iters_q     <= 32'd0;
      reg_legs_q      <= 32'd0;
      reg_sat_q       <= 32'd0;
      reg_fail_q      <= 32'd0;
      reg_latency_q   <= 32'd0;
      reg_holds_q     <= 32'd0;
      reg_in_stall_q  <= 32'd0;
      reg_out_stall_q <= 32'd0;
      reg_osd_run_q   <= 32'd0;
      reg_osd_sat_q   <= 32'd0;
    end else if (stat_latch) begin
      reg_job_q       <= stat_job_id;
      reg_windows_q   <= acc_windows_q;
      reg_iters_q     <= acc_iters_q;
      reg_legs_q      <= acc_legs_q;
      reg_sat_q       <= acc_sat_q;
      reg_fail_q      <= acc_fail_q;
      reg_latency_q   <= acc_latency_q;
      reg_holds_q     <= acc_holds_q;
      reg_in_stall_q  <= in_stall_total;
      reg_out_stall_q <= acc_out_stall_q;
      reg_osd_run_q   <= acc_osd_run_q;
      reg_osd_sat_q   <= acc_osd_sat_q;
    end
  end

  assign stat_job       = reg_job_q;
  assign stat_windows   = reg_windows_q;
  assign stat_iters     = reg_iters_q;
  assign stat_legs      = reg_legs_q;
  assign stat_sat       = reg_sat_q;
  assign stat_fail      = reg_fail_q;
  assign stat_latency   = reg_latency_q;
  assign stat_holds     = reg_holds_q;
  assign stat_in_stall  = reg_in_stall_q;
  assign stat_out_stall = reg_out_stall_q;
  assign stat_osd_run   = reg_osd_run_q;
  assign stat_osd_sat   = reg_osd_sat_q;

endmodule
