// ============================================================================
// tb_common_rst_sync.sv : unit testbench for lbp_rst_sync
// ============================================================================

`include "lbp_seed.svh"

module tb_common_rst_sync;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int LANES = 2;
  localparam int LANE_STAGES[LANES] = '{2, 3};

  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_RESETS = 200;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int MIN_RELEASES = 100;
  localparam int MIN_GLITCHES = 20;

  logic             clk;
  bit               clock_run;
  // The testbench samples the reset it drives into asynchronous reset pins
  /* verilator lint_off SYNCASYNCNET */
  logic             rst_in_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  int               asserts;
  int               glitches;
  int               early_asserts;
  bit               failed;
  event             stimulus_done;
  wire  [LANES-1:0] lane_out_n;
  wire  [LANES-1:0] lane_done;

  // Clock
  // Edges stay on a fixed grid of HALF_PERIOD, also after a stop. Every
  // stimulus delay ends off that grid, because Verilator 5.052 can drop
  // another process's edge trigger when a delay ends on a clock edge.
  initial begin
    clk = 1'b0;
    clock_run = 1'b1;
    forever begin
      #HALF_PERIOD;
      if (clock_run) clk = ~clk;
    end
  end

  bind lbp_rst_sync lbp_rst_sync_checker #(
      .STAGES(STAGES)
  ) u_checker (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_out_n)
  );

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int unsigned process_seed(input int salt);
    return lbp_seed_from_name(lbp_seed_name()) ^ (salt * 32'h9e37_79b9);
  endfunction

  task automatic fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: %s", reason);
    end
    $finish;
  endtask

  // Move to a random point between clock edges, 1 to 3 units after one
  task automatic off_edge();
    if ($urandom_range(1) == 1) @(negedge clk);
    else @(posedge clk);
    repeat (1 + $urandom_range(2)) #1;
  endtask

  task automatic wait_released();
    while (lane_out_n != {LANES{1'b1}}) @(posedge clk);
  endtask

  // The watchdog counts in clock periods of time, so it also fires while
  // the clock is stopped.
  initial begin : p_watchdog
    #1;
    repeat (WATCHDOG_CYCLES) #(2 * HALF_PERIOD);
    fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin : p_stimulus
    int hold;
    $display("seed name %s, seed %08h", lbp_seed_name(), lbp_seed_from_name(lbp_seed_name()));
    process::self().srandom(process_seed(1));

    // Power-up reset
    #1 rst_in_n = 1'b0;
    asserts++;
    repeat (3) @(posedge clk);
    off_edge();
    rst_in_n = 1'b1;
    wait_released();

    // Random resets, with pulses shorter than a cycle and new assertions
    // while the synchronizer counts
    for (int index = 0; index < RANDOM_RESETS; index++) begin
      repeat ($urandom_range(6)) @(posedge clk);
      off_edge();
      if (lane_out_n != {LANES{1'b1}}) early_asserts++;
      rst_in_n = 1'b0;
      asserts++;
      hold = $urandom_range(5);
      if (hold == 0) begin
        #1 rst_in_n = 1'b1;
        glitches++;
      end else begin
        repeat (hold) @(posedge clk);
        off_edge();
        rst_in_n = 1'b1;
      end
    end
    wait_released();

    // Stopped clock: assertion must reach the output without a clock, and
    // release must wait for the clock
    @(negedge clk);
    #1 clock_run = 1'b0;
    #(4 * HALF_PERIOD + 2) rst_in_n = 1'b0;
    asserts++;
    #1;
    if (lane_out_n != '0) fail("reset not asserted while the clock is stopped");
    #(4 * HALF_PERIOD) rst_in_n = 1'b1;
    #(4 * HALF_PERIOD);
    if (lane_out_n != '0) fail("reset released while the clock is stopped");
    clock_run = 1'b1;
    wait_released();

    repeat (8) @(posedge clk);
    if (glitches < MIN_GLITCHES) fail($sformatf("only %0d short pulses", glitches));
    if (early_asserts == 0) fail("no assertion while the synchronizer counted");
    $display("%0d assertions, %0d short pulses, %0d during the count", asserts, glitches,
             early_asserts);
    -> stimulus_done;
    #1;
    if (lane_done != {LANES{1'b1}}) fail("lane totals not met");
    $display("TEST PASSED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int STAGES = LANE_STAGES[lane];

    logic rst_out_n;
    bit   samples       [$];
    int   releases;
    int   domain_count;
    int   out_high_edges;
    bit   done;

    assign lane_out_n[lane] = rst_out_n;
    assign lane_done[lane]  = done;

    lbp_rst_sync #(
        .STAGES(STAGES)
    ) u_dut (
        .clk      (clk),
        .rst_in_n (rst_in_n),
        .rst_out_n(rst_out_n)
    );

    // Reference: rst_in_n as sampled by the last STAGES clock edges since it
    // was last asserted
    function automatic bit expected_out();
      if (!rst_in_n || samples.size() != STAGES) return 1'b0;
      foreach (samples[index]) if (!samples[index]) return 1'b0;
      return 1'b1;
    endfunction

    initial forever begin
      @(negedge rst_in_n);
      samples.delete();
      #1;
      if (rst_out_n) fail($sformatf("lane %0d: output not asserted with the input", lane));
    end

    initial forever begin
      @(posedge clk);
      samples.push_back(rst_in_n);
      if (samples.size() > STAGES) void'(samples.pop_front());
      out_high_edges = rst_out_n ? out_high_edges + 1 : 0;
    end

    initial forever begin
      @(posedge rst_out_n);
      releases++;
    end

    // A counter in the synchronized domain runs from the first edge after
    // release
    always @(posedge clk or negedge rst_out_n) begin
      if (!rst_out_n) domain_count <= 0;
      else domain_count <= domain_count + 1;
    end

    initial forever begin
      @(negedge clk);
      if (rst_out_n !== expected_out()) begin
        fail($sformatf("lane %0d: rst_out_n %0b, expected %0b", lane, rst_out_n, expected_out()));
      end
      if (rst_out_n && domain_count != out_high_edges) begin
        fail($sformatf("lane %0d: domain counted %0d edges after release, expected %0d", lane,
                       domain_count, out_high_edges));
      end
    end

    initial begin : p_done
      @stimulus_done;
      if (releases < MIN_RELEASES) fail($sformatf("lane %0d: only %0d releases", lane, releases));
      $display("lane %0d: %0d stages, %0d releases", lane, STAGES, releases);
      done = 1'b1;
    end
  end

endmodule
