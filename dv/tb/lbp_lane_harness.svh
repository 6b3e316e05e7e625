// ============================================================================
// lbp_lane_harness.svh : random, stream and drain phases of lane testbenches
// ============================================================================

// Included after lbp_seed.svh in a unit testbench that declares clk,
// rst_n, phase, cycle, stream_age, since_reset, resets_done, failed and
// lane_done, and the localparams RANDOM_CYCLES, STREAM_CYCLES,
// WATCHDOG_CYCLES, RESETS, PHASE_STREAM and PHASE_DRAIN.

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
