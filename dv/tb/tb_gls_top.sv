// ============================================================================
// tb_gls_top.sv : netlist top-level test replaying one case
// ============================================================================

`timescale 1ps / 1ps

module tb_gls_top;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam integer HALF_PERIOD        = 1111;
  localparam integer SAMPLE_LEAD        = 100;
  localparam integer RESET_CYCLES       = 8;
  localparam integer DRAIN_CYCLES       = 500;
  localparam integer DEFAULT_MAX_CYCLES = 200000;

  // Result sink ready pattern: low in one cycle of every SINK_PERIOD
  localparam integer SINK_PERIOD        = 4;

  // Table memory: bursts are served in order, the first beat MEM_LATENCY
  // cycles after the address
  localparam integer MEM_LATENCY        = 4;
  localparam integer MEM_QUEUE          = 8;
  localparam integer MEM_REGIONS        = 4;
  localparam integer MEM_REGION_WORDS   = 65536;

  // Storage of the case files
  localparam integer MAX_SYN_BEATS      = 16384;
  localparam integer MAX_RES_BEATS      = 16384;
  localparam integer MAX_RECORDS        = 4096;
  localparam integer MAX_WORDS          = 7;

  // Register map and bus codes
  localparam [11:0] REG_STAT_LATENCY    = 12'h098;
  localparam [11:0] REG_STAT_IN_STALL   = 12'h0A0;
  localparam [11:0] REG_STAT_OUT_STALL  = 12'h0A4;
  localparam [ 1:0] RESP_OKAY           = 2'b00;
  localparam [ 2:0] SIZE_8_BYTES        = 3'd3;
  localparam [ 1:0] BURST_INCR          = 2'b01;
  localparam integer RECORD_LAST_BIT    = 35;
  localparam integer WINDOW_END_NONE    = -1;

  // --------------------------------------------------------------------------
  // Clock, cycle count and phases
  // --------------------------------------------------------------------------
  // Every input changes at the falling edge (drive_event), and every output
  // is read SAMPLE_LEAD before the rising edge (sample_event). The netlist
  // has no delays, so both phases see settled values and no bench process
  // races a flip-flop update.
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  event drive_event;
  event sample_event;

  initial begin : p_clock
    #HALF_PERIOD;
    forever begin
      clk = 1'b1;
      #HALF_PERIOD clk = 1'b0;
      cycle = cycle + 1;
      ->drive_event;
      #(HALF_PERIOD - SAMPLE_LEAD);
      ->sample_event;
      #SAMPLE_LEAD;
    end
  end

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  reg         s_syn_tvalid = 1'b0;
  wire        s_syn_tready;
  reg  [63:0] s_syn_tdata = 64'd0;
  reg         s_syn_tuser = 1'b0;
  reg         s_syn_tlast = 1'b0;
  wire        m_res_tvalid;
  reg         m_res_tready = 1'b0;
  wire [63:0] m_res_tdata;
  wire        m_res_tlast;
  reg         s_axil_awvalid = 1'b0;
  wire        s_axil_awready;
  reg  [11:0] s_axil_awaddr = 12'd0;
  reg         s_axil_wvalid = 1'b0;
  wire        s_axil_wready;
  reg  [31:0] s_axil_wdata = 32'd0;
  reg  [ 3:0] s_axil_wstrb = 4'd0;
  wire        s_axil_bvalid;
  reg         s_axil_bready = 1'b0;
  wire [ 1:0] s_axil_bresp;
  reg         s_axil_arvalid = 1'b0;
  wire        s_axil_arready;
  reg  [11:0] s_axil_araddr = 12'd0;
  wire        s_axil_rvalid;
  reg         s_axil_rready = 1'b0;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        m_axi_arvalid;
  reg         m_axi_arready = 1'b0;
  wire [31:0] m_axi_araddr;
  wire [ 7:0] m_axi_arlen;
  wire [ 2:0] m_axi_arsize;
  wire [ 1:0] m_axi_arburst;
  wire [ 3:0] m_axi_arid;
  reg         m_axi_rvalid = 1'b0;
  wire        m_axi_rready;
  reg  [63:0] m_axi_rdata = 64'd0;
  reg  [ 1:0] m_axi_rresp = 2'd0;
  reg         m_axi_rlast = 1'b0;
  reg  [ 3:0] m_axi_rid = 4'd0;
  wire        irq;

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

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  // The first failure ends the run, because later ones are usually its
  // consequences
  string activity = "power-on reset";
  reg test_failed = 1'b0;

  // Icarus runs the calling process on to its next wait after $finish, so
  // a failure is printed once and the closing line checks the flag
  function automatic void fail(input string reason);
    if (!test_failed) begin
      test_failed = 1'b1;
      $display("GLS TEST FAILED at cycle %0d: %0s", cycle, reason);
      $display("during %0s", activity);
      $fflush;
    end
    $finish;
  endfunction

  // --------------------------------------------------------------------------
  // Text parsing
  // --------------------------------------------------------------------------
  string case_dir;
  string words[0:MAX_WORDS-1];
  integer word_count;
  reg [63:0] parsed;

  // Words of one line up to a # comment, into words and word_count. A line
  // of more than MAX_WORDS - 1 words is refused by the caller.
  task automatic split_line(input reg [8*1024-1:0] line);
    string  found[0:MAX_WORDS-1];
    string  word0;
    string  word1;
    string  word2;
    string  word3;
    string  word4;
    string  word5;
    string  word6;
    integer count;
    integer index;
    begin
      // Icarus scans into plain string variables only
      count = $sscanf(line, "%s %s %s %s %s %s %s", word0, word1, word2, word3, word4, word5,
                      word6);
      found[0] = word0;
      found[1] = word1;
      found[2] = word2;
      found[3] = word3;
      found[4] = word4;
      found[5] = word5;
      found[6] = word6;
      if (count < 0) count = 0;
      word_count = 0;
      for (index = 0; index < count; index = index + 1) begin
        if (word_count == index && found[index][0] != "#") begin
          words[index] = found[index];
          word_count = index + 1;
        end
      end
    end
  endtask

  // Hex number of 1 to 16 digits that fits in the given bits, into parsed
  function automatic integer parse_hex(input string text, input integer bits);
    integer index;
    integer character;
    reg [3:0] nibble;
    begin
      parse_hex = 1;
      parsed = 64'd0;
      if (text.len() == 0 || text.len() > 16) parse_hex = 0;
      for (index = 0; index < text.len() && parse_hex; index = index + 1) begin
        character = text[index];
        if (character >= "0" && character <= "9") nibble = character - "0";
        else if (character >= "a" && character <= "f") nibble = character - "a" + 10;
        else if (character >= "A" && character <= "F") nibble = character - "A" + 10;
        else parse_hex = 0;
        parsed = {parsed[59:0], nibble};
      end
      if (bits < 64 && (parsed >> bits) != 64'd0) parse_hex = 0;
    end
  endfunction

  // Data word of a beat or image line, exactly 16 hex digits
  function automatic integer parse_word(input string text);
    parse_word = text.len() == 16 && parse_hex(text, 64);
  endfunction

  // Decimal number without sign, into parsed
  function automatic integer parse_decimal(input string text);
    integer index;
    integer character;
    begin
      parse_decimal = text.len() > 0 && text.len() <= 9;
      parsed = 64'd0;
      for (index = 0; index < text.len() && parse_decimal; index = index + 1) begin
        character = text[index];
        if (character >= "0" && character <= "9") parsed = parsed * 10 + (character - "0");
        else parse_decimal = 0;
      end
    end
  endfunction

  function automatic integer parse_flag(input string text);
    begin
      parsed = (text == "1") ? 64'd1 : 64'd0;
      parse_flag = text == "0" || text == "1";
    end
  endfunction

  function automatic integer open_case_file(input string name);
    open_case_file = $fopen({case_dir, "/", name}, "r");
    if (open_case_file == 0) fail({"cannot open ", case_dir, "/", name});
  endfunction

  function automatic void file_error(input string name, input integer line_number);
    fail($sformatf("%0s line %0d cannot be parsed", name, line_number));
  endfunction

  // --------------------------------------------------------------------------
  // Table memory (AXI4 read slave)
  // --------------------------------------------------------------------------
  reg     [63:0] memory        [0:MEM_REGIONS*MEM_REGION_WORDS-1];
  reg     [31:0] region_base   [0:MEM_REGIONS-1];
  integer        region_words  [0:MEM_REGIONS-1];
  integer        regions = 0;

  reg     [31:0] burst_address [0:MEM_QUEUE-1];
  integer        burst_beats   [0:MEM_QUEUE-1];
  integer        burst_start   [0:MEM_QUEUE-1];
  integer        burst_head = 0;
  integer        burst_count = 0;
  integer        beat_index = 0;
  integer        bursts_served = 0;
  integer        beats_served = 0;
  integer        unplaced_reads = 0;
  reg            axi_r_accepted = 1'b0;

  // Word at a byte address, zero where no image was placed
  task automatic memory_word(input [31:0] address, output [63:0] data);
    integer region;
    integer found;
    begin
      found = 0;
      data  = 64'd0;
      for (region = 0; region < regions; region = region + 1) begin
        if (!found && address >= region_base[region] &&
            address - region_base[region] < 8 * region_words[region]) begin
          data  = memory[region*MEM_REGION_WORDS+(address-region_base[region])/8];
          found = 1;
        end
      end
      if (!found) begin
        if (unplaced_reads == 0) begin
          $display("[%0d] memory: note, read of unplaced address %08h returns zero", cycle,
                   address);
        end
        unplaced_reads = unplaced_reads + 1;
      end
    end
  endtask

  always @(sample_event) begin
    axi_r_accepted = m_axi_rvalid && m_axi_rready === 1'b1;
    if (rst_n) begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready) begin
        if (m_axi_arsize !== SIZE_8_BYTES || m_axi_arburst !== BURST_INCR ||
            m_axi_arid !== 4'd0 || ^{m_axi_araddr, m_axi_arlen} === 1'bx ||
            m_axi_araddr[2:0] !== 3'd0) begin
          fail($sformatf("AXI4 burst address %08h, ARLEN %0d, ARSIZE %0d, ARBURST %0d, ARID %0d",
                         m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid));
        end
        if (burst_count == MEM_QUEUE) fail("AXI4 burst accepted with the queue full");
        burst_address[(burst_head+burst_count)%MEM_QUEUE] = m_axi_araddr;
        burst_beats[(burst_head+burst_count)%MEM_QUEUE]   = m_axi_arlen + 1;
        burst_start[(burst_head+burst_count)%MEM_QUEUE]   = cycle + MEM_LATENCY;
        burst_count = burst_count + 1;
      end
      if (axi_r_accepted) begin
        beats_served = beats_served + 1;
        beat_index   = beat_index + 1;
        if (beat_index == burst_beats[burst_head]) begin
          burst_head    = (burst_head + 1) % MEM_QUEUE;
          burst_count   = burst_count - 1;
          beat_index    = 0;
          bursts_served = bursts_served + 1;
        end
      end
    end
  end

  always @(drive_event) begin : p_memory_drive
    reg [63:0] data;
    if (!rst_n) begin
      m_axi_arready = 1'b0;
      m_axi_rvalid  = 1'b0;
    end else begin
      m_axi_arready = burst_count < MEM_QUEUE;
      if (!m_axi_rvalid || axi_r_accepted) begin
        if (burst_count != 0 && cycle >= burst_start[burst_head]) begin
          memory_word(burst_address[burst_head] + 8 * beat_index, data);
          m_axi_rdata  = data;
          m_axi_rresp  = RESP_OKAY;
          m_axi_rlast  = beat_index == burst_beats[burst_head] - 1;
          m_axi_rvalid = 1'b1;
        end else begin
          m_axi_rvalid = 1'b0;
          m_axi_rdata  = 64'd0;
          m_axi_rlast  = 1'b0;
        end
      end
    end
  end

  // Image: one 64-bit word a line at consecutive addresses
  task automatic load_image(input string name, input [31:0] address);
    reg     [8*1024-1:0] line;
    integer              descriptor;
    integer              line_number;
    integer              count;
    begin
      if (regions == MEM_REGIONS) fail("more images than memory regions");
      descriptor  = open_case_file(name);
      line_number = 0;
      count       = 0;
      while ($fgets(line, descriptor) != 0) begin
        line_number = line_number + 1;
        split_line(line);
        if (word_count != 0) begin
          if (word_count != 1 || !parse_word(words[0]) || count == MEM_REGION_WORDS) begin
            file_error(name, line_number);
          end
          memory[regions*MEM_REGION_WORDS+count] = parsed;
          count = count + 1;
        end
      end
      $fclose(descriptor);
      region_base[regions]  = address;
      region_words[regions] = count;
      regions = regions + 1;
      $display("[%0d] mem %0s: %0d words at %08h", cycle, name, count, address);
    end
  endtask

  // --------------------------------------------------------------------------
  // Syndrome source
  // --------------------------------------------------------------------------
  reg     [65:0] syn_beats     [0:MAX_SYN_BEATS-1];
  integer        syn_cycle     [0:MAX_SYN_BEATS-1];
  integer        syn_queued = 0;
  integer        syn_accepted = 0;
  reg            syn_fired = 1'b0;

  always @(drive_event) begin
    if (!rst_n) begin
      s_syn_tvalid = 1'b0;
    end else if (!s_syn_tvalid || syn_fired) begin
      if (syn_accepted < syn_queued) begin
        {s_syn_tuser, s_syn_tlast, s_syn_tdata} = syn_beats[syn_accepted];
        s_syn_tvalid = 1'b1;
      end else begin
        s_syn_tvalid = 1'b0;
        {s_syn_tuser, s_syn_tlast, s_syn_tdata} = 66'd0;
      end
    end
  end

  // Syndrome beats: TUSER TLAST DATA
  task automatic load_stream(input string name);
    reg     [8*1024-1:0] line;
    integer              descriptor;
    integer              line_number;
    integer              count;
    reg                  user;
    reg                  last;
    begin
      descriptor  = open_case_file(name);
      line_number = 0;
      count       = 0;
      while ($fgets(line, descriptor) != 0) begin
        line_number = line_number + 1;
        split_line(line);
        if (word_count != 0) begin
          if (word_count != 3 || !parse_flag(words[0])) file_error(name, line_number);
          user = parsed[0];
          if (!parse_flag(words[1])) file_error(name, line_number);
          last = parsed[0];
          if (!parse_word(words[2]) || syn_queued == MAX_SYN_BEATS) file_error(name, line_number);
          syn_beats[syn_queued] = {user, last, parsed};
          syn_queued = syn_queued + 1;
          count = count + 1;
        end
      end
      $fclose(descriptor);
      $display("[%0d] stream %0s: %0d beats queued", cycle, name, count);
    end
  endtask

  // --------------------------------------------------------------------------
  // Result sink and scoreboard
  // --------------------------------------------------------------------------
  reg     [64:0] expected_beats  [0:MAX_RES_BEATS-1];
  integer        expected_end    [0:MAX_RECORDS-1];
  integer        expected_line   [0:MAX_RECORDS-1];
  integer        record_latency  [0:MAX_RECORDS-1];
  integer        expected_count = 0;
  integer        expected_records = 0;
  integer        seen_count = 0;
  integer        seen_records = 0;
  integer        record_beat = 0;
  reg            record_closes_job = 1'b0;
  reg     [15:0] record_job = 16'd0;

  // Job timing as STAT_LATENCY, STAT_IN_STALL and STAT_OUT_STALL count it.
  // Input stalls count from the first cycle with s_syn_tready high after
  // reset, and every count runs to the acceptance of the job's last record
  // beat.
  integer        in_stall_total = 0;
  reg            in_counting = 1'b0;
  integer        open_first = 0;
  integer        open_out_stall = 0;
  integer        last_end_in_stall = 0;
  reg            closed_valid = 1'b0;
  reg     [15:0] closed_job = 16'd0;
  integer        closed_latency = 0;
  integer        closed_in_stall = 0;
  integer        closed_out_stall = 0;

  always @(drive_event) begin
    m_res_tready = rst_n && cycle % SINK_PERIOD != SINK_PERIOD - 1;
  end

  task automatic close_job(input [15:0] job);
    integer record;
    begin
      closed_valid     = 1'b1;
      closed_job       = job;
      closed_latency   = 0;
      closed_in_stall  = in_stall_total - last_end_in_stall;
      closed_out_stall = open_out_stall;
      for (record = open_first; record < seen_records; record = record + 1) begin
        if (record_latency[record] > closed_latency) closed_latency = record_latency[record];
      end
      last_end_in_stall = in_stall_total;
      open_out_stall    = 0;
      open_first        = seen_records;
    end
  endtask

  // Every result beat against the next expected one, with the latency of a
  // record from the acceptance of the last syndrome beat of its window
  task automatic result_beat;
    integer window_end;
    begin
      if (seen_count == expected_count) begin
        fail($sformatf("result beat %0d (%0d %016h) arrived with no expected beat left",
                       seen_count, m_res_tlast, m_res_tdata));
      end
      if ({m_res_tlast, m_res_tdata} !== expected_beats[seen_count]) begin
        fail($sformatf("record %0d beat %0d: seen %0d %016h, expected %0d %016h (record of line %0d)",
                       seen_records, record_beat, m_res_tlast, m_res_tdata,
                       expected_beats[seen_count][64], expected_beats[seen_count][63:0],
                       expected_line[seen_records]));
      end
      if (record_beat == 0) begin
        record_closes_job = m_res_tdata[RECORD_LAST_BIT];
        record_job        = m_res_tdata[15:0];
      end
      record_beat = m_res_tlast ? 0 : record_beat + 1;
      seen_count  = seen_count + 1;
      if (m_res_tlast) begin
        window_end = expected_end[seen_records];
        record_latency[seen_records] = 0;
        if (window_end != WINDOW_END_NONE) begin
          if (window_end >= syn_accepted) begin
            fail($sformatf("record %0d ended before syndrome beat %0d, the last of its window",
                           seen_records, window_end));
          end
          record_latency[seen_records] = cycle - syn_cycle[window_end];
          $display("LATENCY window=%0d cycles=%0d", seen_records, record_latency[seen_records]);
        end
        $display("[%0d] record %0d matched", cycle, seen_records);
        $fflush;
        seen_records = seen_records + 1;
        if (record_closes_job) close_job(record_job);
      end
    end
  endtask

  // Port sampling and the known-value check of every control output
  always @(sample_event) begin
    syn_fired = 1'b0;
    if (rst_n && cycle > RESET_CYCLES + 2) begin
      if (^{s_syn_tready, m_res_tvalid, s_axil_awready, s_axil_wready, s_axil_bvalid,
            s_axil_arready, s_axil_rvalid, m_axi_arvalid, m_axi_rready, irq} === 1'bx) begin
        fail($sformatf({"unknown control output: s_syn_tready %b, m_res_tvalid %b, awready %b, ",
                        "wready %b, bvalid %b, arready %b, rvalid %b, m_axi_arvalid %b, ",
                        "m_axi_rready %b, irq %b"}, s_syn_tready, m_res_tvalid, s_axil_awready,
                       s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                       m_axi_arvalid, m_axi_rready, irq));
      end

      // Syndrome beats by queue index
      if (s_syn_tready) in_counting = 1'b1;
      if (s_syn_tvalid && !s_syn_tready && in_counting) in_stall_total = in_stall_total + 1;
      if (s_syn_tvalid && s_syn_tready) begin
        syn_cycle[syn_accepted] = cycle;
        syn_accepted = syn_accepted + 1;
        syn_fired = 1'b1;
      end

      // Result beats
      if (m_res_tvalid && !m_res_tready) open_out_stall = open_out_stall + 1;
      if (m_res_tvalid && m_res_tready) result_beat;
    end
  end

  // Window ends of expected records: one line a record, the queue index of
  // the syndrome beat that ends its window, or - for a record without one
  task automatic load_expect(input string name, input string ends_name);
    reg     [8*1024-1:0] line;
    integer              descriptor;
    integer              line_number;
    integer              first_record;
    integer              records;
    reg                  last;
    reg                  in_record;
    begin
      descriptor   = open_case_file(name);
      line_number  = 0;
      first_record = expected_records;
      in_record    = 1'b0;
      while ($fgets(line, descriptor) != 0) begin
        line_number = line_number + 1;
        split_line(line);
        if (word_count != 0) begin
          if (word_count != 2 || !parse_flag(words[0])) file_error(name, line_number);
          last = parsed[0];
          if (!parse_word(words[1]) || expected_count == MAX_RES_BEATS ||
              expected_records == MAX_RECORDS) begin
            file_error(name, line_number);
          end
          expected_beats[expected_count] = {last, parsed};
          expected_count = expected_count + 1;
          if (!in_record) expected_line[expected_records] = line_number;
          expected_end[expected_records] = WINDOW_END_NONE;
          in_record = !last;
          if (last) expected_records = expected_records + 1;
        end
      end
      $fclose(descriptor);
      if (in_record) fail({name, " ends inside a record"});

      if (ends_name != "") begin
        descriptor  = open_case_file(ends_name);
        line_number = 0;
        records     = first_record;
        while ($fgets(line, descriptor) != 0) begin
          line_number = line_number + 1;
          split_line(line);
          if (word_count != 0) begin
            if (word_count != 1 || records == expected_records) file_error(ends_name, line_number);
            if (words[0] != "-") begin
              if (!parse_decimal(words[0])) file_error(ends_name, line_number);
              expected_end[records] = parsed;
            end
            records = records + 1;
          end
        end
        $fclose(descriptor);
        if (records != expected_records) begin
          fail($sformatf("%0s lists %0d window ends for %0d records", ends_name,
                         records - first_record, expected_records - first_record));
        end
      end
      $display("[%0d] expect %0s: %0d records", cycle, name, expected_records - first_record);
    end
  endtask

  // --------------------------------------------------------------------------
  // AXI4-Lite master
  // --------------------------------------------------------------------------
  // AW, W and the response start together, and each valid drops at the
  // falling edge after its transfer
  integer register_writes = 0;
  integer register_reads = 0;

  task automatic register_write(input [11:0] address, input [31:0] data, input [3:0] strobe);
    reg       address_done;
    reg       data_done;
    reg       response_done;
    reg [1:0] response;
    begin
      @(drive_event);
      s_axil_awaddr  = address;
      s_axil_awvalid = 1'b1;
      s_axil_wdata   = data;
      s_axil_wstrb   = strobe;
      s_axil_wvalid  = 1'b1;
      s_axil_bready  = 1'b1;
      address_done   = 1'b0;
      data_done      = 1'b0;
      response_done  = 1'b0;
      while (!response_done) begin
        @(sample_event);
        if (s_axil_awvalid && s_axil_awready === 1'b1) address_done = 1'b1;
        if (s_axil_wvalid && s_axil_wready === 1'b1) data_done = 1'b1;
        if (s_axil_bvalid === 1'b1) begin
          response_done = 1'b1;
          response = s_axil_bresp;
        end
        @(drive_event);
        if (address_done) s_axil_awvalid = 1'b0;
        if (data_done) s_axil_wvalid = 1'b0;
        if (response_done) s_axil_bready = 1'b0;
      end
      if (!address_done || !data_done) begin
        fail($sformatf("write %03h: response before the address and data were accepted",
                       address));
      end
      if (response !== RESP_OKAY) fail($sformatf("write %03h: BRESP %b", address, response));
      s_axil_awaddr = 12'd0;
      s_axil_wdata  = 32'd0;
      s_axil_wstrb  = 4'd0;
      register_writes = register_writes + 1;
    end
  endtask

  task automatic register_read(input [11:0] address, output [31:0] data);
    reg       address_done;
    reg       response_done;
    reg [1:0] response;
    begin
      @(drive_event);
      s_axil_araddr  = address;
      s_axil_arvalid = 1'b1;
      s_axil_rready  = 1'b1;
      address_done   = 1'b0;
      response_done  = 1'b0;
      while (!response_done) begin
        @(sample_event);
        if (s_axil_arvalid && s_axil_arready === 1'b1) address_done = 1'b1;
        if (s_axil_rvalid === 1'b1) begin
          response_done = 1'b1;
          response = s_axil_rresp;
          data = s_axil_rdata;
        end
        @(drive_event);
        if (address_done) s_axil_arvalid = 1'b0;
        if (response_done) s_axil_rready = 1'b0;
      end
      if (!address_done) fail($sformatf("read %03h: data before the address", address));
      if (response !== RESP_OKAY) fail($sformatf("read %03h: RRESP %b", address, response));
      if (^data === 1'bx) fail($sformatf("read %03h: unknown data %08h", address, data));
      s_axil_araddr = 12'd0;
      register_reads = register_reads + 1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Script commands
  // --------------------------------------------------------------------------
  task automatic command_read(input [11:0] address, input [31:0] expected, input [31:0] mask);
    reg [31:0] data;
    begin
      register_read(address, data);
      if ((data & mask) !== (expected & mask)) begin
        fail($sformatf("read %03h: data %08h, expected %08h under mask %08h", address, data,
                       expected, mask));
      end
    end
  endtask

  task automatic command_poll(input [11:0] address, input [31:0] expected, input [31:0] mask,
                              input integer limit);
    reg     [31:0] data;
    integer        count;
    reg            matched;
    begin
      matched = 1'b0;
      for (count = 1; count <= limit && !matched; count = count + 1) begin
        register_read(address, data);
        if ((data & mask) === (expected & mask)) begin
          matched = 1'b1;
          $display("[%0d] poll %03h: matched after %0d reads", cycle, address, count);
        end
      end
      if (!matched) begin
        fail($sformatf("poll %03h: data %08h after %0d reads, expected %08h under mask %08h",
                       address, data, limit, expected, mask));
      end
    end
  endtask

  // STAT_LATENCY, STAT_OUT_STALL and STAT_IN_STALL of the last ended job
  // against the port timing seen here
  task automatic command_stat_timing(input integer none, input [15:0] job);
    reg [31:0] data;
    begin
      if (none) begin
        if (closed_valid) fail($sformatf("stat_timing: job %04h ended, none expected", closed_job));
      end else begin
        if (!closed_valid) fail($sformatf("stat_timing: job %04h has not ended", job));
        if (closed_job != job) begin
          fail($sformatf("stat_timing: the last job ended is %04h, expected %04h", closed_job,
                         job));
        end
        register_read(REG_STAT_LATENCY, data);
        if (data !== closed_latency[31:0]) begin
          fail($sformatf("STAT_LATENCY reads %0d, expected %0d", data, closed_latency));
        end
        register_read(REG_STAT_OUT_STALL, data);
        if (data !== closed_out_stall[31:0]) begin
          fail($sformatf("STAT_OUT_STALL reads %0d, expected %0d", data, closed_out_stall));
        end
        register_read(REG_STAT_IN_STALL, data);
        if (data !== closed_in_stall[31:0]) begin
          fail($sformatf("STAT_IN_STALL reads %0d, expected %0d", data, closed_in_stall));
        end
        $display("[%0d] stat_timing: latency %0d, out stall %0d, in stall %0d", cycle,
                 closed_latency, closed_out_stall, closed_in_stall);
      end
    end
  endtask

  // One script line in words; a line that does not parse fails the run
  task automatic run_line;
    reg     [63:0] address;
    reg     [63:0] value;
    reg     [63:0] mask;
    integer        count;
    integer        ok;
    string         command;
    begin
      command = words[0];
      ok = 1;
      if (command == "write") begin
        ok = (word_count == 3 || word_count == 4) && parse_hex(words[1], 12);
        address = parsed;
        ok = ok && parse_hex(words[2], 32);
        value = parsed;
        mask = 64'hf;
        if (ok && word_count == 4) begin
          ok = parse_hex(words[3], 4);
          mask = parsed;
        end
        if (ok) register_write(address[11:0], value[31:0], mask[3:0]);

      end else if (command == "read" || command == "poll") begin
        ok = word_count == (command == "read" ? 4 : 5) && parse_hex(words[1], 12);
        address = parsed;
        ok = ok && parse_hex(words[2], 32);
        value = parsed;
        ok = ok && parse_hex(words[3], 32);
        mask = parsed;
        if (ok && command == "read") command_read(address[11:0], value[31:0], mask[31:0]);
        else if (ok) begin
          ok = parse_decimal(words[4]) && parsed > 0;
          if (ok) command_poll(address[11:0], value[31:0], mask[31:0], parsed);
        end

      end else if (command == "mem") begin
        ok = word_count == 3 && parse_hex(words[2], 32) && parsed[2:0] == 3'd0;
        if (ok) load_image(words[1], parsed[31:0]);

      end else if (command == "stream") begin
        ok = word_count == 2;
        if (ok) load_stream(words[1]);

      end else if (command == "expect") begin
        ok = word_count == 2 || word_count == 3;
        if (word_count == 2) load_expect(words[1], "");
        else if (ok) load_expect(words[1], words[2]);

      end else if (command == "wait_records") begin
        ok = word_count == 2 && parse_decimal(words[1]);
        count = parsed;
        if (ok) while (seen_records < count) @(sample_event);

      end else if (command == "wait_stream") begin
        ok = word_count == 1;
        if (ok) while (syn_accepted < syn_queued) @(sample_event);

      end else if (command == "idle") begin
        ok = word_count == 2 && parse_decimal(words[1]);
        count = parsed;
        if (ok) repeat (count) @(sample_event);

      end else if (command == "stat_timing") begin
        ok = word_count == 2 && (words[1] == "none" || parse_hex(words[1], 16));
        if (ok) command_stat_timing(words[1] == "none", parsed[15:0]);

      end else begin
        fail({"script: unknown command ", command});
      end
      if (!ok) fail({"script: cannot parse '", activity, "'"});
    end
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  integer max_cycles = DEFAULT_MAX_CYCLES;

  always @(sample_event) begin
    if (cycle >= max_cycles) fail($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin : p_script
    reg     [8*1024-1:0] line;
    integer              descriptor;
    integer              line_number;
    integer              index;

    if (!$value$plusargs("case=%s", case_dir)) fail("no +case=<dir> given");
    if ($value$plusargs("max_cycles=%d", max_cycles) && max_cycles <= 0) begin
      fail("bad +max_cycles");
    end
    $display("case %0s, watchdog at %0d cycles", case_dir, max_cycles);
    descriptor = open_case_file("script.txt");

    // Power-on reset from time zero, released at a falling edge
    repeat (RESET_CYCLES) @(drive_event);
    rst_n = 1'b1;

    // Commands in order
    line_number = 0;
    while ($fgets(line, descriptor) != 0) begin
      line_number = line_number + 1;
      split_line(line);
      if (word_count == MAX_WORDS) begin
        activity = $sformatf("script.txt line %0d", line_number);
        fail("script: too many words");
      end
      if (word_count != 0) begin
        activity = "";
        for (index = 0; index < word_count; index = index + 1) begin
          activity = {activity, index == 0 ? "" : " ", words[index]};
        end
        activity = $sformatf("script.txt line %0d '%0s'", line_number, activity);
        $display("[%0d] %0s", cycle, activity);
        $fflush;
        run_line;
      end
    end
    $fclose(descriptor);

    // Records still expected, then a quiet drain to catch extra records
    activity = "waiting for expected records after the script";
    while (seen_records < expected_records) @(sample_event);
    activity = "drain after the script";
    repeat (DRAIN_CYCLES) @(sample_event);
    if (seen_count != expected_count) begin
      fail($sformatf("%0d of %0d expected result beats received", seen_count, expected_count));
    end
    if (syn_accepted != syn_queued) begin
      fail($sformatf("%0d of %0d syndrome beats accepted", syn_accepted, syn_queued));
    end
    $display("summary at cycle %0d: %0d register writes, %0d reads, %0d syndrome beats,", cycle,
             register_writes, register_reads, syn_accepted);
    $display("  %0d memory bursts and %0d beats served, %0d unplaced reads", bursts_served,
             beats_served, unplaced_reads);
    if (!test_failed) begin
      $display("GLS TEST PASSED: %0d records of %0d beats matched in %0d cycles", seen_records,
               seen_count, cycle);
    end
    $finish;
  end

endmodule
