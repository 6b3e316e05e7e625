// ============================================================================
// tb_common_reg_slice.sv : unit testbench for lbp_reg_slice
// ============================================================================

`include "lbp_seed.svh"

module tb_common_reg_slice;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int LANES = 3;
  localparam int LANE_WIDTH[LANES] = '{1, 24, 70};

  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_CYCLES = 20000;
  localparam int STREAM_CYCLES = 500;
  localparam int STREAM_WARMUP = 4;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int STALL_CYCLES = 2000;
  localparam int RESETS = 4;
  localparam int MIN_TRANSFERS = 2000;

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

  bind lbp_reg_slice lbp_reg_slice_checker #(
      .WIDTH(WIDTH)
  ) u_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  `include "lbp_lane_harness.svh"

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int WIDTH = LANE_WIDTH[lane];

    logic             s_valid = 1'b0;
    logic             s_ready;
    logic [WIDTH-1:0] s_data = '0;
    logic             m_valid;
    logic             m_ready = 1'b0;
    logic [WIDTH-1:0] m_data;

    logic [WIDTH-1:0] expected       [$];
    int               pushes;
    int               pops;
    int               skid_fills;
    int               first_access;
    int               last_pop_cycle;
    bit               done;

    assign lane_done[lane] = done;

    lbp_reg_slice #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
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
        if (s_valid && s_ready) begin
          if (!rst_n) fail($sformatf("lane %0d: transfer accepted in reset", lane));
          if (m_valid && !m_ready) skid_fills++;
          if (since_reset == 1) first_access++;
          expected.push_back(s_data);
          pushes++;
          have_item = 1'b0;
        end
        if (cycle % 256 == 0) rate = pick_rate();
        if (!have_item && (!rst_n || phase == PHASE_STREAM ||
                           (phase == PHASE_RANDOM && $urandom_range(99) < rate))) begin
          have_item = 1'b1;
          s_data <= random_word();
        end
        s_valid <= have_item;
      end
    end

    // Sink and reference
    // m_ready moves between clock edges, once or twice a cycle, so a
    // combinational path to s_ready shows up as a change between edges.
    initial begin : p_sink
      automatic int rate = 50;
      int first_delay;
      process::self().srandom(process_seed(16 * lane + 3));
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          expected.delete();
        end else if (m_valid && m_ready) begin
          if (expected.size() == 0) begin
            fail($sformatf("lane %0d: transfer out with an empty reference", lane));
          end else if (m_data !== expected[0]) begin
            fail($sformatf("lane %0d: sent %h, expected %h", lane, m_data, expected[0]));
          end
          void'(expected.pop_front());
          pops++;
          last_pop_cycle = cycle;
        end
        if (cycle % 192 == 0) rate = pick_rate();
        first_delay = 1 + $urandom_range(2);
        repeat (first_delay) #1;
        m_ready = 1'($urandom);
        repeat (HALF_PERIOD + 1 - first_delay + $urandom_range(2)) #1;
        m_ready = (phase != PHASE_RANDOM) || ($urandom_range(99) < rate);
      end
    end

    // State against the reference, between edges
    initial forever begin
      @(negedge clk);
      if (!rst_n) begin
        if (s_ready || m_valid) fail($sformatf("lane %0d: ports not quiet in reset", lane));
      end else begin
        if (expected.size() > 2) begin
          fail($sformatf("lane %0d: %0d words inside the slice", lane, expected.size()));
        end
        if (m_valid != (expected.size() != 0)) begin
          fail($sformatf("lane %0d: m_valid %0b with %0d held", lane, m_valid, expected.size()));
        end
        if (m_valid && m_data !== expected[0]) begin
          fail($sformatf("lane %0d: head %h, expected %h", lane, m_data, expected[0]));
        end
        if (since_reset == 0) begin
          if (s_ready) fail($sformatf("lane %0d: s_ready in the first cycle after reset", lane));
          if (!s_valid) fail($sformatf("lane %0d: no access offered after reset", lane));
        end else if (s_ready != (expected.size() < 2)) begin
          fail($sformatf("lane %0d: s_ready %0b with %0d held", lane, s_ready, expected.size()));
        end
        if (expected.size() != 0 && cycle - last_pop_cycle > STALL_CYCLES) begin
          fail($sformatf("lane %0d: no transfer out for %0d cycles", lane, STALL_CYCLES));
        end
      end
    end

    // Full throughput, checked at the edge where m_ready has settled
    always @(posedge clk) begin
      if (rst_n && phase == PHASE_STREAM && stream_age > STREAM_WARMUP &&
          !(s_valid && s_ready && m_valid && m_ready)) begin
        fail($sformatf("lane %0d: bubble in streaming", lane));
      end
    end

    // Drain and totals
    initial begin : p_done
      wait (phase == PHASE_DRAIN);
      do @(negedge clk); while (s_valid || expected.size() != 0);
      if (pushes < MIN_TRANSFERS) fail($sformatf("lane %0d: only %0d transfers", lane, pushes));
      if (skid_fills == 0) fail($sformatf("lane %0d: skid buffer never filled", lane));
      if (first_access != RESETS + 1) begin
        fail($sformatf("lane %0d: %0d of %0d accesses after reset taken at the second edge",
                       lane, first_access, RESETS + 1));
      end
      $display("lane %0d: width %0d, %0d in, %0d out, %0d skid fills", lane, WIDTH, pushes, pops,
               skid_fills);
      done = 1'b1;
    end
  end

endmodule
