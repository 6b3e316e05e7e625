// ============================================================================
// tb_top.sv : top-level testbench running one case script
// ============================================================================

`include "lbp_seed.svh"

module tb_top;

  import lbp_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  // Time unit is 1 ps, so the clock runs at the 450 MHz target
  localparam int          HALF_PERIOD           = 1111;
  localparam int          RESET_OFFSET          = HALF_PERIOD / 2;
  localparam int          POWER_ON_RESET_CYCLES = 8;
  localparam int          DRAIN_CYCLES          = 1000;
  localparam int          MAX_STALL_PERCENT     = 95;
  localparam int unsigned SEED_SALT             = 32'h7363_7200;

  // Statistics registers checked against port timing
  localparam logic [11:0] REG_STAT_LATENCY      = 12'h098;
  localparam logic [11:0] REG_STAT_IN_STALL     = 12'h0A0;
  localparam logic [11:0] REG_STAT_OUT_STALL    = 12'h0A4;

  // --------------------------------------------------------------------------
  // Clock, reset and cycle count
  // --------------------------------------------------------------------------
  logic        clk;
  logic [63:0] cycle;

  // rst_n drives asynchronous resets and is also sampled by the checkers
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  // The cycle count moves on the falling edge, so every process sampling it
  // at a rising edge sees the same value.
  initial begin : p_clock
    clk   = 1'b0;
    cycle = '0;
    forever begin
      #HALF_PERIOD clk = 1'b1;
      #HALF_PERIOD clk = 1'b0;
      cycle = cycle + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  logic        s_syn_tvalid;
  logic        s_syn_tready;
  logic [63:0] s_syn_tdata;
  logic        s_syn_tuser;
  logic        s_syn_tlast;
  logic        m_res_tvalid;
  logic        m_res_tready;
  logic [63:0] m_res_tdata;
  logic        m_res_tlast;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        m_axi_arvalid;
  logic        m_axi_arready;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic [ 3:0] m_axi_arid;
  logic        m_axi_rvalid;
  logic        m_axi_rready;
  logic [63:0] m_axi_rdata;
  logic [ 1:0] m_axi_rresp;
  logic        m_axi_rlast;
  logic [ 3:0] m_axi_rid;
  logic        irq;

  // --------------------------------------------------------------------------
  // Block under test
  // --------------------------------------------------------------------------
  lbp_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_syn_tvalid  (s_syn_tvalid),
      .s_syn_tready  (s_syn_tready),
      .s_syn_tdata   (s_syn_tdata),
      .s_syn_tuser   (s_syn_tuser),
      .s_syn_tlast   (s_syn_tlast),
      .m_res_tvalid  (m_res_tvalid),
      .m_res_tready  (m_res_tready),
      .m_res_tdata   (m_res_tdata),
      .m_res_tlast   (m_res_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arid    (m_axi_arid),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rid     (m_axi_rid),
      .irq           (irq)
  );

  bind lbp_top lbp_port_checker u_port_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_syn_tvalid  (s_syn_tvalid),
      .s_syn_tready  (s_syn_tready),
      .s_syn_tdata   (s_syn_tdata),
      .s_syn_tuser   (s_syn_tuser),
      .s_syn_tlast   (s_syn_tlast),
      .m_res_tvalid  (m_res_tvalid),
      .m_res_tready  (m_res_tready),
      .m_res_tdata   (m_res_tdata),
      .m_res_tlast   (m_res_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arid    (m_axi_arid),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rid     (m_axi_rid),
      .irq           (irq),
      .load_busy     (ldr_busy)
  );

  // --------------------------------------------------------------------------
  // Bus-functional models, scoreboard, watchdog and port trace
  // --------------------------------------------------------------------------
  lbp_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  lbp_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arid   (m_axi_arid),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rid    (m_axi_rid)
  );

  lbp_syn_source #(
      .HALF_PERIOD(HALF_PERIOD)
  ) u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_syn_tvalid),
      .tready(s_syn_tready),
      .tdata (s_syn_tdata),
      .tuser (s_syn_tuser),
      .tlast (s_syn_tlast)
  );

  lbp_res_sink u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .record_accept(m_res_tvalid && m_res_tready && m_res_tlast),
      .tready       (m_res_tready)
  );

  lbp_scoreboard u_scoreboard (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .syn_accept(s_syn_tvalid && s_syn_tready),
      .syn_ready (s_syn_tready),
      .syn_stall (s_syn_tvalid && !s_syn_tready),
      .res_valid (m_res_tvalid),
      .res_accept(m_res_tvalid && m_res_tready),
      .res_stall (m_res_tvalid && !m_res_tready),
      .res_data  (m_res_tdata),
      .res_last  (m_res_tlast)
  );

  lbp_watchdog u_watchdog (
      .clk  (clk),
      .cycle(cycle)
  );

  lbp_port_trace u_port_trace (
      .clk           (clk),
      .cycle         (cycle),
      .rst_n         (rst_n),
      .s_syn_tvalid  (s_syn_tvalid),
      .s_syn_tready  (s_syn_tready),
      .s_syn_tdata   (s_syn_tdata),
      .s_syn_tuser   (s_syn_tuser),
      .s_syn_tlast   (s_syn_tlast),
      .m_res_tvalid  (m_res_tvalid),
      .m_res_tready  (m_res_tready),
      .m_res_tdata   (m_res_tdata),
      .m_res_tlast   (m_res_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arid    (m_axi_arid),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rid     (m_axi_rid),
      .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Case files
  // --------------------------------------------------------------------------
  string case_dir;

  function automatic string case_path(input string name);
    if (name.len() != 0 && name[0] == "/") return name;
    return {case_dir, "/", name};
  endfunction

  function automatic int open_case_file(input string name);
    int descriptor = $fopen(case_path(name), "r");
    if (descriptor == 0) fail($sformatf("cannot open %s", case_path(name)));
    return descriptor;
  endfunction

  function automatic void file_error(input string name, input int line_number,
                                     input string line);
    fail($sformatf("%s line %0d: cannot parse '%s'", name, line_number, trim_end(line)));
  endfunction

  // Syndrome beats: TUSER TLAST DATA
  function automatic void load_stream(input string name);
    int          descriptor = open_case_file(name);
    string       line;
    int          line_number = 0;
    int          beats = 0;
    word_list_t  words;
    logic        user;
    logic        last;
    logic [63:0] data;

    while ($fgets(line, descriptor) != 0) begin
      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 3 || !parse_flag(words[0], user) || !parse_flag(words[1], last) ||
          !parse_word(words[2], data)) begin
        file_error(name, line_number, line);
        break;
      end
      u_source.push(user, last, data);
      beats++;
    end
    $fclose(descriptor);
    $display("[%0d] stream %s: %0d beats queued", cycle, name, beats);
  endfunction

  // Window ends of expected records: one line a record, the queue index of
  // the syndrome beat that ends its window, or - for a record without one
  function automatic void load_window_ends(input string name, ref longint ends[$]);
    int         descriptor = open_case_file(name);
    string      line;
    int         line_number = 0;
    word_list_t words;
    longint     beat;

    while ($fgets(line, descriptor) != 0) begin
      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 1) begin
        file_error(name, line_number, line);
        break;
      end
      if (words[0] == "-") ends.push_back(WINDOW_END_NONE);
      else if (parse_decimal(words[0], beat)) ends.push_back(beat);
      else begin
        file_error(name, line_number, line);
        break;
      end
    end
    $fclose(descriptor);
  endfunction

  // Expected records: TLAST DATA, records in order
  function automatic void load_expect(input string name, input string ends_name);
    int          descriptor = open_case_file(name);
    string       line;
    int          line_number = 0;
    int          first_line = 0;
    int          records = 0;
    word_list_t  words;
    logic        last;
    logic [63:0] data;
    record_t     record;
    longint      ends[$];
    longint      window_end;

    if (ends_name != "") load_window_ends(ends_name, ends);
    while ($fgets(line, descriptor) != 0) begin
      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_flag(words[0], last) || !parse_word(words[1], data)) begin
        file_error(name, line_number, line);
        break;
      end
      if (record.size() == 0) first_line = line_number;
      record.push_back({last, data});
      if (last) begin
        window_end = WINDOW_END_UNKNOWN;
        if (ends_name != "") begin
          if (records < ends.size()) window_end = ends[records];
          else fail($sformatf("%s has no line for record %0d of %s", ends_name, records, name));
        end
        u_scoreboard.add_expected(record, $sformatf("%s line %0d", name, first_line), window_end);
        record.delete();
        records++;
      end
    end
    $fclose(descriptor);
    if (record.size() != 0) begin
      fail($sformatf("%s ends inside a record (line %0d has no TLAST)", name, first_line));
    end
    if (ends_name != "" && ends.size() != records) begin
      fail($sformatf("%s lists %0d window ends for %0d records", ends_name, ends.size(), records));
    end
    $display("[%0d] expect %s: %0d records", cycle, name, records);
  endfunction

  // Image: one 64-bit word a line, placed at consecutive addresses
  function automatic void load_image(input string name, input logic [31:0] address);
    int          descriptor = open_case_file(name);
    string       line;
    int          line_number = 0;
    int          count = 0;
    word_list_t  words;
    logic [63:0] data;

    while ($fgets(line, descriptor) != 0) begin
      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 1 || !parse_word(words[0], data)) begin
        file_error(name, line_number, line);
        break;
      end
      u_mem.place(address + 32'(8 * count), data);
      count++;
    end
    $fclose(descriptor);
    $display("[%0d] mem %s: %0d words at %08h", cycle, name, count, address);
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // rst_n falls and rises between clock edges. It is asynchronous at the
  // port, and the block synchronizes its release.
  task automatic apply_reset(input int cycles);
    @(posedge clk);
    #(RESET_OFFSET) rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(RESET_OFFSET) rst_n = 1'b1;
    u_scoreboard.skip_beats(u_source.dropped);
    u_axil.next_at_once();
  endtask

  // --------------------------------------------------------------------------
  // Interrupt watch and sweeps
  // --------------------------------------------------------------------------
  // irq_low_seen records a low irq at any edge since the last timed write.
  // A sweep collects one classified read a step; SWEEP_IRQ_LOW marks a step
  // in which irq was seen low.
  localparam logic [31:0] SWEEP_IRQ_LOW = 32'h8000_0000;

  logic [63:0] irq_low_cycle;
  logic [63:0] watch_start = '1;
  logic [31:0] sweep_values[$];

  always @(posedge clk) begin
    if (!irq) irq_low_cycle <= cycle;
  end

  function automatic bit irq_low_seen();
    return irq_low_cycle >= watch_start && watch_start != '1;
  endfunction

  // --------------------------------------------------------------------------
  // Script commands
  // --------------------------------------------------------------------------
  function automatic bit arguments_ok(input word_list_t words, input int count);
    return words.size() == count + 1;
  endfunction

  task automatic command_read(input logic [11:0] address, input logic [31:0] expected,
                              input logic [31:0] mask);
    logic [31:0] data;
    u_axil.read(address, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("read %03h: data %08h, expected %08h under mask %08h", address, data,
                     expected, mask));
    end
  endtask

  task automatic command_poll(input logic [11:0] address, input logic [31:0] expected,
                              input logic [31:0] mask, input longint limit);
    logic [31:0] data = '0;
    for (longint count = 1; count <= limit; count++) begin
      u_axil.read(address, data);
      if ((data & mask) == (expected & mask)) begin
        $display("[%0d] poll %03h: matched after %0d reads", cycle, address, count);
        return;
      end
    end
    fail($sformatf("poll %03h: data %08h after %0d reads, expected %08h under mask %08h",
                   address, data, limit, expected, mask));
  endtask

  task automatic command_read_either(input logic [11:0] address, input logic [31:0] first,
                                     input logic [31:0] second, input logic [31:0] mask);
    logic [31:0] data;
    u_axil.read(address, data);
    if ((data & mask) != (first & mask) && (data & mask) != (second & mask)) begin
      fail($sformatf("read %03h: data %08h, expected %08h or %08h under mask %08h", address, data,
                     first, second, mask));
    end
  endtask

  // STAT_LATENCY, STAT_IN_STALL and STAT_OUT_STALL of the last ended job
  // against the scoreboard's port timing
  task automatic command_stat_timing(input int job);
    longint      latency;
    longint      out_stall;
    longint      in_stall;
    longint      in_lower;
    longint      in_upper;
    string       problem;
    logic [31:0] data;

    if (!u_scoreboard.job_timing(job, latency, out_stall, in_stall, in_lower, in_upper, problem))
    begin
      fail($sformatf("stat_timing: %s", problem));
      return;
    end
    u_axil.read(REG_STAT_LATENCY, data);
    if (longint'(data) != latency) begin
      fail($sformatf("STAT_LATENCY reads %0d, expected %0d (largest window latency of job %s)",
                     data, latency, job < 0 ? "none" : $sformatf("%04h", job)));
      return;
    end
    u_axil.read(REG_STAT_OUT_STALL, data);
    if (longint'(data) != out_stall) begin
      fail($sformatf("STAT_OUT_STALL reads %0d, expected %0d (result stall cycles of job %s)",
                     data, out_stall, job < 0 ? "none" : $sformatf("%04h", job)));
      return;
    end
    u_axil.read(REG_STAT_IN_STALL, data);
    if (longint'(data) != in_stall) begin
      fail($sformatf({"STAT_IN_STALL reads %0d, expected %0d (syndrome stall cycles since the ",
                      "previous job end, job %s; %0d to %0d from its first record offer to its last)"},
                     data, in_stall, job < 0 ? "none" : $sformatf("%04h", job), in_lower, in_upper));
      return;
    end
    $display("[%0d] stat_timing: latency %0d, out stall %0d, in stall %0d (run bounds %0d..%0d)",
             cycle, latency, out_stall, data, in_lower, in_upper);
  endtask

  // A write and a read started together, each channel at once
  task automatic command_write_read(input logic [11:0] write_address, input logic [31:0] data,
                                    input logic [11:0] read_address, input logic [31:0] expected,
                                    input logic [31:0] mask);
    logic [31:0] value;
    u_axil.next_at_once();
    fork
      u_axil.write(write_address, data, 4'hf);
      u_axil.read(read_address, value);
    join
    if ((value & mask) != (expected & mask)) begin
      fail($sformatf("read %03h: data %08h, expected %08h under mask %08h", read_address, value,
                     expected, mask));
    end
  endtask

  // A register write started write_delay cycles after the command, and the
  // sink or memory hold released release_delay cycles after the command
  task automatic command_timed_write(input logic [11:0] address, input logic [31:0] data,
                                     input int write_delay, input int release_delay,
                                     input string target);
    fork
      begin
        repeat (write_delay) @(posedge clk);
        watch_start = cycle + 1;
        u_axil.next_at_once();
        u_axil.write(address, data, 4'hf);
      end
      begin
        repeat (release_delay) @(posedge clk);
        if (target == "sink") u_sink.release_hold();
        else u_mem.release_hold();
      end
    join
  endtask

  // The first register in bits 15:0 and the second, when given, in bits
  // 30:16. Bit 31 of the first mask asks for SWEEP_IRQ_LOW.
  task automatic command_sweep_read(input logic [11:0] address, input logic [31:0] mask,
                                    input bit two, input logic [11:0] second_address,
                                    input logic [31:0] second_mask);
    logic [31:0] data;
    logic [31:0] second = '0;
    logic [31:0] value;
    u_axil.read(address, data);
    if (two) u_axil.read(second_address, second);
    value = (data & mask & 32'h0000_ffff) | (((second & second_mask) << 16) & 32'h7fff_0000) |
        ((mask[31] && irq_low_seen()) ? SWEEP_IRQ_LOW : 32'd0);
    $display("[%0d] sweep step %0d: %08h", cycle, sweep_values.size(), value);
    sweep_values.push_back(value);
  endtask

  // The steps must read as one or more of early, then one or more of meet,
  // then one or more of late, so the sweep crosses the event and holds a
  // step in which the two met. Where the meeting step reads the same as an
  // early one, the caller passes no meet value and two phases are checked.
  function automatic void sweep_check(input logic [31:0] early, input logic [31:0] meet,
                                      input logic [31:0] late, input bit meet_seen = 1'b1);
    int phase = 0;
    int counts[3] = '{0, 0, 0};
    string text = "";
    if (!meet_seen) counts[1] = 1;
    foreach (sweep_values[index]) text = {text, $sformatf(" %08h", sweep_values[index])};
    foreach (sweep_values[index]) begin
      logic [31:0] value = sweep_values[index];
      if (phase == 0 && value == early) counts[0]++;
      else if (meet_seen && phase <= 1 && value == meet) begin
        phase = 1;
        counts[1]++;
      end else if (value == late) begin
        phase = 2;
        counts[2]++;
      end else begin
        fail($sformatf("sweep step %0d reads %08h, out of order (early %08h, meet %08h, late %08h):%s",
                       index, value, early, meet, late, text));
        return;
      end
    end
    if (counts[0] == 0 || counts[1] == 0 || counts[2] == 0) begin
      fail($sformatf("sweep saw %0d early, %0d meet and %0d late steps:%s", counts[0], counts[1],
                     counts[2], text));
    end
    $display("[%0d] sweep:%s", cycle, text);
    sweep_values.delete();
  endfunction

  task automatic run_line(input word_list_t words, input string line);
    logic [63:0] value[3];
    logic [63:0] data_mask;
    logic [63:0] data_expected;
    longint      second_count;
    longint      count;
    bit          ok;
    string       command = words[0];

    if (command == "write") begin
      ok = (arguments_ok(words, 2) || arguments_ok(words, 3)) &&
          parse_hex_width(words[1], 12, value[0]) && parse_hex_width(words[2], 32, value[1]);
      value[2] = 64'hf;
      if (ok && words.size() == 4) ok = parse_hex_width(words[3], 4, value[2]);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else u_axil.write(value[0][11:0], value[1][31:0], value[2][3:0]);

    end else if (command == "read") begin
      ok = arguments_ok(words, 3) && parse_hex_width(words[1], 12, value[0]) &&
          parse_hex_width(words[2], 32, value[1]) && parse_hex_width(words[3], 32, value[2]);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else command_read(value[0][11:0], value[1][31:0], value[2][31:0]);

    end else if (command == "poll") begin
      ok = arguments_ok(words, 4) && parse_hex_width(words[1], 12, value[0]) &&
          parse_hex_width(words[2], 32, value[1]) && parse_hex_width(words[3], 32, value[2]) &&
          parse_decimal(words[4], count) && count > 0;
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else command_poll(value[0][11:0], value[1][31:0], value[2][31:0], count);

    end else if (command == "mem") begin
      ok = arguments_ok(words, 2) && parse_hex_width(words[2], 32, value[0]) &&
          value[0][2:0] == 3'd0;
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else load_image(words[1], value[0][31:0]);

    end else if (command == "memerr") begin
      ok = arguments_ok(words, 1) && parse_hex_width(words[1], 32, value[0]) &&
          value[0][2:0] == 3'd0;
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else u_mem.mark_error(value[0][31:0]);

    end else if (command == "stream") begin
      if (!arguments_ok(words, 1)) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else load_stream(words[1]);

    end else if (command == "expect") begin
      if (arguments_ok(words, 1)) load_expect(words[1], "");
      else if (arguments_ok(words, 2)) load_expect(words[1], words[2]);
      else fail($sformatf("script: cannot parse '%s'", trim_end(line)));

    end else if (command == "stat_timing") begin
      ok = arguments_ok(words, 1) && (words[1] == "none" || parse_hex_width(words[1], 16, value[0]));
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else command_stat_timing(words[1] == "none" ? -1 : int'(value[0]));

    end else if (command == "wait_records") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else while (longint'(u_scoreboard.records_received) < count) @(posedge clk);

    end else if (command == "wait_stream") begin
      if (!arguments_ok(words, 0)) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else while (u_source.pending() != 0) @(posedge clk);

    end else if (command == "idle") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else repeat (int'(count)) @(posedge clk);

    end else if (command == "reset") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count) && count > 0;
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else apply_reset(int'(count));

    end else if (command == "irq") begin
      ok = arguments_ok(words, 1) && parse_hex_width(words[1], 1, value[0]);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else if (irq != value[0][0]) fail($sformatf("irq is %0d, expected %0d", irq, value[0][0]));

    end else if (command == "stall_src" || command == "stall_sink") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count) &&
          count <= longint'(MAX_STALL_PERCENT);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else if (command == "stall_src") u_source.set_stall(int'(count));
      else u_sink.set_stall(int'(count));

    end else if (command == "read_either") begin
      ok = arguments_ok(words, 4) && parse_hex_width(words[1], 12, value[0]) &&
          parse_hex_width(words[2], 32, value[1]) && parse_hex_width(words[3], 32, value[2]) &&
          parse_hex_width(words[4], 32, data_mask);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else command_read_either(value[0][11:0], value[1][31:0], value[2][31:0], data_mask[31:0]);

    end else if (command == "write_read") begin
      ok = arguments_ok(words, 5) && parse_hex_width(words[1], 12, value[0]) &&
          parse_hex_width(words[2], 32, value[1]) && parse_hex_width(words[3], 12, value[2]) &&
          parse_hex_width(words[4], 32, data_expected) && parse_hex_width(words[5], 32, data_mask);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else command_write_read(value[0][11:0], value[1][31:0], value[2][11:0], data_expected[31:0],
                              data_mask[31:0]);

    end else if (command == "timed_write") begin
      ok = arguments_ok(words, 5) && parse_hex_width(words[1], 12, value[0]) &&
          parse_hex_width(words[2], 32, value[1]) && parse_decimal(words[3], count) &&
          parse_decimal(words[4], second_count) && (words[5] == "sink" || words[5] == "mem");
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else command_timed_write(value[0][11:0], value[1][31:0], int'(count),
                               int'(second_count), words[5]);

    end else if (command == "sweep_read") begin
      ok = (arguments_ok(words, 2) || arguments_ok(words, 4)) &&
          parse_hex_width(words[1], 12, value[0]) && parse_hex_width(words[2], 32, value[1]);
      value[2]  = '0;
      data_mask = '0;
      if (ok && words.size() == 5) begin
        ok = parse_hex_width(words[3], 12, value[2]) && parse_hex_width(words[4], 32, data_mask);
      end
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else command_sweep_read(value[0][11:0], value[1][31:0], words.size() == 5, value[2][11:0],
                              data_mask[31:0]);

    end else if (command == "sweep_check") begin
      ok = arguments_ok(words, 3) && parse_hex_width(words[1], 32, value[0]) &&
          (words[2] == "none" || parse_hex_width(words[2], 32, value[1])) &&
          parse_hex_width(words[3], 32, value[2]);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else sweep_check(value[0][31:0], value[1][31:0], value[2][31:0], words[2] != "none");

    end else if (command == "hold_sink") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else u_sink.hold_after_records(count);

    end else if (command == "release_sink") begin
      if (!arguments_ok(words, 0)) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else u_sink.release_hold();

    end else if (command == "wait_res_valid") begin
      if (!arguments_ok(words, 0)) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else while (!m_res_tvalid) @(posedge clk);

    end else if (command == "mem_hold") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else u_mem.hold_at_beat(u_mem.beats_served + count);

    end else if (command == "mem_stray") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count) && count >= 1 && count <= 256;
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else u_mem.stray_burst(int'(count));

    end else if (command == "release_mem") begin
      if (!arguments_ok(words, 0)) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else u_mem.release_hold();

    end else if (command == "wait_mem_beats") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else begin
        count += u_mem.beats_served;
        while (u_mem.beats_served < count) @(posedge clk);
      end

    end else if (command == "wait_accepted") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else begin
        count += u_source.accepted;
        while (u_source.accepted < count) @(posedge clk);
      end

    end else if (command == "pending") begin
      ok = arguments_ok(words, 1) && parse_decimal(words[1], count);
      if (!ok) fail($sformatf("script: cannot parse '%s'", trim_end(line)));
      else if (longint'(u_source.pending()) != count) begin
        fail($sformatf("%0d syndrome beats pending, expected %0d", u_source.pending(), count));
      end

    end else begin
      fail($sformatf("script: unknown command '%s'", trim_end(line)));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin : p_script
    automatic string      seed_name = lbp_seed_name();
    automatic int         descriptor;
    automatic string      line;
    automatic int         line_number = 0;
    automatic word_list_t words;

    process::self().srandom(lbp_seed_from_name(seed_name) ^ SEED_SALT);
    $display("seed name %s, seed %08h", seed_name, lbp_seed_from_name(seed_name));
    if (!$value$plusargs("case=%s", case_dir)) fail("no +case=<dir> given");
    $display("case %s", case_dir);
    descriptor = open_case_file("script.txt");

    // Power-on reset, with a falling edge so that asynchronous resets act
    // before the first clock edge
    #(RESET_OFFSET) rst_n = 1'b0;
    repeat (POWER_ON_RESET_CYCLES) @(posedge clk);
    #(RESET_OFFSET) rst_n = 1'b1;

    // Commands in order
    while ($fgets(line, descriptor) != 0) begin
      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      activity = $sformatf("script.txt line %0d '%s'", line_number, trim_end(line));
      $display("[%0d] %s", cycle, activity);
      run_line(words, line);
    end
    $fclose(descriptor);

    // Records still expected, then a quiet drain to catch extra records
    activity = "waiting for expected records after the script";
    while (u_scoreboard.expected_pending() != 0) @(posedge clk);
    activity = "drain after the script";
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (u_source.pending() != 0) begin
      $display("[%0d] note: %0d syndrome beats still queued at the end", cycle,
               u_source.pending());
    end
    u_scoreboard.final_check();
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end

  // Counts at the end of every run, passed or failed
  final begin
    $display("summary at cycle %0d: %0d records received, %0d expected records pending,",
             cycle, u_scoreboard.records_received, u_scoreboard.expected_pending());
    $display("  %0d syndrome beats accepted, %0d queued, %0d register writes, %0d reads,",
             u_source.accepted, u_source.pending(), u_axil.writes, u_axil.reads);
    $display("  %0d memory bursts, %0d stray bursts and %0d beats served", u_mem.bursts_served,
             u_mem.stray_bursts_served, u_mem.beats_served);
  end

endmodule
