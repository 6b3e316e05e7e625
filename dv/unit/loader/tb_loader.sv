// ============================================================================
// tb_loader.sv : unit testbench for lbp_loader and lbp_ctx_store
// ============================================================================

`include "lbp_seed.svh"

module tb_loader;

  // Build sizes, and the count of observable group RAMs that each take
  // their own read request. Every field position below is typed from the
  // interface specification.
  /* verilator lint_off UNUSEDPARAM */
`include "lbp_build.vh"
`include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 1500000;
  localparam int RANDOM_LOADS = 10;

  localparam int STRIDE = 1 + 2 * LBP_LANES;
  localparam int STEPS = LBP_VARS / 64;
  localparam int SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam int FIXED_WORDS = 8 + STEPS * (8 + 65) + 1;
  localparam logic [31:0] MAGIC = 32'h5450_424C;

  localparam logic [3:0] KIND_NONE = 4'd0;
  localparam logic [3:0] KIND_HEADER = 4'd1;
  localparam logic [3:0] KIND_PRIOR = 4'd2;
  localparam logic [3:0] KIND_CRC = 4'd3;
  localparam logic [3:0] KIND_RRESP = 4'd4;

  // --------------------------------------------------------------------------
  // Table image
  // --------------------------------------------------------------------------
  class table_image;
    int          r_d;
    int          w;
    int          c;
    int          l_it;
    int          l_cm;
    logic [63:0] words[$];
    logic [ 2:0] desc[$];
    logic [127:0] seg[$];
    logic [511:0] prior[$];
    logic [63:0] obs[$];

    function int segments();
      return l_it + l_cm;
    endfunction

    function int length();
      return FIXED_WORDS + segments() * STRIDE;
    endfunction
  endclass

  // zlib CRC-32, one byte at a time, bytes of each word in little-endian order
  function automatic logic [31:0] crc32_words(ref logic [63:0] words[$], input int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < count; index++) begin
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        crc ^= {24'd0, words[index][8*byte_index+:8]};
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  function automatic logic [7:0] random_prior();
    int value;
    value = $urandom_range(254) - 127;
    return 8'(value);
  endfunction

  // Header and body with a valid CRC trailer
  function automatic table_image build_image(input int r_d, input int w, input int c,
                                             input int l_it, input int l_cm,
                                             input bit reserved_junk = 1'b0);
    table_image img;
    logic [63:0] word;
    img = new();
    img.r_d  = r_d;
    img.w    = w;
    img.c    = c;
    img.l_it = l_it;
    img.l_cm = l_cm;

    // Header
    word = {16'd0, 8'(LBP_LANES), 8'd1, MAGIC};
    if (reserved_junk) word[63:48] = 16'($urandom);
    img.words.push_back(word);
    word = {32'd0, 8'(c), 8'(w), 5'd0, 11'(r_d)};
    if (reserved_junk) {word[63:32], word[15:11]} = {32'($urandom), 5'($urandom)};
    img.words.push_back(word);
    word = {39'd0, 9'(l_cm), 7'd0, 9'(l_it)};
    if (reserved_junk) {word[63:25], word[15:9]} = {39'({$urandom, $urandom}), 7'($urandom)};
    img.words.push_back(word);
    word = {32'd0, 32'(img.length())};
    if (reserved_junk) word[63:32] = $urandom;
    img.words.push_back(word);
    for (int index = 4; index < 8; index++) begin
      img.words.push_back(reserved_junk ? {$urandom, $urandom} : 64'd0);
    end

    // Segments
    for (int addr = 0; addr < img.segments(); addr++) begin
      logic [2:0] desc;
      desc = 3'($urandom);
      img.desc.push_back(desc);
      word = {61'd0, desc};
      if (reserved_junk) word[63:3] = 61'({$urandom, $urandom});
      img.words.push_back(word);
      for (int lane = 0; lane < LBP_LANES; lane++) begin
        logic [127:0] seg;
        seg = {$urandom, $urandom, $urandom, $urandom};
        img.seg.push_back(seg);
        img.words.push_back(seg[63:0]);
        img.words.push_back(seg[127:64]);
      end
    end

    // Priors, never -128
    for (int step = 0; step < STEPS; step++) begin
      logic [511:0] prior;
      for (int pos = 0; pos < 64; pos++) prior[8*pos+:8] = random_prior();
      img.prior.push_back(prior);
      for (int index = 0; index < 8; index++) img.words.push_back(prior[64*index+:64]);
    end

    // Observable masks and commit flags
    for (int step = 0; step < STEPS; step++) begin
      for (int pos = 0; pos <= 64; pos++) begin
        word = {$urandom, $urandom};
        img.obs.push_back(word);
        img.words.push_back(word);
      end
    end
    return img;
  endfunction

  function automatic void seal(table_image img);
    img.words.push_back({32'd0, crc32_words(img.words, img.words.size())});
  endfunction

  // Random geometry inside every header rule
  function automatic void random_geometry(input bit full_size, output int r_d, output int w,
                                          output int c, output int l_it, output int l_cm);
    r_d = $urandom_range(1, LBP_CHECKS);
    // W x R_D within the checks and W x ceil(R_D / 64) within 32 beats
    w = $urandom_range(1, LBP_CHECKS / r_d);
    if (w * ((r_d + 63) / 64) > 32) w = 32 / ((r_d + 63) / 64);
    if (w < 1) w = 1;
    c = $urandom_range(1, w);
    if (full_size) begin
      l_it = LBP_ITER_ADDRS;
      l_cm = LBP_SEG_ADDRS - l_it;
    end else begin
      l_it = $urandom_range(1, 24);
      l_cm = $urandom_range(0, 12);
    end
  endfunction

  // Context RAM format of a 128-bit image segment word
  function automatic logic [LBP_SEG_W-1:0] ram_word(input logic [127:0] image_word);
    logic [LBP_SEG_W-1:0] word;
    logic [11:0] slot;
    word = '0;
    for (int index = 0; index < 8; index++) begin
      slot = image_word[12*index+:12];
      word[index*LBP_SLOT_W+:LBP_SLOT_W] = {slot[11], slot[4+:LBP_BANK_W], slot[3:0]};
    end
    word[8*LBP_SLOT_W+:LBP_CHECK_W] = image_word[96+:LBP_CHECK_W];
    word[8*LBP_SLOT_W+LBP_CHECK_W] = image_word[111];
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic                      clk;
  // The testbench samples the reset it drives into asynchronous reset pins
  /* verilator lint_off SYNCASYNCNET */
  logic                      rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  int                        cycle;
  bit                        failed;
  string                     stimulus = "reset";

  logic                      arvalid;
  logic                      arready = 1'b0;
  logic [              31:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic [               3:0] arid;
  logic                      rvalid = 1'b0;
  logic                      rready;
  logic [              63:0] rdata = '0;
  logic [               1:0] rresp = '0;
  logic                      rlast = 1'b0;

  logic                      load_start = 1'b0;
  logic [              31:0] load_addr = '0;
  logic [              19:0] load_words = '0;
  logic                      ldr_busy;
  logic                      ldr_done;
  logic                      ldr_error;
  logic [               3:0] ldr_error_kind;
  logic                      ldr_shadow_inval;
  logic                      ldr_shadow_set;
  logic                      ldr_geom_wr;
  logic [              10:0] ldr_geom_r_d;
  logic [               7:0] ldr_geom_w;
  logic [               7:0] ldr_geom_c;
  logic [               8:0] ldr_geom_l_it;
  logic [               8:0] ldr_geom_l_cm;
  logic                      ldr_desc_wr;
  logic [LBP_SEG_ADDR_W-1:0] ldr_desc_addr;
  logic [               2:0] ldr_desc_data;
  logic                      ldr_seg_wr;
  logic [LBP_SEG_ADDR_W-1:0] ldr_seg_addr;
  logic [    LBP_LANE_W-1:0] ldr_seg_lane;
  logic [     LBP_SEG_W-1:0] ldr_seg_data;
  logic                      ldr_prior_wr;
  logic [   LBP_SWEEP_W-1:0] ldr_prior_step;
  logic [             511:0] ldr_prior_data;
  logic                      ldr_obs_wr;
  logic [   LBP_SWEEP_W-1:0] ldr_obs_step;
  logic [               6:0] ldr_obs_pos;
  logic [              63:0] ldr_obs_data;

  logic                      swap_req = 1'b0;
  logic                      leg_busy = 1'b0;
  logic                      cmt_busy = 1'b0;
  logic                      ctx_swap_done;
  logic                      ctx_shadow_valid;
  logic                      ctx_active_valid;
  logic                      ctx_geom_match;
  logic [              10:0] ctx_r_d;
  logic [               7:0] ctx_w;
  logic [               7:0] ctx_c;
  logic [               8:0] ctx_l_it;
  logic [               8:0] ctx_l_cm;
  logic                      seg_rd = 1'b0;
  logic [LBP_SEG_ADDR_W-1:0] seg_addr = '0;
  logic [        SEGS_W-1:0] ctx_seg_dec;
  logic [               2:0] ctx_desc_dec;
  logic                      prior_rd = 1'b0;
  logic [   LBP_SWEEP_W-1:0] prior_step = '0;
  logic [             511:0] ctx_prior_sw1;
  logic                      obs_rd = 1'b0;
  logic [   LBP_SWEEP_W-1:0] obs_step = '0;
  logic                      obs_rd_q;
  logic [   LBP_SWEEP_W-1:0] obs_step_q;
  logic [            4095:0] ctx_obs_mask;
  logic [              63:0] ctx_commit_flags;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Read-port outputs, sampled in mid-cycle so that the checks read plain
  // variables (this keeps the simulator from copying the output logic into
  // every check)
  logic [SEGS_W-1:0] seen_seg;
  logic [       2:0] seen_desc;
  logic [     511:0] seen_prior;
  logic [    4095:0] seen_mask;
  logic [      63:0] seen_flags;

  always @(negedge clk) begin
    seen_seg   <= ctx_seg_dec;
    seen_desc  <= ctx_desc_dec;
    seen_prior <= ctx_prior_sw1;
    seen_mask  <= ctx_obs_mask;
    seen_flags <= ctx_commit_flags;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Observable requests reach the store a cycle later, as from the sweep
  // registers of the commit unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_rd_q   <= 1'b0;
      obs_step_q <= '0;
    end else begin
      obs_rd_q   <= obs_rd;
      obs_step_q <= obs_step;
    end
  end

  // --------------------------------------------------------------------------
  // Designs under test
  // --------------------------------------------------------------------------
  lbp_loader u_loader (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arid      (arid),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rid       (4'd0),
      .host_load_start (load_start),
      .host_load_addr  (load_addr),
      .host_load_words (load_words),
      .ldr_busy        (ldr_busy),
      .ldr_done        (ldr_done),
      .ldr_error       (ldr_error),
      .ldr_error_kind  (ldr_error_kind),
      .ldr_shadow_inval(ldr_shadow_inval),
      .ldr_shadow_set  (ldr_shadow_set),
      .ldr_geom_wr     (ldr_geom_wr),
      .ldr_geom_r_d    (ldr_geom_r_d),
      .ldr_geom_w      (ldr_geom_w),
      .ldr_geom_c      (ldr_geom_c),
      .ldr_geom_l_it   (ldr_geom_l_it),
      .ldr_geom_l_cm   (ldr_geom_l_cm),
      .ldr_desc_wr     (ldr_desc_wr),
      .ldr_desc_addr   (ldr_desc_addr),
      .ldr_desc_data   (ldr_desc_data),
      .ldr_seg_wr      (ldr_seg_wr),
      .ldr_seg_addr    (ldr_seg_addr),
      .ldr_seg_lane    (ldr_seg_lane),
      .ldr_seg_data    (ldr_seg_data),
      .ldr_prior_wr    (ldr_prior_wr),
      .ldr_prior_step  (ldr_prior_step),
      .ldr_prior_data  (ldr_prior_data),
      .ldr_obs_wr      (ldr_obs_wr),
      .ldr_obs_step    (ldr_obs_step),
      .ldr_obs_pos     (ldr_obs_pos),
      .ldr_obs_data    (ldr_obs_data)
  );

  lbp_ctx_store u_ctx_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .ldr_shadow_inval   (ldr_shadow_inval),
      .ldr_shadow_set     (ldr_shadow_set),
      .ldr_geom_wr        (ldr_geom_wr),
      .ldr_geom_r_d       (ldr_geom_r_d),
      .ldr_geom_w         (ldr_geom_w),
      .ldr_geom_c         (ldr_geom_c),
      .ldr_geom_l_it      (ldr_geom_l_it),
      .ldr_geom_l_cm      (ldr_geom_l_cm),
      .ldr_desc_wr        (ldr_desc_wr),
      .ldr_desc_addr      (ldr_desc_addr),
      .ldr_desc_data      (ldr_desc_data),
      .ldr_seg_wr         (ldr_seg_wr),
      .ldr_seg_addr       (ldr_seg_addr),
      .ldr_seg_lane       (ldr_seg_lane),
      .ldr_seg_data       (ldr_seg_data),
      .ldr_prior_wr       (ldr_prior_wr),
      .ldr_prior_step     (ldr_prior_step),
      .ldr_prior_data     (ldr_prior_data),
      .ldr_obs_wr         (ldr_obs_wr),
      .ldr_obs_step       (ldr_obs_step),
      .ldr_obs_pos        (ldr_obs_pos),
      .ldr_obs_data       (ldr_obs_data),
      .host_swap_pending  (swap_req),
      .host_job_running   (1'b0),
      .leg_ctx_busy       (leg_busy),
      .cmt_ctx_busy       (cmt_busy),
      .leg_win_done       (1'b0),
      .ctx_swap_done      (ctx_swap_done),
      .ctx_shadow_valid   (ctx_shadow_valid),
      .ctx_active_valid   (ctx_active_valid),
      .ctx_geom_match     (ctx_geom_match),
      .ctx_r_d            (ctx_r_d),
      .ctx_w              (ctx_w),
      .ctx_c              (ctx_c),
      .ctx_l_it           (ctx_l_it),
      .ctx_l_cm           (ctx_l_cm),
      .sch_issue_free     (seg_rd),
      .sch_issue_decide   (1'b0),
      .sch_issue_id       ('0),
      .chk_iter_fail      (1'b0),
      .chk_iter_id        ('0),
      .sch_stall_iter     (1'b0),
      .sch_stall_scan     (1'b0),
      .vpu_hazard_hz      ('0),
      .osd_hold_hz        (1'b0),
      .sch_addr_tf        (seg_addr),
      .ctx_seg_dec        (ctx_seg_dec),
      .ctx_desc_dec       (ctx_desc_dec),
      .leg_sweep_valid_sw0(prior_rd),
      .leg_sweep_step_sw0 (prior_step),
      .leg_osd_active     (1'b0),
      .osd_sweep_valid_sw0(1'b0),
      .osd_sweep_step_sw0 ('0),
      .ctx_prior_sw1      (ctx_prior_sw1),
      .cmt_obs_rd         ({LBP_OBS_GROUPS{obs_rd_q}}),
      .cmt_obs_step       ({LBP_OBS_GROUPS{obs_step_q}}),
      .ctx_obs_mask       (ctx_obs_mask),
      .ctx_commit_flags   (ctx_commit_flags)
  );

  bind lbp_loader lbp_loader_checker #(
      .LDERR_W(LBP_LDERR_W)
  ) u_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rid       (m_axi_rid),
      .host_load_start (host_load_start),
      .ldr_busy        (ldr_busy),
      .ldr_done        (ldr_done),
      .ldr_error       (ldr_error),
      .ldr_error_kind  (ldr_error_kind),
      .ldr_shadow_inval(ldr_shadow_inval),
      .ldr_shadow_set  (ldr_shadow_set),
      .ldr_geom_wr     (ldr_geom_wr),
      .ldr_desc_wr     (ldr_desc_wr),
      .ldr_seg_wr      (ldr_seg_wr),
      .ldr_prior_wr    (ldr_prior_wr),
      .ldr_obs_wr      (ldr_obs_wr),
      .ldr_obs_pos     (ldr_obs_pos)
  );

  bind lbp_ctx_store lbp_ctx_store_checker u_checker (
      .clk                (clk),
      .rst_n              (rst_n),
      .ldr_shadow_inval   (ldr_shadow_inval),
      .ldr_shadow_set     (ldr_shadow_set),
      .ldr_geom_wr        (ldr_geom_wr),
      .ldr_desc_wr        (ldr_desc_wr),
      .ldr_seg_wr         (ldr_seg_wr),
      .ldr_prior_wr       (ldr_prior_wr),
      .ldr_obs_wr         (ldr_obs_wr),
      .host_swap_req      (host_swap_req),
      .leg_ctx_busy       (leg_ctx_busy),
      .cmt_ctx_busy       (cmt_ctx_busy),
      .leg_win_done       (leg_win_done),
      .ctx_swap_done      (ctx_swap_done),
      .ctx_shadow_valid   (ctx_shadow_valid),
      .ctx_active_valid   (ctx_active_valid),
      .sch_ctx_rd_tf      (sch_ctx_rd_tf),
      .sweep_valid_sw0    (sweep_valid_sw0),
      .cmt_obs_rd         (|cmt_obs_rd)
  );

  bind lbp_ram_2p lbp_ram_2p_checker #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram_checker (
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
  ) u_ram_checker (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata)
  );

  // --------------------------------------------------------------------------
  // Failure reporting and watchdog
  // --------------------------------------------------------------------------
  string seed_name;

  task automatic fail(input string expected, input string seen);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: seed %s, stimulus %s, expected %s, seen %s", seed_name, stimulus,
               expected, seen);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("completion within %0d cycles", WATCHDOG_CYCLES), "watchdog expired");
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // AXI4 memory slave
  // --------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int          beats;
    int          sent;
    int          delay;
  } burst_t;

  logic [63:0] memory[longint];
  burst_t      bursts[$];
  int          ar_ready_rate = 70;
  int          r_gap_rate = 20;
  int          r_latency_max = 12;
  int          error_beat = -1;
  int          beats_sent;
  int          max_outstanding;
  int          full_bursts;
  int          split_bursts;

  function automatic logic [63:0] memory_word(input logic [31:0] byte_addr);
    longint key;
    key = longint'(byte_addr >> 3);
    if (memory.exists(key)) return memory[key];
    return {byte_addr, ~byte_addr};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bursts.delete();
    end else begin
      bit beat_taken;
      beat_taken = rvalid && rready;
      arready <= $urandom_range(99) < ar_ready_rate;

      // Address channel
      if (arvalid && arready) begin
        burst_t burst;
        burst.addr  = araddr;
        burst.beats = int'(arlen) + 1;
        burst.sent  = 0;
        burst.delay = $urandom_range(r_latency_max);
        bursts.push_back(burst);
        if (bursts.size() > max_outstanding) max_outstanding = bursts.size();
        if (burst.beats == 256) full_bursts++;
        if ((int'(araddr[11:0]) + 8 * burst.beats) == 4096 && burst.beats != 256) split_bursts++;
      end

      // Data channel, in order, with a first-beat latency and random gaps
      if (beat_taken) begin
        bursts[0].sent++;
        beats_sent++;
        if (bursts[0].sent == bursts[0].beats) void'(bursts.pop_front());
      end
      foreach (bursts[index]) if (bursts[index].delay > 0) bursts[index].delay--;
      if (!rvalid || beat_taken) begin
        if (bursts.size() > 0 && bursts[0].delay == 0 && $urandom_range(99) >= r_gap_rate) begin
          logic [31:0] byte_addr;
          byte_addr = bursts[0].addr + 32'(8 * bursts[0].sent);
          rvalid <= 1'b1;
          rdata  <= memory_word(byte_addr);
          rlast  <= bursts[0].sent == bursts[0].beats - 1;
          rresp  <= (beats_sent == error_beat) ? 2'b10 : 2'b00;
        end else begin
          rvalid <= 1'b0;
          rdata  <= {$urandom, $urandom};
          rlast  <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Loads
  // --------------------------------------------------------------------------
  table_image active_img;
  table_image shadow_img;

  function automatic logic [31:0] random_base(input int words);
    logic [31:0] base;
    case ($urandom_range(3))
      0: base = 32'h0001_0000 - 32'(8 * $urandom_range(1, 40));
      1: base = {12'h0, 20'($urandom)} & 32'hFFFF_FFF8;
      2: base = 32'h0010_0000;
      default: base = 32'h8000_0000 | ({$urandom} & 32'h0FFF_FFF8);
    endcase
    if (longint'(base) + longint'(8 * words) > 64'hFFFF_FFFF) base = 32'h0002_0000;
    return base;
  endfunction

  // Runs one load and returns its outcome
  task automatic run_load(input table_image img, input int words, output logic [3:0] kind);
    logic [31:0] base;
    base = random_base(img.words.size());
    memory.delete();
    foreach (img.words[index]) memory[longint'(base >> 3) + index] = img.words[index];
    beats_sent = 0;
    load_start <= 1'b1;
    load_addr  <= base | 32'($urandom_range(7));
    load_words <= 20'(words);
    @(posedge clk);
    load_start <= 1'b0;
    load_addr  <= $urandom;
    load_words <= 20'($urandom);
    while (!ldr_done && !ldr_error) @(posedge clk);
    kind = ldr_done ? KIND_NONE : ldr_error_kind;
    if (ldr_done && !ldr_shadow_set) fail("shadow set with done", "no set");
    if (ldr_busy) fail("busy low at the end of the load", "busy");
    if (bursts.size() != 0 || rvalid) fail("every requested beat read", "beats left");
    @(posedge clk);
    if (ctx_shadow_valid !== (kind == KIND_NONE)) begin
      fail($sformatf("shadow valid %0d", kind == KIND_NONE), $sformatf("%0d", ctx_shadow_valid));
    end
    // Every word of LOAD_WORDS is read unless an RRESP error stops the load
    if (kind != KIND_RRESP && beats_sent != words) begin
      fail($sformatf("%0d beats read", words), $sformatf("%0d", beats_sent));
    end
  endtask

  task automatic do_swap(input int busy_cycles = 0);
    swap_req <= 1'b1;
    for (int index = 0; index < busy_cycles; index++) begin
      leg_busy <= 1'($urandom_range(1));
      cmt_busy <= 1'b1;
      @(posedge clk);
      if (ctx_swap_done) fail("no swap while a reader is busy", "swap");
    end
    leg_busy <= 1'b0;
    cmt_busy <= 1'b0;
    // The swap is taken at the first edge with both flags low and shows as
    // ctx_swap_done in the cycle after it
    @(posedge clk);
    if (ctx_swap_done) fail("no swap before the readers go idle", "swap");
    @(posedge clk);
    if (!ctx_swap_done) fail("swap one cycle after the readers go idle", "no swap");
    swap_req <= 1'b0;
    @(posedge clk);
    if (ctx_swap_done) fail("one swap", "a second swap");
    if (!ctx_active_valid || ctx_shadow_valid) fail("active valid, shadow invalid", "other flags");
    active_img = shadow_img;
    shadow_img = null;
  endtask

  // --------------------------------------------------------------------------
  // Readback through the read ports
  // --------------------------------------------------------------------------
  task automatic check_geometry(input table_image img);
    if (int'(ctx_r_d) != img.r_d || int'(ctx_w) != img.w || int'(ctx_c) != img.c ||
        int'(ctx_l_it) != img.l_it || int'(ctx_l_cm) != img.l_cm) begin
      fail($sformatf("geometry %0d %0d %0d %0d %0d", img.r_d, img.w, img.c, img.l_it, img.l_cm),
           $sformatf("%0d %0d %0d %0d %0d", ctx_r_d, ctx_w, ctx_c, ctx_l_it, ctx_l_cm));
    end
  endtask

  // Segment words and descriptors, with idle cycles in which the outputs
  // must hold the last word read
  task automatic check_segments(input table_image img, input int reads, input bit in_order);
    int expect_addr[$];
    int last_addr;
    last_addr = -1;
    leg_busy <= 1'b1;
    for (int step = 0; step < reads + 2; step++) begin
      if (step < reads && $urandom_range(99) >= 25) begin
        int addr;
        addr = in_order ? step % img.segments() : $urandom_range(img.segments() - 1);
        seg_rd   <= 1'b1;
        seg_addr <= LBP_SEG_ADDR_W'(addr);
        last_addr = addr;
      end else begin
        seg_rd   <= 1'b0;
        seg_addr <= LBP_SEG_ADDR_W'($urandom);
      end
      expect_addr.push_back(last_addr);
      @(posedge clk);
      if (expect_addr.size() > 1) begin
        int addr;
        addr = expect_addr.pop_front();
        if (addr >= 0) begin
          logic [SEGS_W-1:0] expected;
          for (int lane = 0; lane < LBP_LANES; lane++) begin
            expected[lane*LBP_SEG_W+:LBP_SEG_W] = ram_word(img.seg[addr*LBP_LANES+lane]);
          end
          if (seen_seg !== expected) begin
            fail($sformatf("address %0d segments %h", addr, expected), $sformatf("%h", seen_seg));
          end
          if (seen_desc !== img.desc[addr]) begin
            fail($sformatf("address %0d descriptor %0d", addr, img.desc[addr]),
                 $sformatf("%0d", seen_desc));
          end
        end
      end
    end
    seg_rd   <= 1'b0;
    leg_busy <= 1'b0;
    @(posedge clk);
  endtask

  task automatic check_priors_and_masks(input table_image img);
    int order[$];
    logic [4095:0] expected_mask;
    for (int step = 0; step < STEPS; step++) order.push_back(step);
    order.shuffle();
    foreach (order[index]) begin
      int step;
      step = order[index];
      prior_rd   <= 1'b1;
      prior_step <= LBP_SWEEP_W'(step);
      obs_rd     <= 1'b1;
      obs_step   <= LBP_SWEEP_W'(step);
      @(posedge clk);
      prior_rd <= 1'b0;
      obs_rd   <= 1'b0;
      @(posedge clk);
      if (seen_prior !== img.prior[step]) begin
        fail($sformatf("priors of step %0d", step), "other priors");
      end
      // The request reaches the store a cycle later, as from the commit unit
      @(posedge clk);
      for (int pos = 0; pos < 64; pos++) expected_mask[64*pos+:64] = img.obs[65*step+pos];
      if (seen_mask !== expected_mask) begin
        fail($sformatf("step %0d masks %h", step, expected_mask), $sformatf("%h", seen_mask));
      end
      if (seen_flags !== img.obs[65*step+64]) begin
        fail($sformatf("step %0d commit flags %h", step, img.obs[65*step+64]),
             $sformatf("%h", seen_flags));
      end
    end
  endtask

  // Segment reads run in one process so that the check exists only once
  table_image reader_img;
  int         reader_count;
  bit         reader_in_order;
  bit         reader_go;

  initial begin
    forever begin
      wait (reader_go);
      check_segments(reader_img, reader_count, reader_in_order);
      reader_go = 1'b0;
    end
  end

  task automatic read_segments(input table_image img, input int count, input bit in_order);
    reader_img      = img;
    reader_count    = count;
    reader_in_order = in_order;
    reader_go       = 1'b1;
    wait (!reader_go);
  endtask

  task automatic check_active(input table_image img);
    check_geometry(img);
    read_segments(img, img.segments(), 1'b1);
    read_segments(img, 3 * img.segments(), 1'b0);
    check_priors_and_masks(img);
  endtask

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  typedef enum {
    CASE_GOOD,
    CASE_GEOMETRY,
    CASE_HEADER,
    CASE_WORDS,
    CASE_CRC,
    CASE_PRIOR,
    CASE_RRESP,
    CASE_RESET
  } case_kind_t;

  typedef struct {
    case_kind_t kind;
    int         variant;
    bit         full_size;
    bit         swap;
    int         busy_cycles;
    bit         read_beside;
    logic [3:0] expected;
    string      name;
  } load_case_t;

  load_case_t cases[$];
  int         prior_beat;

  function automatic void add_case(input case_kind_t kind, input int variant, input bit full_size,
                                   input bit swap, input int busy_cycles, input bit read_beside,
                                   input logic [3:0] expected, input string name);
    load_case_t item;
    item.kind        = kind;
    item.variant     = variant;
    item.full_size   = full_size;
    item.swap        = swap;
    item.busy_cycles = busy_cycles;
    item.read_beside = read_beside;
    item.expected    = expected;
    item.name        = name;
    cases.push_back(item);
  endfunction

  // Breaks one header rule of an image built as (16, 2, 1, 6, 2); rule 4
  // (R_D above the checks) also breaks W x R_D, which cannot be avoided
  function automatic void break_header(input table_image img, input int rule);
    case (rule)
      0: img.words[0][31:0] = MAGIC ^ 32'h0000_0100;
      1: img.words[0][39:32] = 8'd2;
      2: img.words[0][47:40] = 8'(LBP_LANES * 2);
      3: img.words[1][10:0] = 11'd0;
      4: img.words[1][10:0] = 11'(LBP_CHECKS + 1);
      5: img.words[1][23:16] = 8'd0;
      6: img.words[1][31:24] = 8'd0;
      7: img.words[1][31:24] = 8'd3;
      8: img.words[2][8:0] = 9'd0;
      9: img.words[2][8:0] = 9'(LBP_ITER_ADDRS + 1);
      10: img.words[2][24:16] = 9'(LBP_SEG_ADDRS - 6 + 1);
      11: img.words[3][31:0] = img.words[3][31:0] + 32'd1;
      // W x R_D above the checks, with R_D and W each in range
      12: begin
        img.words[1][10:0]  = 11'(LBP_CHECKS / 2 + 1);
        img.words[1][23:16] = 8'd2;
      end
      // W x ceil(R_D / 64) above 32 beats with W x R_D in range
      13: begin
        img.words[1][10:0]  = 11'd1;
        img.words[1][23:16] = 8'd33;
        img.words[1][31:24] = 8'd1;
      end
      // WORDS with a high bit set
      default: img.words[3][31:0] = img.words[3][31:0] | 32'h8000_0000;
    endcase
  endfunction

  // Image of a case and the LOAD_WORDS it is loaded with
  function automatic table_image case_image(input load_case_t item, output int words);
    table_image img;
    int r_d;
    int w;
    int c;
    int l_it;
    int l_cm;
    int step;
    int pos;

    // Geometry
    {r_d, w, c, l_it, l_cm} = {32'd16, 32'd2, 32'd1, 32'd6, 32'd2};
    if (item.kind inside {CASE_GOOD, CASE_RESET}) begin
      random_geometry(item.full_size, r_d, w, c, l_it, l_cm);
    end else if (item.kind == CASE_GEOMETRY) begin
      // Variant 0 keeps the active geometry, variant 1 changes C, W or R_D
      {r_d, w, c, l_it, l_cm} = {active_img.r_d, active_img.w, active_img.c, 32'd5, 32'd3};
      if (item.variant == 1) begin
        if (w > 1) c = c == 1 ? 2 : 1;
        else r_d = r_d == 1 ? 2 : 1;
      end
    end
    img = build_image(r_d, w, c, l_it, l_cm, item.kind == CASE_GOOD && $urandom_range(3) == 0);

    // Faults placed before the CRC is taken
    if (item.kind == CASE_HEADER) break_header(img, item.variant);
    if (item.kind == CASE_RRESP && item.variant == 3) break_header(img, 0);
    if (item.kind == CASE_PRIOR || (item.kind == CASE_RRESP && item.variant == 4)) begin
      step = item.variant == 0 ? 0 : item.variant == 1 ? STEPS - 1 : $urandom_range(STEPS - 1);
      pos  = $urandom_range(63);
      prior_beat = 8 + img.segments() * STRIDE + 8 * step + pos / 8;
      img.words[prior_beat][8*(pos%8)+:8] = 8'h80;
    end
    seal(img);

    // Faults placed after it
    if (item.kind == CASE_CRC) begin
      case (item.variant)
        0: img.words[$] ^= 64'h1 << $urandom_range(31);
        1: img.words[$urandom_range(8, img.words.size() - 2)] ^= 64'h1 << $urandom_range(63);
        default: img.words[$][63:32] = 32'h1;
      endcase
    end

    words = img.words.size();
    if (item.kind == CASE_WORDS) begin
      case (item.variant)
        0: words = img.words.size() + 1;
        1: words = img.words.size() - 1;
        2: words = 5;
        default: words = 0;
      endcase
    end
    return img;
  endfunction

  // Mid-load reset, then a load that starts in the first cycle after it
  task automatic reset_during_load(input table_image img);
    int cut;
    memory.delete();
    foreach (img.words[index]) memory[64'h2000 + index] = img.words[index];
    load_start <= 1'b1;
    load_addr  <= 32'h0001_0000;
    load_words <= 20'(img.words.size());
    @(posedge clk);
    load_start <= 1'b0;
    cut = $urandom_range(2, img.words.size());
    repeat (cut) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    if (ldr_busy || arvalid || rready || ctx_active_valid || ctx_shadow_valid) begin
      fail("quiet loader and no valid context in reset", "active");
    end
    wait_cycles(2);
    rst_n <= 1'b1;
    active_img = null;
    shadow_img = null;
  endtask

  task automatic run_case(input load_case_t item);
    table_image img;
    int words;
    logic [3:0] kind;
    stimulus = item.name;
    img = case_image(item, words);
    r_gap_rate    = $urandom_range(0, 60);
    r_latency_max = $urandom_range(0, 40);
    ar_ready_rate = $urandom_range(10, 100);
    if (item.kind == CASE_RRESP) begin
      case (item.variant)
        0: error_beat = 0;
        1: error_beat = words - 1;
        2: error_beat = $urandom_range(words - 1);
        3: error_beat = words - 2;
        default: error_beat = prior_beat;
      endcase
    end

    if (item.kind == CASE_RESET) reset_during_load(img);

    // Load, with reads of the active context alongside when asked
    fork
      run_load(img, words, kind);
      if (item.read_beside && active_img != null) begin
        while (!ldr_busy) @(posedge clk);
        while (ldr_busy) begin
          read_segments(active_img, 64, 1'b0);
          check_priors_and_masks(active_img);
        end
      end
    join
    error_beat = -1;
    if (kind !== item.expected) begin
      fail($sformatf("load outcome %0d", item.expected), $sformatf("%0d", kind));
    end
    shadow_img = kind == KIND_NONE ? img : null;

    if (item.kind == CASE_GEOMETRY) begin
      if (ctx_geom_match !== (item.variant == 0)) begin
        fail($sformatf("geometry match %0d", item.variant == 0), "other");
      end
    end

    // The active context is untouched by a failed load
    if (kind != KIND_NONE && active_img != null) begin
      check_geometry(active_img);
      read_segments(active_img, 8, 1'b0);
    end

    if (item.swap && kind == KIND_NONE) begin
      do_swap(item.busy_cycles);
      check_active(active_img);
    end
  endtask

  task automatic test_crc_reference();
    logic [63:0] words[$];
    stimulus = "testbench CRC of the bytes \"12345678\"";
    words.push_back(64'h3837_3635_3433_3231);
    if (crc32_words(words, 1) !== 32'h9AE0_DAAF) fail("0x9AE0DAAF", "other CRC");
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    seed_name = lbp_seed_name();
    void'($urandom(lbp_seed_from_name(seed_name)));
    cycle = 0;
    // Reset is asserted with an edge so that it acts before the first clock
    #1 rst_n = 1'b0;

    add_case(CASE_GOOD, 0, 1'b0, 1'b1, 0, 1'b0, KIND_NONE, "first load and swap");
    add_case(CASE_GOOD, 0, 1'b1, 1'b1, 7, 1'b1, KIND_NONE, "full-size load beside active reads");
    for (int load = 0; load < RANDOM_LOADS; load++) begin
      add_case(CASE_GOOD, 0, 1'b0, 1'b1, $urandom_range(5), 1'($urandom_range(1)), KIND_NONE,
               $sformatf("random load %0d", load));
    end
    add_case(CASE_GEOMETRY, 0, 1'b0, 1'b0, 0, 1'b0, KIND_NONE, "same geometry");
    add_case(CASE_GEOMETRY, 1, 1'b0, 1'b0, 0, 1'b0, KIND_NONE, "other geometry");
    for (int rule = 0; rule <= 14; rule++) begin
      add_case(CASE_HEADER, rule, 1'b0, 1'b0, 0, 1'b0, KIND_HEADER,
               $sformatf("header rule %0d", rule));
    end
    add_case(CASE_WORDS, 0, 1'b0, 1'b0, 0, 1'b0, KIND_HEADER, "LOAD_WORDS one above WORDS");
    add_case(CASE_WORDS, 1, 1'b0, 1'b0, 0, 1'b0, KIND_HEADER, "LOAD_WORDS one below WORDS");
    add_case(CASE_WORDS, 2, 1'b0, 1'b0, 0, 1'b0, KIND_HEADER, "LOAD_WORDS of 5");
    add_case(CASE_WORDS, 3, 1'b0, 1'b0, 0, 1'b0, KIND_HEADER, "LOAD_WORDS of 0");
    add_case(CASE_CRC, 0, 1'b0, 1'b0, 0, 1'b1, KIND_CRC, "trailer bit flipped");
    add_case(CASE_CRC, 1, 1'b0, 1'b0, 0, 1'b0, KIND_CRC, "body bit flipped");
    add_case(CASE_CRC, 2, 1'b0, 1'b0, 0, 1'b0, KIND_NONE, "trailer bits 63:32 ignored");
    for (int variant = 0; variant < 3; variant++) begin
      add_case(CASE_PRIOR, variant, 1'b0, 1'b0, 0, 1'b0, KIND_PRIOR,
               $sformatf("prior -128, variant %0d", variant));
    end
    for (int variant = 0; variant < 3; variant++) begin
      add_case(CASE_RRESP, variant, 1'b0, 1'b0, 0, 1'b0, KIND_RRESP,
               $sformatf("RRESP error, variant %0d", variant));
    end
    add_case(CASE_RRESP, 3, 1'b0, 1'b0, 0, 1'b0, KIND_RRESP, "RRESP error after a header error");
    add_case(CASE_RRESP, 4, 1'b0, 1'b0, 0, 1'b0, KIND_RRESP, "RRESP error on the beat of a -128 prior");
    add_case(CASE_GOOD, 0, 1'b0, 1'b1, 2, 1'b0, KIND_NONE, "good load after errors");
    add_case(CASE_RESET, 0, 1'b1, 1'b1, 0, 1'b0, KIND_NONE, "reset in a full-size load");
    add_case(CASE_RESET, 0, 1'b0, 1'b1, 1, 1'b0, KIND_NONE, "reset in a small load");
    add_case(CASE_GOOD, 0, 1'b0, 1'b1, 3, 1'b0, KIND_NONE, "load after reset");

    wait_cycles(3);
    rst_n <= 1'b1;
    @(posedge clk);

    test_crc_reference();
    foreach (cases[index]) run_case(cases[index]);

    stimulus = "burst coverage";
    if (max_outstanding != 4) fail("four bursts outstanding", $sformatf("%0d", max_outstanding));
    if (full_bursts == 0) fail("256-beat bursts", "none");
    if (split_bursts == 0) fail("bursts cut at a 4 KB boundary", "none");

    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
