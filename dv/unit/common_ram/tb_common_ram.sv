// ============================================================================
// tb_common_ram.sv : unit testbench for both RAM wrappers
// ============================================================================

`include "lbp_seed.svh"

module tb_common_ram;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  // Shapes cover every macro the wrappers can pick, width and depth
  // composition, padding, short and uneven depths, and arrays small enough
  // to stay behavioral.
  localparam int RAM2_LANES = 8;
  localparam int RAM2_WIDTH[RAM2_LANES] = '{64, 100, 130, 257, 16, 320, 320, 512};
  localparam int RAM2_DEPTH[RAM2_LANES] = '{128, 200, 64, 16, 32, 32, 128, 32};
  // Lanes without the bypass never read and write one address in a cycle,
  // and lanes without the hold check only the cycle after each read
  localparam bit RAM2_BYPASS[RAM2_LANES] = '{1, 1, 1, 1, 1, 0, 0, 0};
  localparam bit RAM2_HOLD[RAM2_LANES] = '{1, 1, 1, 1, 1, 0, 0, 1};

  localparam int RAM1_LANES = 10;
  localparam int RAM1_WIDTH[RAM1_LANES] = '{96, 3, 14, 65, 257, 41, 33, 193, 64, 12};
  localparam int RAM1_DEPTH[RAM1_LANES] = '{256, 2048, 300, 64, 16, 100, 200, 200, 300, 64};

`ifdef LBP_SYNTH_MACROS
  // Expected mapping as tile width, tile depth, columns and rows, zero for
  // a behavioral array
  localparam int RAM2_TILE_W[RAM2_LANES] = '{64, 64, 64, 46, 0, 46, 64, 46};
  localparam int RAM2_TILE_D[RAM2_LANES] = '{128, 128, 64, 32, 0, 32, 128, 32};
  localparam int RAM2_COLS[RAM2_LANES] = '{1, 2, 3, 6, 0, 7, 5, 12};
  localparam int RAM2_ROWS[RAM2_LANES] = '{1, 2, 1, 1, 0, 1, 1, 1};

  localparam int RAM1_TILE_W[RAM1_LANES] = '{32, 39, 21, 25, 28, 64, 34, 256, 64, 0};
  localparam int RAM1_TILE_D[RAM1_LANES] = '{256, 2048, 64, 64, 64, 128, 256, 256, 128, 0};
  localparam int RAM1_COLS[RAM1_LANES] = '{3, 1, 1, 3, 10, 1, 1, 1, 1, 0};
  localparam int RAM1_ROWS[RAM1_LANES] = '{1, 1, 5, 1, 1, 1, 1, 1, 3, 0};
`endif

  localparam int HALF_PERIOD = 5;
  localparam int RUN_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 30000;
  localparam int RESETS = 4;
  localparam int MIN_READS = 1000;
  localparam int HOT_ADDRESSES = 8;

  logic                  clk;
  // The RAMs have no reset. rst_n stands for the reset of the logic around
  // them, which holds every enable low, and RAM contents must survive it.
  logic                  rst_n = 1'b0;
  int                    cycle;
  int                    since_reset;
  int                    resets_done;
  bit                    failed;
  wire  [RAM2_LANES-1:0] ram2_done;
  wire  [RAM1_LANES-1:0] ram1_done;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  bind lbp_ram_2p lbp_ram_2p_checker #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_checker (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  bind lbp_ram_1p lbp_ram_1p_checker #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_checker (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata)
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

  // Address with a bias to the ends of the range and to a few hot words
  function automatic int pick_address(input int depth, input int hot[HOT_ADDRESSES]);
    int choice;
    choice = $urandom_range(99);
    if (choice < 10) return ($urandom_range(1) == 1) ? depth - 1 : 0;
    if (choice < 50) return hot[$urandom_range(HOT_ADDRESSES-1)];
    return $urandom_range(depth - 1);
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
    if (cycle >= WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog expired after %0d cycles", cycle));
    end
  end

  // Every delay ends clear of both clock edges, because Verilator 5.052 can
  // drop another process's edge trigger when a delay ends at the same time.
  initial begin : p_reset
    int target;
    process::self().srandom(process_seed(1));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int index = 0; index < RESETS; index++) begin
      target = (index + 1) * RUN_CYCLES / (RESETS + 1);
      target += $urandom_range(RUN_CYCLES / (4 * (RESETS + 1)));
      while (cycle < target) @(posedge clk);
      if ($urandom_range(1) == 1) @(negedge clk);
      repeat (2 + $urandom_range(1)) #1;
      rst_n = 1'b0;
      repeat (1 + $urandom_range(4)) @(posedge clk);
      rst_n <= 1'b1;
      resets_done++;
    end
  end

  initial begin : p_main
    $display("seed name %s, seed %08h", lbp_seed_name(), lbp_seed_from_name(lbp_seed_name()));
`ifdef LBP_SYNTH_MACROS
    $display("RAM wrappers mapped to macros");
`else
    $display("RAM wrappers behavioral");
`endif
    wait (&ram2_done && &ram1_done);
    if (resets_done != RESETS) begin
      fail($sformatf("%0d of %0d resets applied", resets_done, RESETS));
    end
    $display("TEST PASSED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // Two-port lanes
  // --------------------------------------------------------------------------
  for (genvar lane = 0; lane < RAM2_LANES; lane++) begin : g_ram2
    localparam int WIDTH = RAM2_WIDTH[lane];
    localparam int DEPTH = RAM2_DEPTH[lane];
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam bit BYPASS = RAM2_BYPASS[lane];
    localparam bit HOLD = RAM2_HOLD[lane];

    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [ WIDTH-1:0] rd_data;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;

    logic [ WIDTH-1:0] model          [DEPTH];
    bit                known          [DEPTH];
    logic [ WIDTH-1:0] expected_word  [$];
    bit                expected_known [$];
    logic [ WIDTH-1:0] held_word;
    bit                held_known;
    int                reads_checked;
    int                holds_checked;
    int                bypass_reads;
    int                follow_reads;
    int                first_access;
    bit                done;

    assign ram2_done[lane] = done;

    lbp_ram_2p #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .SAME_BYPASS(BYPASS),
        .READ_HOLD  (HOLD)
    ) u_dut (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int index = 0; index < WIDTH; index++) word[index] = 1'($urandom);
      return word;
    endfunction

    // Traffic and reference
    // The reference takes the access seen at each edge, then the next access
    // is driven just after the edge.
    initial begin : p_traffic
      automatic int rd_rate = 50;
      automatic int wr_rate = 50;
      automatic int last_written = -1;
      automatic bit last_wr_en = 1'b0;
      automatic int last_wr_addr = 0;
      int hot[HOT_ADDRESSES];
      int address;
      process::self().srandom(process_seed(32 * lane + 4));
      foreach (hot[index]) hot[index] = $urandom_range(DEPTH - 1);
      rd_en   = 1'b0;
      rd_addr = '0;
      wr_en   = 1'b0;
      wr_addr = '0;
      wr_data = '0;
      forever begin
        @(posedge clk);
        if (rd_en) begin
          if (wr_en && wr_addr == rd_addr) begin
            expected_known.push_back(1'b1);
            expected_word.push_back(wr_data);
            bypass_reads++;
          end else begin
            expected_known.push_back(known[rd_addr]);
            expected_word.push_back(model[rd_addr]);
          end
          if (last_wr_en && last_wr_addr == int'(rd_addr)) follow_reads++;
        end
        last_wr_en   = wr_en;
        last_wr_addr = int'(wr_addr);
        if (wr_en) begin
          model[wr_addr] = wr_data;
          known[wr_addr] = 1'b1;
          last_written   = int'(wr_addr);
        end

        #1;
        if (cycle % 256 == 0) begin
          rd_rate = pick_rate();
          wr_rate = pick_rate();
        end
        if (!rst_n || cycle >= RUN_CYCLES) begin
          rd_en = 1'b0;
          wr_en = 1'b0;
        end else if (since_reset == 0) begin
          // First cycle after reset: a read of an old word, or a read that
          // meets a write of the same address
          address = pick_address(DEPTH, hot);
          rd_en   = 1'b1;
          rd_addr = ADDR_W'((last_written >= 0 && $urandom_range(1) == 1) ? last_written : address);
          wr_en   = 1'b1;
          wr_addr = ($urandom_range(1) == 1) ? rd_addr : ADDR_W'(address);
          wr_data = random_word();
          first_access++;
        end else begin
          wr_en   = $urandom_range(99) < wr_rate;
          wr_addr = ADDR_W'(pick_address(DEPTH, hot));
          wr_data = random_word();
          rd_en   = $urandom_range(99) < rd_rate;
          address = $urandom_range(99);
          if (address < 25) rd_addr = wr_addr;
          else if (address < 45 && last_wr_en) rd_addr = ADDR_W'(last_wr_addr);
          else rd_addr = ADDR_W'(pick_address(DEPTH, hot));
        end
        // Without the bypass a read that meets a write moves the write to
        // the other half of the array
        if (!BYPASS && wr_en && rd_en && wr_addr == rd_addr) begin
          wr_addr = ADDR_W'((int'(rd_addr) + DEPTH / 2) % DEPTH);
        end
      end
    end

    // Read data, one cycle after the read and held until the next one
    initial forever begin
      logic [WIDTH-1:0] word;
      bit               word_known;
      @(negedge clk);
      if (expected_known.size() != 0) begin
        word       = expected_word.pop_front();
        word_known = expected_known.pop_front();
        if (word_known) begin
          if (rd_data !== word) begin
            fail($sformatf("2p lane %0d: read %h, expected %h", lane, rd_data, word));
          end
          reads_checked++;
        end
        held_word  = word;
        held_known = word_known;
      end else if (held_known && HOLD) begin
        if (rd_data !== held_word) begin
          fail($sformatf("2p lane %0d: held word %h changed to %h", lane, held_word, rd_data));
        end
        holds_checked++;
      end
    end

`ifdef LBP_SYNTH_MACROS
    if (RAM2_TILE_W[lane] != 0) begin : g_tiles
      initial begin
        if (u_dut.g_macro.TILE_W != RAM2_TILE_W[lane] ||
            u_dut.g_macro.TILE_D != RAM2_TILE_D[lane] ||
            u_dut.g_macro.COLS != RAM2_COLS[lane] || u_dut.g_macro.ROWS != RAM2_ROWS[lane]) begin
          fail($sformatf("2p lane %0d: mapped to %0dx%0d tiles, %0d columns, %0d rows", lane,
                         u_dut.g_macro.TILE_D, u_dut.g_macro.TILE_W, u_dut.g_macro.COLS,
                         u_dut.g_macro.ROWS));
        end
      end
    end
`endif

    initial begin : p_done
      while (cycle < RUN_CYCLES + 4) @(posedge clk);
      if (reads_checked < MIN_READS) begin
        fail($sformatf("2p lane %0d: only %0d reads checked", lane, reads_checked));
      end
      if (BYPASS && bypass_reads == 0) begin
        fail($sformatf("2p lane %0d: no same-address read", lane));
      end
      if (!BYPASS && bypass_reads != 0) begin
        fail($sformatf("2p lane %0d: %0d same-address reads without the bypass", lane,
                       bypass_reads));
      end
      if (follow_reads == 0) fail($sformatf("2p lane %0d: no read right after a write", lane));
      if (HOLD && holds_checked == 0) begin
        fail($sformatf("2p lane %0d: no held word checked", lane));
      end
      if (first_access != RESETS + 1) begin
        fail($sformatf("2p lane %0d: %0d accesses after reset", lane, first_access));
      end
      $display("2p lane %0d: %0dx%0d, %0d reads checked, %0d bypassed, %0d after a write, %0d holds",
               lane, DEPTH, WIDTH, reads_checked, bypass_reads, follow_reads, holds_checked);
      done = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Single-port lanes
  // --------------------------------------------------------------------------
  for (genvar lane = 0; lane < RAM1_LANES; lane++) begin : g_ram1
    localparam int WIDTH = RAM1_WIDTH[lane];
    localparam int DEPTH = RAM1_DEPTH[lane];
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    logic [ WIDTH-1:0] model          [DEPTH];
    bit                known          [DEPTH];
    logic [ WIDTH-1:0] expected_word  [$];
    bit                expected_known [$];
    logic [ WIDTH-1:0] held_word;
    bit                held_known;
    int                reads_checked;
    int                holds_checked;
    int                follow_reads;
    int                first_access;
    bit                done;

    assign ram1_done[lane] = done;

    lbp_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int index = 0; index < WIDTH; index++) word[index] = 1'($urandom);
      return word;
    endfunction

    // Traffic and reference
    initial begin : p_traffic
      automatic int rate = 50;
      automatic int last_written = -1;
      automatic bit last_write = 1'b0;
      automatic int last_addr = 0;
      int hot[HOT_ADDRESSES];
      int choice;
      process::self().srandom(process_seed(32 * lane + 5));
      foreach (hot[index]) hot[index] = $urandom_range(DEPTH - 1);
      en    = 1'b0;
      we    = 1'b0;
      addr  = '0;
      wdata = '0;
      forever begin
        @(posedge clk);
        if (en && !we) begin
          expected_known.push_back(known[addr]);
          expected_word.push_back(model[addr]);
          if (last_write && last_addr == int'(addr)) follow_reads++;
        end
        last_write = en && we;
        last_addr  = int'(addr);
        if (en && we) begin
          model[addr]  = wdata;
          known[addr]  = 1'b1;
          last_written = int'(addr);
        end

        #1;
        if (cycle % 256 == 0) rate = pick_rate();
        if (!rst_n || cycle >= RUN_CYCLES) begin
          en = 1'b0;
          we = 1'b0;
        end else if (since_reset == 0) begin
          // First cycle after reset: read an old word once one exists
          en    = 1'b1;
          we    = last_written < 0;
          addr  = ADDR_W'((last_written < 0) ? pick_address(DEPTH, hot) : last_written);
          wdata = random_word();
          first_access++;
        end else begin
          en     = $urandom_range(99) < rate;
          we     = 1'($urandom);
          wdata  = random_word();
          choice = $urandom_range(99);
          if (choice < 25 && last_write) addr = ADDR_W'(last_addr);
          else addr = ADDR_W'(pick_address(DEPTH, hot));
        end
      end
    end

    // Read data, one cycle after the read and held until the next one
    initial forever begin
      logic [WIDTH-1:0] word;
      bit               word_known;
      @(negedge clk);
      if (expected_known.size() != 0) begin
        word       = expected_word.pop_front();
        word_known = expected_known.pop_front();
        if (word_known) begin
          if (rdata !== word) begin
            fail($sformatf("1p lane %0d: read %h, expected %h", lane, rdata, word));
          end
          reads_checked++;
        end
        held_word  = word;
        held_known = word_known;
      end else if (held_known) begin
        if (rdata !== held_word) begin
          fail($sformatf("1p lane %0d: held word %h changed to %h", lane, held_word, rdata));
        end
        holds_checked++;
      end
    end

`ifdef LBP_SYNTH_MACROS
    if (RAM1_TILE_W[lane] != 0) begin : g_tiles
      initial begin
        if (u_dut.g_macro.TILE_W != RAM1_TILE_W[lane] ||
            u_dut.g_macro.TILE_D != RAM1_TILE_D[lane] ||
            u_dut.g_macro.COLS != RAM1_COLS[lane] || u_dut.g_macro.ROWS != RAM1_ROWS[lane]) begin
          fail($sformatf("1p lane %0d: mapped to %0dx%0d tiles, %0d columns, %0d rows", lane,
                         u_dut.g_macro.TILE_D, u_dut.g_macro.TILE_W, u_dut.g_macro.COLS,
                         u_dut.g_macro.ROWS));
        end
      end
    end
`endif

    initial begin : p_done
      while (cycle < RUN_CYCLES + 4) @(posedge clk);
      if (reads_checked < MIN_READS) begin
        fail($sformatf("1p lane %0d: only %0d reads checked", lane, reads_checked));
      end
      if (follow_reads == 0) fail($sformatf("1p lane %0d: no read right after a write", lane));
      if (holds_checked == 0) fail($sformatf("1p lane %0d: no held word checked", lane));
      if (first_access != RESETS + 1) begin
        fail($sformatf("1p lane %0d: %0d accesses after reset", lane, first_access));
      end
      $display("1p lane %0d: %0dx%0d, %0d reads checked, %0d after a write, %0d holds", lane,
               DEPTH, WIDTH, reads_checked, follow_reads, holds_checked);
      done = 1'b1;
    end
  end

endmodule
