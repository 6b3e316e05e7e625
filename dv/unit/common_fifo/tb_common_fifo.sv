// ============================================================================
// tb_common_fifo.sv : unit testbench for lbp_fifo
// ============================================================================

`include "lbp_seed.svh"

module tb_common_fifo;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int LANES = 3;
  localparam int LANE_WIDTH[LANES] = '{8, 33, 16};
  localparam int LANE_DEPTH[LANES] = '{2, 4, 16};

  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_CYCLES = 20000;
  localparam int STREAM_CYCLES = 500;
  localparam int STREAM_WARMUP = 4;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int STALL_CYCLES = 2000;
  localparam int RESETS = 4;
  localparam int MIN_PUSHES = 2000;

  localparam int PHASE_RANDOM = 0;
  localparam int PHASE_STREAM = 1;
  localparam int PHASE_DRAIN = 2;

  logic             clk;
  // The testbench samples the reset it drives into asynchronous reset pins
  /* verilator lint_off SYNCASYNCNET */
  logic             rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  int               phase = PHASE_RANDOM;
  int               cycle;
  int               stream_age;
  int               since_reset;
  int               resets_done;
  bit               failed;
  wire  [LANES-1:0] lane_done;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  bind lbp_fifo lbp_fifo_checker #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_checker (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int unsigned process_seed(input int salt);
    return lbp_seed_from_name(lbp_seed_name()) ^ (salt * 32'h9e37_79b9);
  endfunction

  function automatic int pick_rate();
    int rates[5] = '{0, 20, 50, 80, 100};
    return rates[$urandom_range(4)];
  endfunction

  task automatic fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: %s", reason);
    end
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Clock edges, watchdog and reset
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
    stream_age <= (phase == PHASE_STREAM) ? stream_age + 1 : 0;
    if (cycle >= WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog expired after %0d cycles", cycle));
    end
  end

  // Reset is asserted between clock edges and released on an edge, as the
  // reset synchronizer does. Every delay ends clear of both clock edges,
  // because Verilator 5.052 can drop another process's edge trigger when a
  // delay ends at the same time.
  initial begin : p_reset
    int target;
    process::self().srandom(process_seed(1));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int index = 0; index < RESETS; index++) begin
      target = (index + 1) * RANDOM_CYCLES / (RESETS + 1);
      target += $urandom_range(RANDOM_CYCLES / (4 * (RESETS + 1)));
      while (cycle < target) @(posedge clk);
      if ($urandom_range(1) == 1) @(negedge clk);
      repeat (1 + $urandom_range(2)) #1;
      rst_n = 1'b0;
      repeat (1 + $urandom_range(4)) @(posedge clk);
      rst_n <= 1'b1;
      resets_done++;
    end
  end

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  initial begin : p_main
    $display("seed name %s, seed %08h", lbp_seed_name(), lbp_seed_from_name(lbp_seed_name()));
    while (cycle < RANDOM_CYCLES) @(posedge clk);
    phase <= PHASE_STREAM;
    repeat (STREAM_CYCLES) @(posedge clk);
    phase <= PHASE_DRAIN;
    wait (&lane_done);
    if (resets_done != RESETS) begin
      fail($sformatf("%0d of %0d resets applied", resets_done, RESETS));
    end
    $display("TEST PASSED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int WIDTH = LANE_WIDTH[lane];
    localparam int DEPTH = LANE_DEPTH[lane];
    localparam int COUNT_W = $clog2(DEPTH) + 1;

    logic               in_valid = 1'b0;
    logic               in_ready;
    logic [  WIDTH-1:0] in_data = '0;
    logic               out_valid;
    logic               out_ready = 1'b0;
    logic [  WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;

    logic [  WIDTH-1:0] expected       [$];
    int                 pushes = 0;
    int                 pops = 0;
    int                 full_pushes = 0;
    int                 first_access = 0;
    int                 last_pop_cycle = 0;
    bit                 done = 1'b0;

    assign lane_done[lane] = done;

    lbp_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int index = 0; index < WIDTH; index++) word[index] = 1'($urandom);
      return word;
    endfunction

    // Source
    // During reset the source always holds an item, so an access is offered
    // in the first cycle after every reset.
    initial begin : p_source
      automatic bit have_item = 1'b0;
      automatic int rate = 50;
      process::self().srandom(process_seed(16 * lane + 2));
      forever begin
        @(posedge clk);
        if (in_valid && in_ready) begin
          if (!rst_n) fail($sformatf("lane %0d: push accepted in reset", lane));
          if (int'(count) == DEPTH) full_pushes++;
          if (since_reset == 1) first_access++;
          expected.push_back(in_data);
          pushes++;
          have_item = 1'b0;
        end
        if (cycle % 256 == 0) rate = pick_rate();
        if (!have_item && (!rst_n || phase == PHASE_STREAM ||
                           (phase == PHASE_RANDOM && $urandom_range(99) < rate))) begin
          have_item = 1'b1;
          in_data <= random_word();
        end
        in_valid <= have_item;
      end
    end

    // Sink and reference
    initial begin : p_sink
      automatic int rate = 50;
      process::self().srandom(process_seed(16 * lane + 3));
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          expected.delete();
        end else if (out_valid && out_ready) begin
          if (expected.size() == 0) begin
            fail($sformatf("lane %0d: pop with an empty reference", lane));
          end else if (out_data !== expected[0]) begin
            fail($sformatf("lane %0d: popped %h, expected %h", lane, out_data, expected[0]));
          end
          void'(expected.pop_front());
          pops++;
          last_pop_cycle = cycle;
        end
        if (cycle % 192 == 0) rate = pick_rate();
        out_ready <= (phase != PHASE_RANDOM) || ($urandom_range(99) < rate);
      end
    end

    // State against the reference, between edges
    initial forever begin
      @(negedge clk);
      if (!rst_n) begin
        if (in_ready || out_valid || count != 0) begin
          fail($sformatf("lane %0d: ports not quiet in reset", lane));
        end
      end else begin
        if (int'(count) != expected.size()) begin
          fail($sformatf("lane %0d: count %0d, reference %0d", lane, count, expected.size()));
        end
        if (out_valid != (expected.size() != 0)) begin
          fail($sformatf("lane %0d: out_valid %0b with %0d queued", lane, out_valid,
                         expected.size()));
        end
        if (out_valid && out_data !== expected[0]) begin
          fail($sformatf("lane %0d: head %h, expected %h", lane, out_data, expected[0]));
        end
        if (since_reset == 0) begin
          if (in_ready) fail($sformatf("lane %0d: in_ready in the first cycle after reset", lane));
          if (!in_valid) fail($sformatf("lane %0d: no access offered after reset", lane));
        end else if (in_ready != (int'(count) < DEPTH || out_ready)) begin
          fail($sformatf("lane %0d: in_ready %0b at count %0d", lane, in_ready, count));
        end
        if (expected.size() != 0 && cycle - last_pop_cycle > STALL_CYCLES) begin
          fail($sformatf("lane %0d: no pop for %0d cycles", lane, STALL_CYCLES));
        end
        if (phase == PHASE_STREAM && stream_age > STREAM_WARMUP &&
            !(in_valid && in_ready && out_valid && out_ready)) begin
          fail($sformatf("lane %0d: bubble in streaming at count %0d", lane, count));
        end
      end
    end

    // Drain and totals
    initial begin : p_done
      wait (phase == PHASE_DRAIN);
      do @(negedge clk); while (in_valid || expected.size() != 0);
      if (pushes < MIN_PUSHES) fail($sformatf("lane %0d: only %0d pushes", lane, pushes));
      if (full_pushes == 0) fail($sformatf("lane %0d: no push into a full FIFO", lane));
      if (first_access != RESETS + 1) begin
        fail($sformatf("lane %0d: %0d of %0d accesses after reset taken at the second edge",
                       lane, first_access, RESETS + 1));
      end
      $display("lane %0d: width %0d depth %0d, %0d pushes, %0d pops, %0d pushes at full", lane,
               WIDTH, DEPTH, pushes, pops, full_pushes);
      done = 1'b1;
    end
  end

endmodule
