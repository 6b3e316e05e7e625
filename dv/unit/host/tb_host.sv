// ============================================================================
// tb_host.sv : unit testbench for lbp_host
// ============================================================================

`include "lbp_seed.svh"

module tb_host;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_ACCESSES = 3000;
  localparam int RANDOM_JOBS = 12;
  localparam int HELD_READ_ROUNDS = 9;
  localparam int AR_WAIT_CYCLES = 16;

  // Register map as the interface specification gives it
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_ERR_STATUS = 12'h018;
  localparam logic [11:0] REG_ERR_FIRST = 12'h01C;
  localparam logic [11:0] REG_LOAD_ADDR = 12'h020;
  localparam logic [11:0] REG_LOAD_WORDS = 12'h024;
  localparam logic [11:0] REG_DEC_NORM = 12'h030;
  localparam logic [11:0] REG_DEC_MODE = 12'h034;
  localparam logic [11:0] REG_DEC_GAMMA = 12'h038;
  localparam logic [11:0] REG_DEC_OSD = 12'h03C;
  localparam logic [11:0] REG_DEC_CAP0 = 12'h040;
  localparam logic [11:0] REG_JOB_ID = 12'h050;
  localparam logic [11:0] REG_JOB_WINDOWS = 12'h054;
  localparam logic [11:0] REG_JOB_SEED = 12'h058;
  localparam logic [11:0] REG_JOB_FLAGS = 12'h05C;
  localparam logic [11:0] REG_STAT_JOB = 12'h080;
  localparam logic [11:0] REG_STAT_WINDOWS = 12'h084;
  localparam logic [11:0] REG_STAT_ITERS = 12'h088;
  localparam logic [11:0] REG_STAT_LEGS = 12'h08C;
  localparam logic [11:0] REG_STAT_SAT = 12'h090;
  localparam logic [11:0] REG_STAT_FAIL = 12'h094;
  localparam logic [11:0] REG_STAT_LATENCY = 12'h098;
  localparam logic [11:0] REG_STAT_HOLDS = 12'h09C;
  localparam logic [11:0] REG_STAT_IN_STALL = 12'h0A0;
  localparam logic [11:0] REG_STAT_OUT_STALL = 12'h0A4;
  localparam logic [11:0] REG_STAT_OSD_RUN = 12'h0A8;
  localparam logic [11:0] REG_STAT_OSD_SAT = 12'h0AC;
  localparam logic [11:0] REG_BACKLOG = 12'h0B0;

  localparam logic [31:0] CTRL_LOAD = 32'h1;
  localparam logic [31:0] CTRL_SWAP = 32'h2;
  localparam logic [31:0] CTRL_PUSH = 32'h4;

  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_JOB_ERROR = 1;
  localparam int IRQ_LOAD_DONE = 2;
  localparam int IRQ_LOAD_ERROR = 3;
  localparam int IRQ_SWAP_DONE = 4;

  localparam int ERR_CONFLICT = 0;
  localparam int ERR_WATCHDOG = 1;
  localparam int ERR_FRAMING = 2;
  localparam int ERR_QUEUE_FULL = 3;
  localparam int ERR_BAD_DESC = 4;
  localparam int ERR_HEADER = 5;
  localparam int ERR_PRIOR = 6;
  localparam int ERR_CRC = 7;
  localparam int ERR_RRESP = 8;
  localparam int ERR_SWAP_REJ = 9;
  localparam int ERR_LOAD_REJ = 10;

  // Small build: 8 lanes, 1024 variables, 256 checks, revision 0x10 (release 1.0)
  localparam logic [31:0] BUILD_VALUE = 32'h1004_1008;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] writable;
    bit          rw;
  } reg_info_t;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic         clk;
  // The testbench samples the reset it drives into asynchronous reset pins
  /* verilator lint_off SYNCASYNCNET */
  logic         rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  int           cycle;
  bit           failed;
  string        stimulus = "reset";

  logic         awvalid = 1'b0;
  logic         awready;
  logic [ 11:0] awaddr = '0;
  logic         wvalid = 1'b0;
  logic         wready;
  logic [ 31:0] wdata = '0;
  logic [  3:0] wstrb = '0;
  logic         bvalid;
  logic         bready = 1'b0;
  logic [  1:0] bresp;
  logic         arvalid = 1'b0;
  logic         arready;
  logic [ 11:0] araddr = '0;
  logic         rvalid;
  logic         rready = 1'b0;
  logic [ 31:0] rdata;
  logic [  1:0] rresp;
  logic         irq;

  logic         host_job_start;
  logic [ 15:0] host_job_id;
  logic [ 15:0] host_job_windows;
  logic [ 31:0] host_job_seed;
  logic         host_job_dump;
  logic [  4:0] host_cfg_norm_a;
  logic [  3:0] host_cfg_norm_b;
  logic         host_cfg_flooding;
  logic [  4:0] host_cfg_legs;
  logic [  4:0] host_cfg_sol_target;
  logic [  7:0] host_cfg_gamma_min;
  logic [  7:0] host_cfg_gamma_max;
  logic [127:0] host_cfg_caps;
  logic         host_cfg_osd_enable;
  logic         host_cfg_osd_radius2;
  logic [  4:0] host_cfg_osd_order;
  logic [  6:0] host_cfg_osd_max_unsat;
  logic         host_load_start;
  logic [ 31:0] host_load_addr;
  logic [ 19:0] host_load_words;
  logic         host_swap_pending;
  logic         host_job_running;

  // Stand-in loader, context store and engine, plus direct injections
  logic         mdl_ldr_busy = 1'b0;
  logic         mdl_ldr_done = 1'b0;
  logic         mdl_ldr_error = 1'b0;
  logic [  3:0] mdl_ldr_kind = '0;
  logic         inj_ldr_error = 1'b0;
  logic [  3:0] inj_ldr_kind = '0;
  logic         mdl_shadow_valid = 1'b0;
  logic         mdl_active_valid = 1'b0;
  logic         mdl_swap_done = 1'b0;
  logic         cfg_geom_match = 1'b1;
  logic         cfg_ctx_busy = 1'b0;
  logic         eng_win_complete = 1'b0;
  logic [ 31:0] eng_win_age = '0;
  logic         eng_in_stall = 1'b0;
  logic         eng_hold = 1'b0;
  logic         eng_out_stall = 1'b0;
  logic         eng_win_done = 1'b0;
  logic         eng_win_converged = 1'b0;
  logic         eng_win_failed = 1'b0;
  logic [  4:0] eng_win_legs = '0;
  logic [ 11:0] eng_win_iters = '0;
  logic [  2:0] eng_win_osd = '0;
  logic         eng_job_done = 1'b0;
  logic         eng_job_error = 1'b0;
  logic [  3:0] eng_job_code = '0;
  logic         inj_job_error = 1'b0;
  logic [  3:0] inj_job_code = '0;
  logic [  6:0] cfg_backlog = '0;
  bit           eng_busy;

  wire          ldr_error = mdl_ldr_error | inj_ldr_error;
  wire  [  3:0] ldr_error_kind = inj_ldr_error ? inj_ldr_kind : mdl_ldr_kind;
  wire          cmt_job_error = eng_job_error | inj_job_error;
  wire  [  3:0] cmt_job_err_code = inj_job_error ? inj_job_code : eng_job_code;

  // The engine's stall terms reach the host as the ingest's registered
  // flag and as the result-stream handshake, which runs through its three
  // other states in turn while the output does not stall
  logic         eng_in_stall_q;
  wire          eng_res_tvalid = eng_out_stall | (cycle[1:0] == 2'd2);
  wire          eng_res_tready = !eng_out_stall && cycle[1:0] != 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) eng_in_stall_q <= 1'b0;
    else eng_in_stall_q <= eng_in_stall;
  end

  // The context store forms the swap request
  wire          host_swap_req = host_swap_pending & ~(host_job_running & ~cfg_geom_match);

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  lbp_host u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_awaddr      (awaddr),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (wstrb),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_bresp       (bresp),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_araddr      (araddr),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .irq                (irq),
      .host_job_start     (host_job_start),
      .host_job_id        (host_job_id),
      .host_job_windows   (host_job_windows),
      .host_job_seed      (host_job_seed),
      .host_job_dump      (host_job_dump),
      .host_cfg_norm_a    (host_cfg_norm_a),
      .host_cfg_norm_b    (host_cfg_norm_b),
      .host_cfg_flooding  (host_cfg_flooding),
      .host_cfg_legs      (host_cfg_legs),
      .host_cfg_sol_target(host_cfg_sol_target),
      .host_cfg_gamma_min (host_cfg_gamma_min),
      .host_cfg_gamma_max (host_cfg_gamma_max),
      .host_cfg_caps      (host_cfg_caps),
      .host_cfg_osd_enable(host_cfg_osd_enable),
      .host_cfg_osd_radius2(host_cfg_osd_radius2),
      .host_cfg_osd_order (host_cfg_osd_order),
      .host_cfg_osd_max_unsat(host_cfg_osd_max_unsat),
      .host_load_start    (host_load_start),
      .host_load_addr     (host_load_addr),
      .host_load_words    (host_load_words),
      .host_swap_pending  (host_swap_pending),
      .host_job_running   (host_job_running),
      .ldr_busy           (mdl_ldr_busy),
      .ldr_done           (mdl_ldr_done),
      .ldr_error          (ldr_error),
      .ldr_error_kind     (ldr_error_kind),
      .ctx_shadow_valid   (mdl_shadow_valid),
      .ctx_active_valid   (mdl_active_valid),
      .ctx_swap_done      (mdl_swap_done),
      .ing_win_complete   (eng_win_complete),
      .ing_win_age        (eng_win_age),
      .ing_in_stall       (eng_in_stall_q),
      .ing_backlog        (cfg_backlog),
      .sch_hold_cycle     (eng_hold),
      .cmt_win_done       (eng_win_done),
      .cmt_win_converged  (eng_win_converged),
      .cmt_win_failed     (eng_win_failed),
      .cmt_win_legs       (eng_win_legs),
      .cmt_win_iters      (eng_win_iters),
      .cmt_win_osd        (eng_win_osd),
      .cmt_job_done       (eng_job_done),
      .cmt_job_error      (cmt_job_error),
      .cmt_job_err_code   (cmt_job_err_code),
      .m_res_tvalid       (eng_res_tvalid),
      .m_res_tready       (eng_res_tready)
  );

  bind lbp_host lbp_host_checker #(
      .LEGS_W(LBP_LEG_W),
      .CAPS_W(LBP_MAX_LEGS * LBP_CAP_W),
      .CAP_W (LBP_CAP_W)
  ) u_checker (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .irq                (irq),
      .host_job_start     (host_job_start),
      .host_job_id        (host_job_id),
      .host_job_windows   (host_job_windows),
      .host_job_seed      (host_job_seed),
      .host_job_dump      (host_job_dump),
      .host_cfg_legs      (host_cfg_legs),
      .host_cfg_sol_target(host_cfg_sol_target),
      .host_cfg_caps      (host_cfg_caps),
      .host_cfg_norm_a    (host_cfg_norm_a),
      .host_cfg_norm_b    (host_cfg_norm_b),
      .host_cfg_flooding  (host_cfg_flooding),
      .host_cfg_gamma_min (host_cfg_gamma_min),
      .host_cfg_gamma_max (host_cfg_gamma_max),
      .host_load_start    (host_load_start),
      .host_swap_pending  (host_swap_pending),
      .host_job_running   (host_job_running),
      .ldr_busy           (ldr_busy),
      .ldr_done           (ldr_done),
      .ldr_error          (ldr_error),
      .ctx_active_valid   (ctx_active_valid),
      .ctx_swap_done      (ctx_swap_done),
      .cmt_job_done       (cmt_job_done),
      .stat_latch         (job_end2_q),
      .queue_push         (queue_in_valid),
      .queue_push_desc    (queue_in_data),
      .irq_event          (irq_event),
      .err_event          (err_event),
      .queue_count        (queue_count),
      .host_cfg_osd_enable(host_cfg_osd_enable),
      .host_cfg_osd_radius2(host_cfg_osd_radius2),
      .host_cfg_osd_order (host_cfg_osd_order),
      .host_cfg_osd_max_unsat(host_cfg_osd_max_unsat),
      .dec_osd            (reg_dec_osd_q)
  );

  bind lbp_fifo lbp_fifo_checker #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo_checker (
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

  // --------------------------------------------------------------------------
  // AXI4-Lite master
  // --------------------------------------------------------------------------
  int aw_delay_max = 3;
  int w_delay_max = 3;
  int resp_delay_max = 3;

  // The write and read sequences each run in one process, and the tasks
  // below only hand requests to them
  logic [11:0] write_addr;
  logic [31:0] write_data;
  logic [ 3:0] write_strb;
  bit          write_go;
  logic [11:0] read_addr;
  logic [31:0] read_data;
  bit          read_go;

  initial begin
    forever begin
      wait (write_go);
      fork
        begin
          repeat ($urandom_range(aw_delay_max)) @(posedge clk);
          awvalid <= 1'b1;
          awaddr  <= write_addr;
          do @(posedge clk); while (!awready);
          awvalid <= 1'b0;
          awaddr  <= 12'($urandom);
        end
        begin
          repeat ($urandom_range(w_delay_max)) @(posedge clk);
          wvalid <= 1'b1;
          wdata  <= write_data;
          wstrb  <= write_strb;
          do @(posedge clk); while (!wready);
          wvalid <= 1'b0;
          wdata  <= $urandom;
        end
      join
      repeat ($urandom_range(resp_delay_max)) @(posedge clk);
      bready <= 1'b1;
      do @(posedge clk); while (!bvalid);
      if (bresp !== 2'b00) fail("BRESP OKAY", $sformatf("%b", bresp));
      bready   <= 1'b0;
      write_go = 1'b0;
    end
  end

  initial begin
    forever begin
      wait (read_go);
      repeat ($urandom_range(aw_delay_max)) @(posedge clk);
      arvalid <= 1'b1;
      araddr  <= read_addr;
      do @(posedge clk); while (!arready);
      arvalid <= 1'b0;
      araddr  <= 12'($urandom);
      repeat ($urandom_range(resp_delay_max)) @(posedge clk);
      rready <= 1'b1;
      do @(posedge clk); while (!rvalid);
      read_data = rdata;
      if (rresp !== 2'b00) fail("RRESP OKAY", $sformatf("%b", rresp));
      rready  <= 1'b0;
      read_go = 1'b0;
    end
  end

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    write_addr = addr;
    write_data = data;
    write_strb = strb;
    write_go   = 1'b1;
    wait (!write_go);
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    read_addr = addr;
    read_go   = 1'b1;
    wait (!read_go);
    data = read_data;
  endtask

  // Register checks run in one process as well
  logic [11:0] expect_addr;
  logic [31:0] expect_value;
  logic [31:0] expect_mask;
  bit          expect_go;

  initial begin
    forever begin
      logic [31:0] data;
      wait (expect_go);
      axil_read(expect_addr, data);
      if ((data & expect_mask) !== (expect_value & expect_mask)) begin
        fail($sformatf("register 0x%03h = 0x%08h (mask 0x%08h)", expect_addr, expect_value,
                       expect_mask), $sformatf("0x%08h", data));
      end
      expect_go = 1'b0;
    end
  end

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    expect_addr  = addr;
    expect_value = expected;
    expect_mask  = mask;
    expect_go    = 1'b1;
    wait (!expect_go);
  endtask

  // Write with AW and W presented together to an idle slave, so both are
  // taken at the next edge and the write takes effect one cycle later
  task automatic axil_write_now(input logic [11:0] addr, input logic [31:0] data,
                                output int handshake_cycle);
    if (!awready || !wready || bvalid) fail("idle write channel", "busy write channel");
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    @(posedge clk);
    if (!awready || !wready) fail("AW and W taken together", "not taken");
    handshake_cycle = cycle;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Stand-in loader and context store
  // --------------------------------------------------------------------------
  int          load_latency = 20;
  logic [ 3:0] load_result = '0;
  int          load_timer;
  int          loads_started;
  logic [31:0] seen_load_addr;
  logic [19:0] seen_load_words;
  logic        preset_active = 1'b0;
  logic        preset_shadow = 1'b0;
  int          swaps_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_ldr_busy     <= 1'b0;
      mdl_ldr_done     <= 1'b0;
      mdl_ldr_error    <= 1'b0;
      mdl_ldr_kind     <= '0;
      mdl_shadow_valid <= 1'b0;
      mdl_active_valid <= 1'b0;
      mdl_swap_done    <= 1'b0;
      load_timer       <= 0;
    end else begin
      mdl_ldr_done  <= 1'b0;
      mdl_ldr_error <= 1'b0;
      mdl_swap_done <= 1'b0;
      if (preset_active) mdl_active_valid <= 1'b1;
      if (preset_shadow) mdl_shadow_valid <= 1'b1;

      // Loader: busy from the cycle after the start, shadow invalid a cycle later
      if (host_load_start) begin
        if (mdl_ldr_busy) fail("no load start while loading", "host_load_start");
        mdl_ldr_busy    <= 1'b1;
        load_timer      <= load_latency;
        loads_started   <= loads_started + 1;
        seen_load_addr  <= host_load_addr;
        seen_load_words <= host_load_words;
      end else if (mdl_ldr_busy) begin
        if (load_timer == 1) mdl_shadow_valid <= 1'b0;
        if (load_timer == 0) begin
          mdl_ldr_busy <= 1'b0;
          if (load_result == 4'd0) begin
            mdl_ldr_done     <= 1'b1;
            mdl_shadow_valid <= 1'b1;
          end else begin
            mdl_ldr_error <= 1'b1;
            mdl_ldr_kind  <= load_result;
          end
        end else begin
          load_timer <= load_timer - 1;
        end
      end

      // Context store: swap in a cycle with a request, no reader and a valid shadow
      if (host_swap_req && !cfg_ctx_busy && !eng_busy && mdl_shadow_valid) begin
        mdl_active_valid <= 1'b1;
        mdl_shadow_valid <= 1'b0;
        mdl_swap_done    <= 1'b1;
        swaps_done       <= swaps_done + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stand-in engine
  // --------------------------------------------------------------------------
  typedef struct {
    logic [15:0] id;
    logic [15:0] windows;
    logic [31:0] seed;
    logic        dump;
  } job_desc_t;

  typedef struct {
    logic [15:0] id;
    int unsigned windows;
    int unsigned iters;
    int unsigned legs;
    int unsigned sat;
    int unsigned fail;
    int unsigned latency;
    int unsigned holds;
    int unsigned in_stall;
    int unsigned out_stall;
    int unsigned osd_run;
    int unsigned osd_sat;
    bit          error;
  } job_stats_t;

  bit          eng_hold_end;
  int          eng_error_window = -1;
  logic [ 3:0] eng_error_code = 4'd1;
  int          eng_ahead_max = 3;
  int          eng_rate = 30;
  int unsigned eng_windows;
  int unsigned eng_completed;
  int unsigned eng_reported;
  int          eng_complete_cycle[$];
  int          eng_complete_at[$];
  job_stats_t  eng_stats;
  job_stats_t  ended_jobs[$];
  job_desc_t   started_jobs[$];
  int          start_cycles[$];
  int          jobs_ended;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_busy          <= 1'b0;
      eng_win_complete  <= 1'b0;
      eng_win_done      <= 1'b0;
      eng_job_done      <= 1'b0;
      eng_job_error     <= 1'b0;
      eng_job_code      <= '0;
      eng_hold          <= 1'b0;
      eng_in_stall      <= 1'b0;
      eng_out_stall     <= 1'b0;
      eng_complete_cycle.delete();
      eng_complete_at.delete();
    end else begin
      eng_win_complete <= 1'b0;
      eng_win_done     <= 1'b0;
      eng_job_done     <= 1'b0;
      eng_hold         <= 1'b0;
      eng_in_stall     <= 1'b0;
      eng_out_stall    <= 1'b0;

      if (host_job_start) begin
        job_desc_t desc;
        desc.id      = host_job_id;
        desc.windows = host_job_windows;
        desc.seed    = host_job_seed;
        desc.dump    = host_job_dump;
        started_jobs.push_back(desc);
        start_cycles.push_back(cycle);
        eng_busy      <= 1'b1;
        eng_windows   = host_job_windows;
        eng_completed = 0;
        eng_reported  = 0;
        eng_complete_cycle.delete();
        eng_complete_at.delete();
        // The stall inputs driven in the cycle of host_job_start count. Input
        // stalls are filled in when the job ends, because they run on
        // across jobs.
        eng_stats = '{id: host_job_id, default: 0};
        eng_stats.holds = eng_hold;
        eng_stats.out_stall = eng_out_stall;
      end else if (!eng_busy) begin
        // Hold and output stall inputs outside a job are not counted
        eng_hold      <= $urandom_range(99) < 30;
        eng_in_stall  <= $urandom_range(99) < 30;
        eng_out_stall <= $urandom_range(99) < 30;
      end else begin
        bit finish;
        bit is_error;
        finish = 1'b0;

        // Stall and hold cycles are counted as driven
        if ($urandom_range(99) < 20) begin
          eng_hold <= 1'b1;
          eng_stats.holds++;
        end
        if ($urandom_range(99) < 15) begin
          eng_in_stall <= 1'b1;
        end
        if ($urandom_range(99) < 10) begin
          eng_out_stall <= 1'b1;
          eng_stats.out_stall++;
        end

        // Windows complete up to eng_ahead_max ahead of their records
        if (eng_completed < eng_windows && eng_completed - eng_reported < eng_ahead_max &&
            int'(eng_completed) != eng_error_window && $urandom_range(99) < eng_rate) begin
          // The window's last beat was accepted age cycles before the
          // complete pulse, often long before while it waited in the ring
          int unsigned age;
          age = ($urandom_range(3) == 0) ? $urandom_range(100_000, 2) : $urandom_range(40, 2);
          eng_win_complete <= 1'b1;
          eng_win_age      <= age;
          eng_complete_cycle.push_back(cycle + 1 - int'(age));
          eng_complete_at.push_back(cycle + 1);
          eng_completed++;
        end else if (eng_reported < eng_completed && cycle - 1 >= eng_complete_at[0] &&
                     $urandom_range(99) < eng_rate) begin
          // A record ends at least two cycles after its window completes, as
          // in the engine, where a whole decode lies between them
          int unsigned legs;
          int unsigned iters;
          bit converged;
          int latency;
          logic [2:0] osd;
          legs      = $urandom_range(1, 16);
          iters     = $urandom_range(4095);
          converged = $urandom_range(1);
          // Post-processor outcome 0 to 4, with 0 most often as in a decode
          osd       = ($urandom_range(1) == 0) ? 3'd0 : 3'($urandom_range(4));
          // From the acceptance to the last record beat, one cycle before
          // cmt_win_done
          latency   = cycle - eng_complete_cycle.pop_front();
          void'(eng_complete_at.pop_front());
          eng_win_done      <= 1'b1;
          eng_win_legs      <= 5'(legs);
          eng_win_iters     <= 12'(iters);
          eng_win_converged <= converged;
          eng_win_failed    <= !converged;
          eng_win_osd       <= osd;
          eng_stats.osd_run += osd inside {3'd2, 3'd3, 3'd4};
          eng_stats.osd_sat += osd == 3'd3;
          eng_stats.windows++;
          eng_stats.iters += iters;
          eng_stats.legs += legs;
          eng_stats.sat += converged;
          eng_stats.fail += !converged;
          if (latency > int'(eng_stats.latency)) eng_stats.latency = latency;
          eng_reported++;
          if (eng_reported == eng_windows && !eng_hold_end) finish = 1'b1;
        end else if (int'(eng_reported) == eng_error_window && eng_reported == eng_completed &&
                     $urandom_range(99) < eng_rate) begin
          // The window whose rounds were arriving gets the error record
          eng_win_done      <= 1'b1;
          eng_win_legs      <= 5'd0;
          eng_win_iters     <= 12'd0;
          eng_win_converged <= 1'b0;
          eng_win_failed    <= 1'b0;
          eng_win_osd       <= 3'd0;
          eng_stats.windows++;
          finish = 1'b1;
        end else if (eng_reported == eng_windows && !eng_hold_end) begin
          finish = 1'b1;
        end

        // As in the commit unit, the error flag and code change only with
        // cmt_job_done and hold until the next job end
        if (finish) begin
          is_error = int'(eng_reported) == eng_error_window ||
              (eng_error_window >= 0 && eng_reported == eng_windows);
          eng_job_done  <= 1'b1;
          eng_busy      <= 1'b0;
          eng_job_error <= is_error;
          eng_job_code  <= is_error ? eng_error_code : 4'd0;
          eng_stats.error = is_error;
          ended_jobs.push_back(eng_stats);
          jobs_ended++;
        end
      end
    end
  end

  // Input stalls count in every cycle since reset. A job's count closes two
  // cycles before cmt_job_done, the cycle in which the port accepted its
  // last record beat in the engine.
  longint unsigned in_stall_seen;
  longint unsigned in_stall_history[$];
  longint unsigned in_stall_closed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stall_seen   = 0;
      in_stall_closed = 0;
      in_stall_history.delete();
    end else begin
      in_stall_seen += eng_in_stall;
      in_stall_history.push_back(in_stall_seen);
      if (in_stall_history.size() > 3) void'(in_stall_history.pop_front());
      if (eng_job_done) begin
        longint unsigned closing;
        closing = (in_stall_history.size() == 3) ? in_stall_history[0] : 0;
        if (ended_jobs.size() == 0) fail("an ended job for cmt_job_done", "none");
        else ended_jobs[$].in_stall = int'(closing - in_stall_closed);
        in_stall_closed = closing;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_jobs_ended(input int count);
    while (jobs_ended < count) @(posedge clk);
    // The host takes two cycles to latch the statistics after the last record
    wait_cycles(6);
  endtask

  task automatic do_reset(input int cycles_low = 3);
    @(posedge clk);
    rst_n <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    bready <= 1'b0;
    rready <= 1'b0;
    preset_active <= 1'b0;
    preset_shadow <= 1'b0;
    inj_ldr_error <= 1'b0;
    inj_job_error <= 1'b0;
    wait_cycles(cycles_low);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic set_active_context();
    preset_active <= 1'b1;
    @(posedge clk);
    preset_active <= 1'b0;
    @(posedge clk);
  endtask

  task automatic set_shadow_context();
    preset_shadow <= 1'b1;
    @(posedge clk);
    preset_shadow <= 1'b0;
    @(posedge clk);
  endtask

  task automatic drain_all();
    logic [31:0] status;
    eng_hold_end <= 1'b0;
    do begin
      wait_cycles(4);
      axil_read(REG_STATUS, status);
    end while (status[0] || status[7:5] != 3'd0);
  endtask

  task automatic clear_errors();
    axil_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    axil_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(REG_ERR_STATUS, 32'd0);
    expect_reg(REG_ERR_FIRST, 32'd0);
  endtask

  task automatic stage_job(input logic [15:0] id, input logic [15:0] windows,
                           input logic [31:0] seed, input logic dump);
    axil_write(REG_JOB_ID, {16'd0, id});
    axil_write(REG_JOB_WINDOWS, {16'd0, windows});
    axil_write(REG_JOB_SEED, seed);
    axil_write(REG_JOB_FLAGS, {31'd0, dump});
  endtask

  function automatic reg_info_t info(input logic [11:0] addr, input logic [31:0] reset,
                                     input logic [31:0] writable, input bit rw);
    reg_info_t item;
    item.addr     = addr;
    item.reset    = reset;
    item.writable = writable;
    item.rw       = rw;
    return item;
  endfunction

  reg_info_t rw_regs[$];
  reg_info_t ro_regs[$];

  initial begin
    rw_regs.push_back(info(REG_IRQ_ENABLE, 32'h0, 32'h0000_001F, 1));
    rw_regs.push_back(info(REG_LOAD_ADDR, 32'h0, 32'hFFFF_FFF8, 1));
    rw_regs.push_back(info(REG_LOAD_WORDS, 32'h0, 32'h000F_FFFF, 1));
    rw_regs.push_back(info(REG_DEC_NORM, 32'h0000_000C, 32'h0000_0F1F, 1));
    rw_regs.push_back(info(REG_DEC_MODE, 32'h0001_0001, 32'h001F_0F01, 1));
    rw_regs.push_back(info(REG_DEC_GAMMA, 32'h0, 32'h0000_FFFF, 1));
    rw_regs.push_back(info(REG_DEC_OSD, 32'h4010_0100, 32'h7F1F_0101, 1));
    for (int index = 0; index < 4; index++) begin
      rw_regs.push_back(info(REG_DEC_CAP0 + 12'(4 * index), 32'h1010_1010, 32'hFFFF_FFFF, 1));
    end
    rw_regs.push_back(info(REG_JOB_ID, 32'h0, 32'h0000_FFFF, 1));
    rw_regs.push_back(info(REG_JOB_WINDOWS, 32'h0, 32'h0000_FFFF, 1));
    rw_regs.push_back(info(REG_JOB_SEED, 32'h0, 32'hFFFF_FFFF, 1));
    rw_regs.push_back(info(REG_JOB_FLAGS, 32'h0, 32'h0000_0001, 1));

    ro_regs.push_back(info(REG_ID, 32'h4C42_5044, 32'h0, 0));
    ro_regs.push_back(info(REG_BUILD, BUILD_VALUE, 32'h0, 0));
    ro_regs.push_back(info(REG_CTRL, 32'h0, 32'h0, 0));
    ro_regs.push_back(info(REG_STATUS, 32'h0, 32'h0, 0));
    ro_regs.push_back(info(REG_IRQ_STATUS, 32'h0, 32'h0, 0));
    ro_regs.push_back(info(REG_ERR_STATUS, 32'h0, 32'h0, 0));
    ro_regs.push_back(info(REG_ERR_FIRST, 32'h0, 32'h0, 0));
    for (logic [11:0] addr = REG_STAT_JOB; addr <= REG_STAT_OSD_SAT; addr += 4) begin
      ro_regs.push_back(info(addr, 32'h0, 32'h0, 0));
    end
    ro_regs.push_back(info(REG_BACKLOG, 32'h0, 32'h0, 0));
  end

  function automatic logic [31:0] strobe_bits(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    foreach (rw_regs[index]) if (rw_regs[index].addr == word) return 1'b1;
    foreach (ro_regs[index]) if (ro_regs[index].addr == word) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Register reset values and unmapped addresses
  task automatic test_reset_values();
    stimulus = "reset values";
    foreach (rw_regs[index]) expect_reg(rw_regs[index].addr, rw_regs[index].reset);
    foreach (ro_regs[index]) expect_reg(ro_regs[index].addr, ro_regs[index].reset);
    for (int probe = 0; probe < 64; probe++) begin
      logic [11:0] addr;
      addr = 12'($urandom) & 12'hFFC;
      if (!is_mapped(addr)) expect_reg(addr, 32'd0);
    end
    if (irq !== 1'b0) fail("irq low after reset", "irq high");
  endtask

  // Access types and byte strobes
  task automatic test_access_types();
    stimulus = "access types";
    foreach (rw_regs[index]) begin
      reg_info_t item;
      logic [31:0] value;
      logic [31:0] strb_data;
      logic [ 3:0] strb;
      item = rw_regs[index];
      axil_write(item.addr, 32'hFFFF_FFFF);
      expect_reg(item.addr, item.writable);
      axil_write(item.addr, 32'h0);
      expect_reg(item.addr, 32'h0);
      value = $urandom;
      axil_write(item.addr, value);
      expect_reg(item.addr, value & item.writable);
      strb      = 4'($urandom);
      strb_data = $urandom;
      axil_write(item.addr, strb_data, strb);
      expect_reg(item.addr, ((value & ~strobe_bits(strb)) | (strb_data & strobe_bits(strb))) &
                 item.writable);
      axil_write(item.addr, item.reset);
    end

    // Read-only registers ignore writes; CTRL reads as zero
    foreach (ro_regs[index]) begin
      if (ro_regs[index].addr inside {REG_CTRL, REG_IRQ_STATUS, REG_ERR_STATUS}) continue;
      axil_write(ro_regs[index].addr, $urandom);
      expect_reg(ro_regs[index].addr, ro_regs[index].reset);
    end

    // Unmapped writes are dropped and touch nothing
    for (int probe = 0; probe < 32; probe++) begin
      logic [11:0] addr;
      addr = 12'($urandom) & 12'hFFC;
      if (is_mapped(addr)) continue;
      axil_write(addr, $urandom);
      expect_reg(addr, 32'd0);
    end
    foreach (rw_regs[index]) expect_reg(rw_regs[index].addr, rw_regs[index].reset);
    expect_reg(REG_ERR_STATUS, 32'd0);
    expect_reg(REG_STATUS, 32'd0);
    if (loads_started != 0 || started_jobs.size() != 0) fail("no side effect", "load or job");

    // Live backlog
    cfg_backlog <= 7'd93;
    @(posedge clk);
    expect_reg(REG_BACKLOG, 32'd93);
    cfg_backlog <= 7'd0;
  endtask

  // Interrupt status, enable, level and W1C
  task automatic test_irq();
    stimulus = "irq";
    set_shadow_context();
    load_result <= 4'd0;
    load_latency <= 5;
    axil_write(REG_IRQ_ENABLE, 32'h0);
    axil_write(REG_CTRL, CTRL_LOAD);
    while (!mdl_ldr_done) @(posedge clk);
    @(posedge clk);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_DONE);
    if (irq !== 1'b0) fail("irq low while disabled", "irq high");
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_LOAD_DONE);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq high once enabled", "irq low");
    axil_write(REG_IRQ_STATUS, 32'h0);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_DONE);
    axil_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h0);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_DONE);
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_DONE);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq low after W1C", "irq high");

    // Load error cause and level
    load_result <= 4'd3;
    axil_write(REG_IRQ_ENABLE, 32'h1F);
    axil_write(REG_CTRL, CTRL_LOAD);
    while (!mdl_ldr_error) @(posedge clk);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq on LOAD_ERROR", "irq low");
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_ERROR);
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_LOAD_DONE);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq low when the cause is masked", "irq high");
    axil_write(REG_IRQ_STATUS, 32'h1F);

    // A W1C write meeting an event of the same bit: the event is driven in
    // the cycle before, the cycle of, and the cycle after the write.
    for (int offset = -1; offset <= 1; offset++) begin
      int fire_cycle;
      stimulus = $sformatf("W1C IRQ_STATUS meets LOAD_ERROR at offset %0d", offset);
      inj_ldr_kind <= 4'd3;
      inj_ldr_error <= 1'b1;
      @(posedge clk);
      inj_ldr_error <= 1'b0;
      @(posedge clk);
      expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_ERROR);
      // The handshake happens at the first edge after this one, and the
      // write takes effect at the edge after the handshake
      fire_cycle = cycle + 1;
      fork
        begin
          int handshake_cycle;
          axil_write_now(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_ERROR, handshake_cycle);
          if (handshake_cycle != fire_cycle) fail("handshake at the next edge", "later");
        end
        begin
          while (cycle < fire_cycle + offset) @(posedge clk);
          inj_ldr_error <= 1'b1;
          @(posedge clk);
          inj_ldr_error <= 1'b0;
        end
      join
      wait_cycles(2);
      expect_reg(REG_IRQ_STATUS, offset >= 0 ? (32'h1 << IRQ_LOAD_ERROR) : 32'h0);
      axil_write(REG_IRQ_STATUS, 32'h1F);
      axil_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    end
    axil_write(REG_IRQ_ENABLE, 32'h0);
    expect_reg(REG_IRQ_STATUS, 32'h0);
  endtask

  // Sticky errors and ERR_FIRST
  task automatic pulse_ldr_error(input logic [3:0] kind);
    inj_ldr_kind <= kind;
    inj_ldr_error <= 1'b1;
    @(posedge clk);
    inj_ldr_error <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_errors();
    stimulus = "sticky errors";
    clear_errors();
    pulse_ldr_error(4'd2);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_PRIOR);
    expect_reg(REG_ERR_FIRST, ERR_PRIOR + 1);
    pulse_ldr_error(4'd1);
    pulse_ldr_error(4'd4);
    expect_reg(REG_ERR_STATUS, (32'h1 << ERR_PRIOR) | (32'h1 << ERR_HEADER) | (32'h1 << ERR_RRESP));
    expect_reg(REG_ERR_FIRST, ERR_PRIOR + 1);

    // A partial clear keeps the first error code
    axil_write(REG_ERR_STATUS, 32'h1 << ERR_PRIOR);
    expect_reg(REG_ERR_STATUS, (32'h1 << ERR_HEADER) | (32'h1 << ERR_RRESP));
    expect_reg(REG_ERR_FIRST, ERR_PRIOR + 1);

    // Strobes select the bytes that clear
    axil_write(REG_ERR_STATUS, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_HEADER);
    axil_write(REG_ERR_STATUS, 32'h1 << ERR_HEADER);
    expect_reg(REG_ERR_STATUS, 32'h0);
    expect_reg(REG_ERR_FIRST, 32'h0);

    // Two errors in one cycle record the lower bit index: a rejected SWAP
    // (no valid shadow) meets a CRC load error
    stimulus = "two errors in one cycle";
    begin
      int start_cycle;
      start_cycle = cycle;
      fork
        begin
          int handshake_cycle;
          axil_write_now(REG_CTRL, CTRL_SWAP, handshake_cycle);
          if (handshake_cycle != start_cycle + 1) fail("handshake at the next edge", "later");
        end
        begin
          inj_ldr_kind <= 4'd3;
          @(posedge clk);
          inj_ldr_error <= 1'b1;
          @(posedge clk);
          inj_ldr_error <= 1'b0;
        end
      join
    end
    wait_cycles(2);
    expect_reg(REG_ERR_STATUS, (32'h1 << ERR_CRC) | (32'h1 << ERR_SWAP_REJ));
    expect_reg(REG_ERR_FIRST, ERR_CRC + 1);
    clear_errors();

    // A clearing write that meets a new error
    for (int offset = -1; offset <= 1; offset++) begin
      int fire_cycle;
      stimulus = $sformatf("W1C ERR_STATUS meets HEADER at offset %0d", offset);
      pulse_ldr_error(4'd4);
      expect_reg(REG_ERR_STATUS, 32'h1 << ERR_RRESP);
      fire_cycle = cycle + 1;
      fork
        begin
          int handshake_cycle;
          axil_write_now(REG_ERR_STATUS, 32'h1 << ERR_RRESP, handshake_cycle);
          if (handshake_cycle != fire_cycle) fail("handshake at the next edge", "later");
        end
        begin
          while (cycle < fire_cycle + offset) @(posedge clk);
          inj_ldr_kind <= 4'd1;
          inj_ldr_error <= 1'b1;
          @(posedge clk);
          inj_ldr_error <= 1'b0;
        end
      join
      wait_cycles(2);
      // Before the write: both set, RRESP cleared, first stays RRESP.
      // With the write: the write leaves nothing old, so HEADER is first.
      expect_reg(REG_ERR_STATUS, 32'h1 << ERR_HEADER);
      expect_reg(REG_ERR_FIRST, offset < 0 ? ERR_RRESP + 1 : ERR_HEADER + 1);
      clear_errors();
    end

    // The same bit cleared and raised in one cycle stays set
    for (int offset = -1; offset <= 1; offset++) begin
      int fire_cycle;
      stimulus = $sformatf("W1C ERR_STATUS meets the same bit at offset %0d", offset);
      pulse_ldr_error(4'd2);
      fire_cycle = cycle + 1;
      fork
        begin
          int handshake_cycle;
          axil_write_now(REG_ERR_STATUS, 32'h1 << ERR_PRIOR, handshake_cycle);
          if (handshake_cycle != fire_cycle) fail("handshake at the next edge", "later");
        end
        begin
          while (cycle < fire_cycle + offset) @(posedge clk);
          inj_ldr_kind <= 4'd2;
          inj_ldr_error <= 1'b1;
          @(posedge clk);
          inj_ldr_error <= 1'b0;
        end
      join
      wait_cycles(2);
      expect_reg(REG_ERR_STATUS, offset >= 0 ? (32'h1 << ERR_PRIOR) : 32'h0);
      expect_reg(REG_ERR_FIRST, offset >= 0 ? ERR_PRIOR + 1 : 0);
      clear_errors();
    end
  endtask

  // Job queue, bad descriptors and the same-cycle push and start
  task automatic test_queue();
    stimulus = "push without an active context";
    do_reset();
    stage_job(16'h0101, 16'd2, 32'h1234_5678, 1'b0);
    axil_write(REG_CTRL, CTRL_PUSH);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_BAD_DESC);
    expect_reg(REG_ERR_FIRST, ERR_BAD_DESC + 1);
    expect_reg(REG_STATUS, 32'h0);
    clear_errors();

    // SWAP and PUSH in one write: the swap is taken first but has not made
    // the shadow active yet, so the push still finds no active context
    // The swap can land before BVALID, so it is awaited by its count.
    stimulus = "SWAP and PUSH in one write without an active context";
    set_shadow_context();
    stage_job(16'h0103, 16'd1, 32'h1, 1'b0);
    begin
      int swaps_before;
      swaps_before = swaps_done;
      axil_write(REG_CTRL, CTRL_SWAP | CTRL_PUSH);
      while (swaps_done == swaps_before) @(posedge clk);
    end
    wait_cycles(2);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_BAD_DESC);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_SWAP_DONE);
    expect_reg(REG_STATUS, 32'h8);
    wait_cycles(10);
    if (started_jobs.size() != 0) fail("no job", "a job started");
    clear_errors();

    stimulus = "push with zero windows";
    set_active_context();
    stage_job(16'h0102, 16'd0, 32'h1, 1'b0);
    axil_write(REG_CTRL, CTRL_PUSH);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_BAD_DESC);
    if (started_jobs.size() != 0) fail("no job", "a job started");
    clear_errors();

    stimulus = "queue full";
    started_jobs.delete();
    eng_hold_end <= 1'b1;
    stage_job(16'h0200, 16'd1, 32'h0, 1'b0);
    axil_write(REG_CTRL, CTRL_PUSH);
    while (started_jobs.size() < 1) @(posedge clk);
    for (int index = 1; index <= 4; index++) begin
      stage_job(16'h0200 + 16'(index), 16'(index), 32'(index), 1'(index));
      axil_write(REG_CTRL, CTRL_PUSH);
      expect_reg(REG_STATUS, 32'(index) << 5, 32'hE0);
    end
    expect_reg(REG_ERR_STATUS, 32'h0);
    stage_job(16'h02FF, 16'd1, 32'h0, 1'b0);
    axil_write(REG_CTRL, CTRL_PUSH);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_QUEUE_FULL);
    expect_reg(REG_STATUS, (32'd4 << 5) | 32'h9);
    clear_errors();

    // Drain: every queued job starts in order
    drain_all();
    if (started_jobs.size() != 5) fail("5 jobs started", $sformatf("%0d", started_jobs.size()));
    for (int index = 1; index <= 4; index++) begin
      if (started_jobs[index].id != 16'h0200 + 16'(index) ||
          started_jobs[index].windows != 16'(index) || started_jobs[index].seed != 32'(index) ||
          started_jobs[index].dump != 1'(index)) begin
        fail($sformatf("job %0d descriptor in push order", index),
             $sformatf("id %h windows %0d", started_jobs[index].id, started_jobs[index].windows));
      end
    end
    expect_reg(REG_STATUS, 32'h8);

    // A push in the cycle of a start: the start pops first. The push is
    // swept across the job end, and the outcome must follow the order of
    // the push (one cycle after its handshake) and the pop (one cycle
    // before host_job_start).
    begin
      bit seen_same_cycle;
      seen_same_cycle = 1'b0;
      for (int offset = 0; offset < 8; offset++) begin
        int done_cycle;
        int handshake_cycle;
        int next_start;
        bit accepted;
        stimulus = $sformatf("push at offset %0d from the job end with a full queue", offset);
        start_cycles.delete();
        clear_errors();
        eng_hold_end <= 1'b1;
        stage_job(16'h0300, 16'd1, 32'h0, 1'b0);
        for (int index = 0; index < 5; index++) axil_write(REG_CTRL, CTRL_PUSH);
        expect_reg(REG_STATUS, (32'd4 << 5) | 32'h9);
        stage_job(16'h03AA, 16'd1, 32'h0, 1'b0);
        eng_hold_end <= 1'b0;
        while (!eng_job_done) @(posedge clk);
        done_cycle = cycle;
        eng_hold_end <= 1'b1;
        while (cycle < done_cycle + offset) @(posedge clk);
        axil_write_now(REG_CTRL, CTRL_PUSH, handshake_cycle);
        while (start_cycles.size() < 2) @(posedge clk);
        next_start = start_cycles[1];
        accepted = handshake_cycle + 1 >= next_start - 1;
        if (handshake_cycle + 1 == next_start - 1) seen_same_cycle = 1'b1;
        expect_reg(REG_ERR_STATUS, accepted ? 32'h0 : (32'h1 << ERR_QUEUE_FULL));
        expect_reg(REG_STATUS, (accepted ? 32'd4 : 32'd3) << 5, 32'hE0);
        drain_all();
      end
      if (!seen_same_cycle) fail("one push in the cycle of the pop", "none");
    end
  endtask

  // Settings latched at job start, clamps and hold during the job
  task automatic check_settings(input logic [31:0] norm, input logic [31:0] mode,
                                input logic [31:0] gamma, input logic [31:0] caps[4]);
    int unsigned target;
    logic [127:0] expected_caps;
    target = mode[20:16];
    if (target == 0) target = 1;
    if (target > 16) target = 16;
    if (host_cfg_norm_a !== norm[4:0] || host_cfg_norm_b !== norm[11:8]) begin
      fail($sformatf("norm %0d %0d", norm[4:0], norm[11:8]),
           $sformatf("%0d %0d", host_cfg_norm_a, host_cfg_norm_b));
    end
    if (host_cfg_flooding !== mode[0]) fail($sformatf("flooding %0d", mode[0]), $sformatf("%0d", host_cfg_flooding));
    if (int'(host_cfg_legs) != int'(mode[11:8]) + 1) begin
      fail($sformatf("legs %0d", int'(mode[11:8]) + 1), $sformatf("%0d", host_cfg_legs));
    end
    if (int'(host_cfg_sol_target) != target) begin
      fail($sformatf("solution target %0d", target), $sformatf("%0d", host_cfg_sol_target));
    end
    if (host_cfg_gamma_min !== gamma[7:0] || host_cfg_gamma_max !== gamma[15:8]) begin
      fail($sformatf("gamma %h", gamma[15:0]),
           $sformatf("%h%h", host_cfg_gamma_max, host_cfg_gamma_min));
    end
    expected_caps = '0;
    for (int leg = 0; leg < 16; leg++) begin
      logic [7:0] cap;
      cap = caps[leg/4][8*(leg%4)+:8];
      expected_caps[8*leg+:8] = cap == 8'd0 ? 8'd1 : cap;
    end
    if (host_cfg_caps !== expected_caps) fail($sformatf("caps %h", expected_caps),
                                              $sformatf("%h", host_cfg_caps));
  endtask

  // DEC_OSD as copied at the job start: CS_ORDER above 16 counts as 16, a
  // MAX_UNSAT of 0 as 1 and one above 64 as 64
  task automatic check_osd_settings(input logic [31:0] osd);
    int unsigned order;
    int unsigned max_unsat;
    order     = osd[20:16] > 16 ? 16 : osd[20:16];
    max_unsat = osd[30:24] == 0 ? 1 : osd[30:24] > 64 ? 64 : osd[30:24];
    if (host_cfg_osd_enable !== osd[0] || host_cfg_osd_radius2 !== osd[8] ||
        int'(host_cfg_osd_order) != order || int'(host_cfg_osd_max_unsat) != max_unsat) begin
      fail($sformatf("OSD settings %0d %0d %0d %0d", osd[0], osd[8], order, max_unsat),
           $sformatf("%0d %0d %0d %0d", host_cfg_osd_enable, host_cfg_osd_radius2,
                     host_cfg_osd_order, host_cfg_osd_max_unsat));
    end
  endtask

  task automatic test_settings();
    logic [31:0] norm;
    logic [31:0] mode;
    logic [31:0] gamma;
    logic [31:0] osd;
    logic [31:0] caps[4];
    int orders[6] = '{0, 16, 17, 31, 5, 1};
    int unsats[6] = '{0, 1, 64, 65, 127, 33};
    int targets[6] = '{0, 1, 7, 16, 17, 31};
    int starts_before;
    do_reset();
    set_active_context();
    foreach (targets[pick]) begin
      stimulus = $sformatf("settings with SOL_TARGET %0d", targets[pick]);
      norm  = $urandom & 32'h0F1F;
      mode  = ($urandom & 32'h0F01) | (32'(targets[pick]) << 16);
      gamma = $urandom & 32'hFFFF;
      osd   = ($urandom & 32'h0000_0101) | (32'(orders[pick]) << 16) | (32'(unsats[pick]) << 24);
      for (int index = 0; index < 4; index++) begin
        caps[index] = $urandom;
        if ($urandom_range(1)) caps[index][8*$urandom_range(3)+:8] = 8'd0;
      end
      axil_write(REG_DEC_NORM, norm);
      axil_write(REG_DEC_MODE, mode);
      axil_write(REG_DEC_GAMMA, gamma);
      axil_write(REG_DEC_OSD, osd);
      expect_reg(REG_DEC_OSD, osd);
      for (int index = 0; index < 4; index++) axil_write(REG_DEC_CAP0 + 12'(4 * index), caps[index]);
      eng_hold_end <= 1'b1;
      stage_job(16'(pick), 16'd1, $urandom, 1'b1);
      starts_before = started_jobs.size();
      axil_write(REG_CTRL, CTRL_PUSH);
      while (started_jobs.size() == starts_before) @(posedge clk);
      check_settings(norm, mode, gamma, caps);
      check_osd_settings(osd);
      if (host_job_dump !== 1'b1 || host_job_id !== 16'(pick)) fail("descriptor", "other");

      // Writes during the job reach the registers but not the running job
      axil_write(REG_DEC_NORM, ~norm);
      axil_write(REG_DEC_MODE, ~mode);
      axil_write(REG_DEC_CAP0, 32'h0);
      axil_write(REG_DEC_OSD, ~osd);
      expect_reg(REG_DEC_NORM, ~norm & 32'h0F1F);
      expect_reg(REG_DEC_OSD, ~osd & 32'h7F1F_0101);
      check_settings(norm, mode, gamma, caps);
      check_osd_settings(osd);
      eng_hold_end <= 1'b0;
      drain_all();
    end
    axil_write(REG_DEC_MODE, 32'h0001_0F00);
    eng_hold_end <= 1'b1;
    stage_job(16'h0777, 16'd1, 32'h0, 1'b0);
    starts_before = started_jobs.size();
    axil_write(REG_CTRL, CTRL_PUSH);
    while (started_jobs.size() == starts_before) @(posedge clk);
    if (host_cfg_legs !== 5'd16) fail("LEGS 16", $sformatf("%0d", host_cfg_legs));
    drain_all();
  endtask

  // Statistics latched when a job ends
  task automatic check_stats(input job_stats_t expected);
    expect_reg(REG_STAT_JOB, {16'd0, expected.id});
    expect_reg(REG_STAT_WINDOWS, expected.windows);
    expect_reg(REG_STAT_ITERS, expected.iters);
    expect_reg(REG_STAT_LEGS, expected.legs);
    expect_reg(REG_STAT_SAT, expected.sat);
    expect_reg(REG_STAT_FAIL, expected.fail);
    expect_reg(REG_STAT_LATENCY, expected.latency);
    expect_reg(REG_STAT_HOLDS, expected.holds);
    expect_reg(REG_STAT_IN_STALL, expected.in_stall);
    expect_reg(REG_STAT_OUT_STALL, expected.out_stall);
    expect_reg(REG_STAT_OSD_RUN, expected.osd_run);
    expect_reg(REG_STAT_OSD_SAT, expected.osd_sat);
  endtask

  // ERR_STATUS bit of a job error code
  function automatic int job_error_bit(input logic [3:0] code);
    case (code)
      4'd1: return ERR_CONFLICT;
      4'd2: return ERR_WATCHDOG;
      4'd3: return ERR_FRAMING;
      default: return -1;
    endcase
  endfunction

  // A job of the given windows, ended by an error record in error_window
  // with the given code, or normally when code is 0. Only JOB_ERROR is
  // enabled, so irq follows the error cause alone.
  task automatic run_job(input logic [15:0] id, input int windows, input int error_window,
                         input logic [3:0] code);
    int ended_before;
    job_stats_t expected;
    bit error;
    error = code != 4'd0;
    ended_before = jobs_ended;
    // Blocking writes, because the engine is idle here and Verilator 5.052
    // keeps the first of two nonblocking writes to one variable in a time
    // step of a suspended process (the reset at the end of the last job)
    eng_error_window = error ? error_window : -1;
    eng_error_code = code;
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_JOB_ERROR);
    stage_job(id, 16'(windows), $urandom, 1'b0);
    axil_write(REG_CTRL, CTRL_PUSH);
    wait_until_jobs_ended(ended_before + 1);
    expected = ended_jobs[$];
    if (expected.error != error) begin
      fail($sformatf("engine ends job %h with error %0d", id, error), $sformatf("%0d", expected.error));
    end
    if (error && expected.windows != error_window + 1) begin
      fail($sformatf("%0d records, the last an error record", error_window + 1),
           $sformatf("%0d", expected.windows));
    end
    check_stats(expected);
    if (irq !== error) fail($sformatf("irq %0d", error), $sformatf("%b", irq));
    if (error) begin
      expect_reg(REG_IRQ_STATUS, (32'h1 << IRQ_JOB_ERROR) | (32'h1 << IRQ_JOB_DONE));
      expect_reg(REG_ERR_STATUS, 32'h1 << job_error_bit(code));
      expect_reg(REG_ERR_FIRST, 32'(job_error_bit(code) + 1));
    end else begin
      expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_JOB_DONE);
      expect_reg(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_ERR_FIRST, 32'h0);
    end
    clear_errors();
    @(posedge clk);
    if (irq !== 1'b0) fail("irq low after the clear", "high");
    axil_write(REG_IRQ_ENABLE, 32'h0);
    eng_error_window = -1;
  endtask

  task automatic test_statistics();
    do_reset();
    set_active_context();
    for (int job = 0; job < RANDOM_JOBS; job++) begin
      int windows;
      windows = $urandom_range(1, 9);
      eng_ahead_max <= $urandom_range(1, 4);
      eng_rate <= $urandom_range(10, 90);
      stimulus = $sformatf("statistics job %0d of %0d windows", job, windows);
      run_job(16'(16'h4000 + job), windows, -1, 4'd0);
    end
    for (int code = 1; code <= 3; code++) begin
      int windows;
      windows = $urandom_range(2, 6);
      stimulus = $sformatf("job ending with error code %0d", code);
      run_job(16'(16'h5000 + code), windows, $urandom_range(windows - 1), 4'(code));
    end

    // The engine still holds the last job's error flag while this one runs
    stimulus = "job after an error job";
    run_job(16'h5004, 3, -1, 4'd0);
    // Statistics read while a job ends: every read is the old or the new value
    stimulus = "statistics read while a job ends";
    begin
      logic [31:0] old_iters;
      logic [31:0] old_holds;
      logic [31:0] seen[$];
      int ended_before;
      bit polling;
      ended_before = jobs_ended;
      old_iters = ended_jobs[$].iters;
      old_holds = ended_jobs[$].holds;
      polling = 1'b1;
      stage_job(16'h4444, 16'd3, 32'h0, 1'b0);
      axil_write(REG_CTRL, CTRL_PUSH);
      fork
        while (polling) begin
          logic [31:0] data;
          axil_read(REG_STAT_ITERS, data);
          seen.push_back(data);
          axil_read(REG_STAT_HOLDS, data);
          seen.push_back(data);
        end
        begin
          wait_until_jobs_ended(ended_before + 1);
          wait_cycles(4);
          polling = 1'b0;
        end
      join
      foreach (seen[index]) begin
        logic [31:0] new_value;
        logic [31:0] old_value;
        new_value = index % 2 == 0 ? ended_jobs[$].iters : ended_jobs[$].holds;
        old_value = index % 2 == 0 ? old_iters : old_holds;
        if (seen[index] !== old_value && seen[index] !== new_value) begin
          fail($sformatf("0x%08h or 0x%08h", old_value, new_value), $sformatf("0x%08h", seen[index]));
        end
      end
      // The last read of the loop can have been accepted before the latch
      // when the read delays are long, so the new value is read once more
      begin
        logic [31:0] data;
        axil_read(REG_STAT_ITERS, data);
        if (data !== ended_jobs[$].iters) fail("the new value at the end", "old");
      end
      clear_errors();
    end

    // An error flag without a job end is no event: the commit unit holds
    // its flag from one job end to the next
    stimulus = "job error flag without a job end";
    begin
      int ended_before;
      ended_before = jobs_ended;
      eng_hold_end <= 1'b1;
      stage_job(16'h5555, 16'd2, 32'h0, 1'b0);
      axil_write(REG_CTRL, CTRL_PUSH);
      while (eng_reported < 2) @(posedge clk);
      inj_job_code <= 4'd2;
      inj_job_error <= 1'b1;
      @(posedge clk);
      inj_job_error <= 1'b0;
      wait_cycles(3);
      expect_reg(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_STATUS, 32'h9);
      eng_hold_end <= 1'b0;
      wait_until_jobs_ended(ended_before + 1);
      expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_JOB_DONE);
      expect_reg(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_STAT_JOB, 32'h5555);
      clear_errors();
    end
  endtask

  // Loads, swaps and the CTRL request order
  task automatic test_load_swap();
    int loads_before;
    int starts_before;
    int swaps_before;
    do_reset();
    loads_before = loads_started;
    set_active_context();
    stimulus = "load request";
    load_result <= 4'd0;
    load_latency <= 200;
    axil_write(REG_LOAD_ADDR, 32'h8765_4327);
    axil_write(REG_LOAD_WORDS, 32'hFFF3_4567);
    axil_write(REG_CTRL, CTRL_LOAD);
    wait_cycles(2);
    if (seen_load_addr !== 32'h8765_4320 || seen_load_words !== 20'h3_4567) begin
      fail("load of 0x87654320, 0x34567 words",
           $sformatf("0x%08h, 0x%05h words", seen_load_addr, seen_load_words));
    end
    expect_reg(REG_STATUS, 32'hA);

    stimulus = "load and swap while a load runs";
    axil_write(REG_CTRL, CTRL_LOAD);
    axil_write(REG_CTRL, CTRL_SWAP);
    expect_reg(REG_ERR_STATUS, (32'h1 << ERR_LOAD_REJ) | (32'h1 << ERR_SWAP_REJ));
    expect_reg(REG_ERR_FIRST, ERR_LOAD_REJ + 1);
    if (loads_started != loads_before + 1) fail("one load", "other count");
    clear_errors();
    while (mdl_ldr_busy) @(posedge clk);
    wait_cycles(1);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LOAD_DONE);
    expect_reg(REG_STATUS, 32'hC);

    stimulus = "swap with no job";
    cfg_ctx_busy <= 1'b1;
    axil_write(REG_CTRL, CTRL_SWAP);
    wait_cycles(2);
    if (host_swap_req !== 1'b1) fail("swap request held", "low");
    expect_reg(REG_STATUS, 32'h1C);
    axil_write(REG_CTRL, CTRL_SWAP);
    axil_write(REG_CTRL, CTRL_LOAD);
    expect_reg(REG_ERR_STATUS, (32'h1 << ERR_LOAD_REJ) | (32'h1 << ERR_SWAP_REJ));
    expect_reg(REG_ERR_FIRST, ERR_SWAP_REJ + 1);
    cfg_ctx_busy <= 1'b0;
    while (!mdl_swap_done) @(posedge clk);
    wait_cycles(2);
    if (host_swap_req !== 1'b0) fail("swap request dropped after the swap", "high");
    expect_reg(REG_IRQ_STATUS, (32'h1 << IRQ_LOAD_DONE) | (32'h1 << IRQ_SWAP_DONE));
    expect_reg(REG_STATUS, 32'h8);
    clear_errors();

    stimulus = "swap without a valid shadow";
    axil_write(REG_CTRL, CTRL_SWAP);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_SWAP_REJ);
    clear_errors();

    // LOAD, SWAP and PUSH in one write: the load invalidates the shadow
    // first, so the swap is rejected even with a valid shadow before
    stimulus = "LOAD, SWAP and PUSH in one write";
    set_shadow_context();
    eng_hold_end <= 1'b1;
    stage_job(16'h0606, 16'd1, 32'h0, 1'b0);
    starts_before = started_jobs.size();
    axil_write(REG_CTRL, CTRL_LOAD | CTRL_SWAP | CTRL_PUSH);
    wait_cycles(2);
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_SWAP_REJ);
    if (loads_started != loads_before + 2) fail("second load started", "other count");
    while (started_jobs.size() == starts_before) @(posedge clk);
    clear_errors();
    while (mdl_ldr_busy) @(posedge clk);

    // Geometry change: the swap waits for the end of the running job
    stimulus = "swap with a geometry change during a job";
    cfg_geom_match <= 1'b0;
    wait_cycles(2);
    axil_write(REG_CTRL, CTRL_SWAP);
    repeat (50) begin
      @(posedge clk);
      if (host_swap_req !== 1'b0) fail("no swap request during the job", "request");
    end
    eng_hold_end <= 1'b0;
    while (!mdl_swap_done) @(posedge clk);
    if (eng_busy) fail("swap after the job end", "swap during the job");
    wait_cycles(2);
    cfg_geom_match <= 1'b1;

    // A queued job waits for a pending swap, then starts
    stimulus = "job start waits for a pending swap";
    axil_write(REG_CTRL, CTRL_LOAD);
    while (mdl_ldr_busy || !mdl_shadow_valid) @(posedge clk);
    wait_cycles(1);
    cfg_ctx_busy <= 1'b1;
    axil_write(REG_CTRL, CTRL_SWAP);
    starts_before = started_jobs.size();
    swaps_before = swaps_done;
    stage_job(16'h0707, 16'd1, 32'h0, 1'b0);
    axil_write(REG_CTRL, CTRL_PUSH);
    wait_cycles(20);
    if (started_jobs.size() != starts_before) fail("job held while the swap is pending", "started");
    cfg_ctx_busy <= 1'b0;
    while (started_jobs.size() == starts_before) @(posedge clk);
    if (swaps_done == swaps_before) fail("swap before the job", "job first");
    drain_all();

    // Same geometry: the request stays up during the job
    stimulus = "swap with the same geometry during a job";
    axil_write(REG_CTRL, CTRL_LOAD);
    while (mdl_ldr_busy || !mdl_shadow_valid) @(posedge clk);
    wait_cycles(1);
    eng_hold_end <= 1'b1;
    stage_job(16'h0808, 16'd3, 32'h0, 1'b0);
    axil_write(REG_CTRL, CTRL_PUSH);
    while (!eng_busy) @(posedge clk);
    cfg_ctx_busy <= 1'b1;
    axil_write(REG_CTRL, CTRL_SWAP);
    wait_cycles(2);
    if (host_swap_req !== 1'b1) fail("swap request during the job", "low");
    cfg_ctx_busy <= 1'b0;
    drain_all();
    wait_cycles(4);
    if (host_swap_req !== 1'b0) fail("swap done", "request still up");
    clear_errors();
  endtask

  // Accesses in the first cycle after reset and reset in mid-traffic
  task automatic test_reset_traffic();
    stimulus = "access in the first cycle after reset";
    @(posedge clk);
    rst_n <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (awready || wready || arready || bvalid || rvalid || irq) fail("quiet ports", "active");
    end
    rst_n <= 1'b1;
    awvalid <= 1'b1;
    awaddr <= REG_JOB_SEED;
    wvalid <= 1'b1;
    wdata <= 32'hCAFE_F00D;
    wstrb <= 4'hF;
    arvalid <= 1'b1;
    araddr <= REG_DEC_NORM;
    @(posedge clk);
    if (!awready || !wready || !arready) fail("AW, W and AR taken in the first cycle", "not taken");
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    rready <= 1'b1;
    bready <= 1'b1;
    @(posedge clk);
    if (!rvalid || rdata !== 32'h0000_000C) fail("DEC_NORM read 0x0000000C", $sformatf("%h", rdata));
    rready <= 1'b0;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    expect_reg(REG_JOB_SEED, 32'hCAFE_F00D);

    // Reset between AW and W, and with B and R pending
    for (int variant = 0; variant < 3; variant++) begin
      stimulus = $sformatf("reset in mid-traffic, variant %0d", variant);
      axil_write(REG_DEC_GAMMA, 32'h0000_1234);
      awvalid <= 1'b1;
      awaddr <= REG_DEC_GAMMA;
      arvalid <= variant == 2;
      araddr <= REG_ID;
      @(posedge clk);
      awvalid <= 1'b0;
      arvalid <= 1'b0;
      if (variant >= 1) begin
        wvalid <= 1'b1;
        wdata <= 32'h0000_5678;
        wstrb <= 4'hF;
        @(posedge clk);
        wvalid <= 1'b0;
        wait_cycles(2);
        if (!bvalid) fail("B pending", "no B");
      end
      rst_n <= 1'b0;
      @(posedge clk);
      if (bvalid || rvalid || awready) fail("responses dropped in reset", "response");
      wait_cycles(2);
      rst_n <= 1'b1;
      @(posedge clk);
      if (bvalid || rvalid) fail("no response after reset", "response");
      expect_reg(REG_DEC_GAMMA, 32'h0);
      foreach (rw_regs[index]) expect_reg(rw_regs[index].addr, rw_regs[index].reset);
      expect_reg(REG_STATUS, 32'h0);
    end

    // Reset with a job running and a full queue
    stimulus = "reset with a job running";
    set_active_context();
    eng_hold_end <= 1'b1;
    stage_job(16'h0909, 16'd2, 32'h0, 1'b0);
    for (int index = 0; index < 4; index++) axil_write(REG_CTRL, CTRL_PUSH);
    expect_reg(REG_STATUS, (32'd3 << 5) | 32'h9);
    do_reset();
    eng_hold_end <= 1'b0;
    expect_reg(REG_STATUS, 32'h0);
    expect_reg(REG_STAT_JOB, 32'h0);
    wait_cycles(20);
  endtask

  // Chain of reads, each address presented while the previous response is held
  task automatic run_held_reads(input logic [11:0] addrs[$], input logic [31:0] values[$],
                                input int holds[$]);
    bit accepted;
    int waited;
    for (int index = 0; index < addrs.size(); index++) begin
      int offset;
      bit last;
      last = index == addrs.size() - 1;

      // Next address goes out after offset held cycles, always before RREADY rises
      offset = last ? -1 : $urandom_range(holds[index] - 1);
      rready  <= holds[index] == 0;
      arvalid <= offset == 0;
      if (offset == 0) araddr <= addrs[index+1];
      accepted = 1'b0;

      // Response, held for holds[index] cycles and then taken
      for (int hold = 0; hold <= holds[index]; hold++) begin
        @(posedge clk);
        if (!rvalid) begin
          fail($sformatf("RVALID for read %0d of 0x%03h, %0d cycles after AR", index,
                         addrs[index], hold + 1), "low");
        end
        if (rdata !== values[index] || rresp !== 2'b00) begin
          fail($sformatf("read %0d of 0x%03h = 0x%08h OKAY, held cycle %0d", index,
                         addrs[index], values[index], hold),
               $sformatf("0x%08h resp %b", rdata, rresp));
        end
        if (arvalid && arready) begin
          if (hold < holds[index]) fail("AR waiting while R is held", "AR accepted");
          accepted = 1'b1;
        end
        if (hold + 1 == offset) begin
          arvalid <= 1'b1;
          araddr  <= addrs[index+1];
        end
        if (hold + 1 == holds[index]) rready <= 1'b1;
      end
      if (last) break;

      // Waiting address taken after the response
      waited = 0;
      while (!accepted) begin
        @(posedge clk);
        if (rvalid) fail($sformatf("no R before AR of read %0d is taken", index + 1), "RVALID");
        if (arvalid && arready) accepted = 1'b1;
        else if (++waited > AR_WAIT_CYCLES) begin
          fail($sformatf("AR of read %0d taken after R of read %0d", index + 1, index),
               $sformatf("ARREADY low %0d cycles", waited));
        end
      end
    end
  endtask

  // Reads issued while the previous read response is held
  task automatic test_held_reads();
    logic [11:0] known_addrs[$];
    logic [31:0] known_values[$];
    stimulus = "read address while a response is held";
    do_reset();

    // Known value in every register read
    known_addrs.push_back(REG_ID);
    known_values.push_back(32'h4C42_5044);
    known_addrs.push_back(REG_BUILD);
    known_values.push_back(BUILD_VALUE);
    foreach (rw_regs[index]) begin
      logic [31:0] data;
      data = $urandom;
      axil_write(rw_regs[index].addr, data);
      known_addrs.push_back(rw_regs[index].addr);
      known_values.push_back(data & rw_regs[index].writable);
    end

    // Chains of 2 to 4 reads. Every response but the last is held 1 to 3
    // cycles, so no RREADY-low run passes the 3 cycles the bound checker
    // allows, and RREADY stays high between chains for the same reason.
    // The chain leaves ARVALID low and RREADY high rather than driving them
    // again here, because Verilator was seen to keep the earlier of two
    // nonblocking assignments to one signal in one time step.
    for (int round = 0; round < HELD_READ_ROUNDS; round++) begin
      logic [11:0] addrs[$];
      logic [31:0] values[$];
      int holds[$];
      int length;
      int waited;
      length = 2 + round % 3;
      for (int index = 0; index < length; index++) begin
        int pick;
        pick = $urandom_range(known_addrs.size() - 1);
        addrs.push_back(known_addrs[pick]);
        values.push_back(known_values[pick]);
        holds.push_back(index == length - 1 ? $urandom_range(3) : 1 + (round + index) % 3);
      end
      stimulus = $sformatf("read address while a response is held, round %0d", round);
      wait_cycles($urandom_range(3));
      rready  <= 1'b1;
      arvalid <= 1'b1;
      araddr  <= addrs[0];
      waited = 0;
      do begin
        @(posedge clk);
        if (++waited > AR_WAIT_CYCLES) fail("AR taken by an idle slave", "ARREADY low");
      end while (!arready);
      run_held_reads(addrs, values, holds);
    end
    arvalid <= 1'b0;
    araddr  <= 12'($urandom);
    rready  <= 1'b0;
    wait_cycles(4);
  endtask

  // Random register traffic against a mirror, with a read alongside
  task automatic test_random_access();
    logic [31:0] values[$];
    stimulus = "random register traffic";
    do_reset();
    foreach (rw_regs[index]) values.push_back(rw_regs[index].reset);
    aw_delay_max = 4;
    w_delay_max = 4;
    resp_delay_max = 4;
    for (int access = 0; access < RANDOM_ACCESSES; access++) begin
      int pick;
      reg_info_t item;
      pick = $urandom_range(rw_regs.size() - 1);
      item = rw_regs[pick];
      if ($urandom_range(1)) begin
        logic [31:0] data;
        logic [ 3:0] strb;
        data = $urandom;
        strb = 4'($urandom);
        if ($urandom_range(3) == 0) begin
          // A read of another register while the write runs
          int other;
          logic [31:0] seen;
          other = $urandom_range(rw_regs.size() - 1);
          if (other == pick) other = (pick + 1) % rw_regs.size();
          fork
            axil_write(item.addr, data, strb);
            begin
              axil_read(rw_regs[other].addr, seen);
              if (seen !== values[other]) begin
                fail($sformatf("0x%03h = 0x%08h", rw_regs[other].addr, values[other]),
                     $sformatf("0x%08h", seen));
              end
            end
          join
        end else begin
          axil_write(item.addr, data, strb);
        end
        values[pick] = ((values[pick] & ~strobe_bits(strb)) | (data & strobe_bits(strb))) &
            item.writable;
      end else begin
        expect_reg(item.addr, values[pick]);
      end
    end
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
    wait_cycles(3);
    rst_n <= 1'b1;
    @(posedge clk);

    test_reset_values();
    test_access_types();
    test_irq();
    test_errors();
    test_queue();
    test_settings();
    test_statistics();
    test_load_swap();
    test_reset_traffic();
    test_held_reads();
    test_random_access();

    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
