// ============================================================================
// tb_regmap.sv : register header against the RTL register map
// ============================================================================

`include "lbp_seed.svh"

module tb_regmap;

  /* verilator lint_off UNUSEDPARAM */
`include "lbp_build.vh"
`include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 50000;
  localparam string HEADER_PATH = "sw/include/lbp_regs.h";

  // Header values as the C compiler sees them
  import "DPI-C" function int lbp_regs_lookup(input string name, output longint value);
  import "DPI-C" function int lbp_regs_cap_offset(input int leg);
  import "DPI-C" function int lbp_regs_cap_shift(input int leg);

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic         clk;
  /* verilator lint_off SYNCASYNCNET */
  logic         rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  int           cycle;
  bit           failed;
  string        stimulus = "reset";
  string        seed_name;

  logic         awvalid = 1'b0;
  logic         awready;
  logic [ 11:0] awaddr = '0;
  logic         wvalid = 1'b0;
  logic         wready;
  logic [ 31:0] wdata = '0;
  logic [  3:0] wstrb = 4'hF;
  logic         bvalid;
  // The master always takes responses
  logic         bready = 1'b1;
  logic [  1:0] bresp;
  logic         arvalid = 1'b0;
  logic         arready;
  logic [ 11:0] araddr = '0;
  logic         rvalid;
  logic         rready = 1'b1;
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

  logic         ldr_busy = 1'b0;
  logic         ldr_done = 1'b0;
  logic         ldr_error = 1'b0;
  logic [  3:0] ldr_error_kind = '0;
  logic         ctx_shadow_valid = 1'b0;
  logic         ctx_active_valid = 1'b0;
  logic         ctx_swap_done = 1'b0;
  logic [  6:0] ing_backlog = '0;
  logic         cmt_job_done = 1'b0;
  logic         cmt_job_error = 1'b0;
  logic [  3:0] cmt_job_err_code = '0;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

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
      .ldr_busy           (ldr_busy),
      .ldr_done           (ldr_done),
      .ldr_error          (ldr_error),
      .ldr_error_kind     (ldr_error_kind),
      .ctx_shadow_valid   (ctx_shadow_valid),
      .ctx_active_valid   (ctx_active_valid),
      .ctx_swap_done      (ctx_swap_done),
      .ing_win_complete   (1'b0),
      .ing_win_age        (32'd0),
      .ing_in_stall       (1'b0),
      .ing_backlog        (ing_backlog),
      .sch_hold_cycle     (1'b0),
      .cmt_win_done       (1'b0),
      .cmt_win_converged  (1'b0),
      .cmt_win_failed     (1'b0),
      .cmt_win_legs       (5'd0),
      .cmt_win_iters      (12'd0),
      .cmt_win_osd        (3'd0),
      .cmt_job_done       (cmt_job_done),
      .cmt_job_error      (cmt_job_error),
      .cmt_job_err_code   (cmt_job_err_code),
      .m_res_tvalid       (1'b0),
      .m_res_tready       (1'b1)
  );

  // --------------------------------------------------------------------------
  // Failure reporting and watchdog
  // --------------------------------------------------------------------------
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
  // Header access
  // --------------------------------------------------------------------------
  string header_names[$];

  function automatic logic [31:0] hv(input string name);
    longint value;
    if (lbp_regs_lookup(name, value) == 0) begin
      // A function cannot call the fail task, so it reports here
      if (!failed) begin
        failed = 1'b1;
        $display("TEST FAILED: seed %s, stimulus %s, expected header macro %s, seen none",
                 seed_name, stimulus, name);
      end
      $finish;
    end
    return 32'(value);
  endfunction

  // Object-like macro names of the header, read from its text
  task automatic read_header_names();
    int file;
    string line;
    string name;
    string value;
    file = $fopen(HEADER_PATH, "r");
    if (file == 0) fail($sformatf("%s readable", HEADER_PATH), "cannot open");
    while ($fgets(line, file) > 0) begin
      if ($sscanf(line, "#define %s %s", name, value) == 2) begin
        bit function_like;
        function_like = 1'b0;
        for (int index = 0; index < name.len(); index++) if (name[index] == "(") function_like = 1;
        if (!function_like) header_names.push_back(name);
      end
    end
    $fclose(file);
    if (header_names.size() < 100) fail("a full register header", $sformatf("%0d macros",
                                                                          header_names.size()));
  endtask

  // --------------------------------------------------------------------------
  // AXI4-Lite master
  // --------------------------------------------------------------------------
  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data);
    awvalid <= 1'b1;
    awaddr  <= addr[11:0];
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!bvalid);
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data);
    arvalid <= 1'b1;
    araddr  <= addr[11:0];
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do @(posedge clk); while (!rvalid);
    data = rdata;
  endtask

  task automatic reg_expect(input string what, input logic [31:0] addr,
                            input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) fail($sformatf("%s = 0x%08h", what, expected), $sformatf("0x%08h", data));
  endtask

  typedef enum {
    PULSE_SWAP_DONE,
    PULSE_JOB_DONE,
    PULSE_LDR_DONE,
    PULSE_LDR_ERROR
  } pulse_t;

  task automatic pulse(input pulse_t which);
    case (which)
      PULSE_SWAP_DONE: ctx_swap_done <= 1'b1;
      PULSE_JOB_DONE: cmt_job_done <= 1'b1;
      PULSE_LDR_DONE: ldr_done <= 1'b1;
      default: ldr_error <= 1'b1;
    endcase
    @(posedge clk);
    ctx_swap_done <= 1'b0;
    cmt_job_done  <= 1'b0;
    ldr_done      <= 1'b0;
    ldr_error     <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic clear_status();
    reg_write(hv("LBP_ERR_STATUS_OFFSET"), 32'hFFFF_FFFF);
    reg_write(hv("LBP_IRQ_STATUS_OFFSET"), 32'hFFFF_FFFF);
  endtask

  // Field value placed by the header's shift and mask
  function automatic logic [31:0] field(input string prefix, input logic [31:0] value);
    return (value << hv({prefix, "_SHIFT"})) & hv({prefix, "_MASK"});
  endfunction

  int          starts;
  int          loads;

  always @(posedge clk) begin
    if (host_job_start) starts <= starts + 1;
    if (host_load_start) loads <= loads + 1;
  end

  // --------------------------------------------------------------------------
  // Header against lbp_defs.vh
  // --------------------------------------------------------------------------
  task automatic expect_value(input string name, input logic [31:0] expected);
    if (hv(name) !== expected) fail($sformatf("%s = 0x%0h", name, expected),
                                    $sformatf("0x%0h", hv(name)));
  endtask

  task automatic check_against_defs(input string name);
    case (name)
      "LBP_ID_OFFSET": expect_value(name, 32'(LBP_REG_ID));
      "LBP_BUILD_OFFSET": expect_value(name, 32'(LBP_REG_BUILD));
      "LBP_CTRL_OFFSET": expect_value(name, 32'(LBP_REG_CTRL));
      "LBP_STATUS_OFFSET": expect_value(name, 32'(LBP_REG_STATUS));
      "LBP_IRQ_STATUS_OFFSET": expect_value(name, 32'(LBP_REG_IRQ_STATUS));
      "LBP_IRQ_ENABLE_OFFSET": expect_value(name, 32'(LBP_REG_IRQ_ENABLE));
      "LBP_ERR_STATUS_OFFSET": expect_value(name, 32'(LBP_REG_ERR_STATUS));
      "LBP_ERR_FIRST_OFFSET": expect_value(name, 32'(LBP_REG_ERR_FIRST));
      "LBP_LOAD_ADDR_OFFSET": expect_value(name, 32'(LBP_REG_LOAD_ADDR));
      "LBP_LOAD_WORDS_OFFSET": expect_value(name, 32'(LBP_REG_LOAD_WORDS));
      "LBP_DEC_NORM_OFFSET": expect_value(name, 32'(LBP_REG_DEC_NORM));
      "LBP_DEC_MODE_OFFSET": expect_value(name, 32'(LBP_REG_DEC_MODE));
      "LBP_DEC_GAMMA_OFFSET": expect_value(name, 32'(LBP_REG_DEC_GAMMA));
      "LBP_DEC_OSD_OFFSET": expect_value(name, 32'(LBP_REG_DEC_OSD));
      "LBP_DEC_CAP0_OFFSET": expect_value(name, 32'(LBP_REG_DEC_CAP0));
      "LBP_DEC_CAP1_OFFSET": expect_value(name, 32'(LBP_REG_DEC_CAP1));
      "LBP_DEC_CAP2_OFFSET": expect_value(name, 32'(LBP_REG_DEC_CAP2));
      "LBP_DEC_CAP3_OFFSET": expect_value(name, 32'(LBP_REG_DEC_CAP3));
      "LBP_JOB_ID_OFFSET": expect_value(name, 32'(LBP_REG_JOB_ID));
      "LBP_JOB_WINDOWS_OFFSET": expect_value(name, 32'(LBP_REG_JOB_WINS));
      "LBP_JOB_SEED_OFFSET": expect_value(name, 32'(LBP_REG_JOB_SEED));
      "LBP_JOB_FLAGS_OFFSET": expect_value(name, 32'(LBP_REG_JOB_FLAGS));
      "LBP_STAT_JOB_OFFSET": expect_value(name, 32'(LBP_REG_STAT_JOB));
      "LBP_STAT_WINDOWS_OFFSET": expect_value(name, 32'(LBP_REG_STAT_WINS));
      "LBP_STAT_ITERS_OFFSET": expect_value(name, 32'(LBP_REG_STAT_ITERS));
      "LBP_STAT_LEGS_OFFSET": expect_value(name, 32'(LBP_REG_STAT_LEGS));
      "LBP_STAT_SAT_OFFSET": expect_value(name, 32'(LBP_REG_STAT_SAT));
      "LBP_STAT_FAIL_OFFSET": expect_value(name, 32'(LBP_REG_STAT_FAIL));
      "LBP_STAT_LATENCY_OFFSET": expect_value(name, 32'(LBP_REG_STAT_LAT));
      "LBP_STAT_HOLDS_OFFSET": expect_value(name, 32'(LBP_REG_STAT_HOLD));
      "LBP_STAT_IN_STALL_OFFSET": expect_value(name, 32'(LBP_REG_STAT_INST));
      "LBP_STAT_OUT_STALL_OFFSET": expect_value(name, 32'(LBP_REG_STAT_OUTST));
      "LBP_STAT_OSD_RUN_OFFSET": expect_value(name, 32'(LBP_REG_STAT_OSD_RUN));
      "LBP_STAT_OSD_SAT_OFFSET": expect_value(name, 32'(LBP_REG_STAT_OSD_SAT));
      "LBP_DEC_OSD_ENABLE_SHIFT": expect_value(name, LBP_DEC_OSD_ENABLE);
      "LBP_DEC_OSD_RADIUS_M1_SHIFT": expect_value(name, LBP_DEC_OSD_RADIUS_M1);
      "LBP_DEC_OSD_CS_ORDER_SHIFT": expect_value(name, LBP_DEC_OSD_ORDER_LSB);
      "LBP_DEC_OSD_MAX_UNSAT_SHIFT": expect_value(name, LBP_DEC_OSD_UNSAT_LSB);
      "LBP_DEC_OSD_CS_ORDER_MASK":
      expect_value(name, ((32'd1 << LBP_OSD_ORDER_W) - 1) << LBP_DEC_OSD_ORDER_LSB);
      "LBP_DEC_OSD_MAX_UNSAT_MASK":
      expect_value(name, ((32'd1 << LBP_DEC_OSD_UNSAT_W) - 1) << LBP_DEC_OSD_UNSAT_LSB);
      "LBP_DEC_OSD_RESET": expect_value(name, LBP_DEC_OSD_RESET);
      "LBP_BACKLOG_OFFSET": expect_value(name, 32'(LBP_REG_BACKLOG));
      "LBP_ID_VALUE": expect_value(name, LBP_ID_VALUE);
      "LBP_BUILD_REVISION_VALUE": expect_value(name, 32'(LBP_REVISION));
      "LBP_CTRL_LOAD_SHIFT": expect_value(name, LBP_CTRL_LOAD);
      "LBP_CTRL_SWAP_SHIFT": expect_value(name, LBP_CTRL_SWAP);
      "LBP_CTRL_PUSH_SHIFT": expect_value(name, LBP_CTRL_PUSH);
      "LBP_IRQ_JOB_DONE_SHIFT": expect_value(name, LBP_IRQ_JOB_DONE);
      "LBP_IRQ_JOB_ERROR_SHIFT": expect_value(name, LBP_IRQ_JOB_ERROR);
      "LBP_IRQ_LOAD_DONE_SHIFT": expect_value(name, LBP_IRQ_LOAD_DONE);
      "LBP_IRQ_LOAD_ERROR_SHIFT": expect_value(name, LBP_IRQ_LOAD_ERR);
      "LBP_IRQ_SWAP_DONE_SHIFT": expect_value(name, LBP_IRQ_SWAP_DONE);
      "LBP_ERR_CONFLICT_SHIFT": expect_value(name, LBP_ERRS_CONFLICT);
      "LBP_ERR_WATCHDOG_SHIFT": expect_value(name, LBP_ERRS_WATCHDOG);
      "LBP_ERR_FRAMING_SHIFT": expect_value(name, LBP_ERRS_FRAMING);
      "LBP_ERR_QUEUE_FULL_SHIFT": expect_value(name, LBP_ERRS_Q_FULL);
      "LBP_ERR_BAD_DESCRIPTOR_SHIFT": expect_value(name, LBP_ERRS_BAD_DESC);
      "LBP_ERR_HEADER_SHIFT": expect_value(name, LBP_ERRS_HEADER);
      "LBP_ERR_PRIOR_SHIFT": expect_value(name, LBP_ERRS_PRIOR);
      "LBP_ERR_CRC_SHIFT": expect_value(name, LBP_ERRS_CRC);
      "LBP_ERR_RRESP_SHIFT": expect_value(name, LBP_ERRS_RRESP);
      "LBP_ERR_SWAP_REJECTED_SHIFT": expect_value(name, LBP_ERRS_SWAP_REJ);
      "LBP_ERR_LOAD_REJECTED_SHIFT": expect_value(name, LBP_ERRS_LOAD_REJ);
      // Checked on the RTL below
      "LBP_BUILD_LANES_SHIFT", "LBP_BUILD_LANES_MASK", "LBP_BUILD_VARS64_SHIFT",
      "LBP_BUILD_VARS64_MASK", "LBP_BUILD_CHECKS64_SHIFT", "LBP_BUILD_CHECKS64_MASK",
      "LBP_BUILD_REVISION_SHIFT", "LBP_BUILD_REVISION_MASK", "LBP_CTRL_LOAD_MASK",
      "LBP_CTRL_SWAP_MASK", "LBP_CTRL_PUSH_MASK", "LBP_STATUS_JOB_ACTIVE_SHIFT",
      "LBP_STATUS_JOB_ACTIVE_MASK", "LBP_STATUS_LOAD_BUSY_SHIFT", "LBP_STATUS_LOAD_BUSY_MASK",
      "LBP_STATUS_SHADOW_VALID_SHIFT", "LBP_STATUS_SHADOW_VALID_MASK",
      "LBP_STATUS_ACTIVE_VALID_SHIFT", "LBP_STATUS_ACTIVE_VALID_MASK",
      "LBP_STATUS_SWAP_PENDING_SHIFT", "LBP_STATUS_SWAP_PENDING_MASK",
      "LBP_STATUS_QUEUE_COUNT_SHIFT", "LBP_STATUS_QUEUE_COUNT_MASK", "LBP_IRQ_JOB_DONE_MASK",
      "LBP_IRQ_JOB_ERROR_MASK", "LBP_IRQ_LOAD_DONE_MASK", "LBP_IRQ_LOAD_ERROR_MASK",
      "LBP_IRQ_SWAP_DONE_MASK", "LBP_ERR_CONFLICT_MASK", "LBP_ERR_WATCHDOG_MASK",
      "LBP_ERR_FRAMING_MASK", "LBP_ERR_QUEUE_FULL_MASK", "LBP_ERR_BAD_DESCRIPTOR_MASK",
      "LBP_ERR_HEADER_MASK", "LBP_ERR_PRIOR_MASK", "LBP_ERR_CRC_MASK", "LBP_ERR_RRESP_MASK",
      "LBP_ERR_SWAP_REJECTED_MASK", "LBP_ERR_LOAD_REJECTED_MASK", "LBP_ERR_FIRST_MASK",
      "LBP_LOAD_ADDR_MASK", "LBP_LOAD_WORDS_MASK", "LBP_DEC_NORM_A_SHIFT", "LBP_DEC_NORM_A_MASK",
      "LBP_DEC_NORM_B_SHIFT", "LBP_DEC_NORM_B_MASK", "LBP_DEC_NORM_RESET",
      "LBP_DEC_MODE_ORDER_SHIFT", "LBP_DEC_MODE_ORDER_MASK", "LBP_DEC_MODE_LEGS_M1_SHIFT",
      "LBP_DEC_MODE_LEGS_M1_MASK", "LBP_DEC_MODE_SOL_TARGET_SHIFT",
      "LBP_DEC_MODE_SOL_TARGET_MASK", "LBP_DEC_MODE_RESET", "LBP_DEC_GAMMA_G_MIN_SHIFT",
      "LBP_DEC_GAMMA_G_MIN_MASK", "LBP_DEC_GAMMA_G_MAX_SHIFT", "LBP_DEC_GAMMA_G_MAX_MASK",
      "LBP_DEC_OSD_ENABLE_MASK", "LBP_DEC_OSD_RADIUS_M1_MASK", "LBP_DEC_CAP_FIELD_MASK", "LBP_DEC_CAP_RESET", "LBP_JOB_ID_MASK", "LBP_JOB_WINDOWS_MASK",
      "LBP_JOB_SEED_MASK", "LBP_JOB_FLAGS_DUMP_SHIFT", "LBP_JOB_FLAGS_DUMP_MASK",
      "LBP_STAT_JOB_MASK", "LBP_BACKLOG_MASK": begin
      end
      default: fail("a check for every header macro", $sformatf("none for %s", name));
    endcase
  endtask

  // A SHIFT and its MASK describe one contiguous field
  task automatic check_field_shape(input string name);
    string prefix;
    logic [31:0] mask;
    logic [31:0] shifted;
    if (name.len() < 7 || name.substr(name.len() - 6, name.len() - 1) != "_SHIFT") return;
    prefix  = name.substr(0, name.len() - 7);
    mask    = hv({prefix, "_MASK"});
    shifted = mask >> hv(name);
    if (mask == 0 || !shifted[0] || ((shifted + 1) & shifted) != 0 || (shifted << hv(name)) != mask)
    begin
      fail($sformatf("%s_MASK a contiguous field at %s", prefix, name), $sformatf("0x%08h", mask));
    end
  endtask

  // --------------------------------------------------------------------------
  // Header against the RTL
  // --------------------------------------------------------------------------
  string rw_offsets[] = '{
      "LBP_IRQ_ENABLE_OFFSET", "LBP_LOAD_ADDR_OFFSET", "LBP_LOAD_WORDS_OFFSET",
      "LBP_DEC_NORM_OFFSET", "LBP_DEC_MODE_OFFSET", "LBP_DEC_GAMMA_OFFSET", "LBP_DEC_OSD_OFFSET",
      "LBP_DEC_CAP0_OFFSET", "LBP_DEC_CAP1_OFFSET", "LBP_DEC_CAP2_OFFSET",
      "LBP_DEC_CAP3_OFFSET", "LBP_JOB_ID_OFFSET", "LBP_JOB_WINDOWS_OFFSET",
      "LBP_JOB_SEED_OFFSET", "LBP_JOB_FLAGS_OFFSET"};

  function automatic logic [31:0] writable_bits(input string offset_name);
    logic [31:0] caps;
    caps = '0;
    for (int leg = 0; leg < 4; leg++) caps |= hv("LBP_DEC_CAP_FIELD_MASK") << lbp_regs_cap_shift(leg);
    case (offset_name)
      "LBP_IRQ_ENABLE_OFFSET":
      return hv("LBP_IRQ_JOB_DONE_MASK") | hv("LBP_IRQ_JOB_ERROR_MASK") |
          hv("LBP_IRQ_LOAD_DONE_MASK") | hv("LBP_IRQ_LOAD_ERROR_MASK") |
          hv("LBP_IRQ_SWAP_DONE_MASK");
      "LBP_LOAD_ADDR_OFFSET": return hv("LBP_LOAD_ADDR_MASK");
      "LBP_LOAD_WORDS_OFFSET": return hv("LBP_LOAD_WORDS_MASK");
      "LBP_DEC_NORM_OFFSET": return hv("LBP_DEC_NORM_A_MASK") | hv("LBP_DEC_NORM_B_MASK");
      "LBP_DEC_MODE_OFFSET":
      return hv("LBP_DEC_MODE_ORDER_MASK") | hv("LBP_DEC_MODE_LEGS_M1_MASK") |
          hv("LBP_DEC_MODE_SOL_TARGET_MASK");
      "LBP_DEC_GAMMA_OFFSET": return hv("LBP_DEC_GAMMA_G_MIN_MASK") | hv("LBP_DEC_GAMMA_G_MAX_MASK");
      "LBP_DEC_OSD_OFFSET":
      return hv("LBP_DEC_OSD_ENABLE_MASK") | hv("LBP_DEC_OSD_RADIUS_M1_MASK") |
          hv("LBP_DEC_OSD_CS_ORDER_MASK") | hv("LBP_DEC_OSD_MAX_UNSAT_MASK");
      "LBP_JOB_ID_OFFSET": return hv("LBP_JOB_ID_MASK");
      "LBP_JOB_WINDOWS_OFFSET": return hv("LBP_JOB_WINDOWS_MASK");
      "LBP_JOB_SEED_OFFSET": return hv("LBP_JOB_SEED_MASK");
      "LBP_JOB_FLAGS_OFFSET": return hv("LBP_JOB_FLAGS_DUMP_MASK");
      default: return caps;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(input string offset_name);
    case (offset_name)
      "LBP_ID_OFFSET": return hv("LBP_ID_VALUE");
      "LBP_BUILD_OFFSET": return 'x;
      "LBP_DEC_NORM_OFFSET": return hv("LBP_DEC_NORM_RESET");
      "LBP_DEC_MODE_OFFSET": return hv("LBP_DEC_MODE_RESET");
      "LBP_DEC_OSD_OFFSET": return hv("LBP_DEC_OSD_RESET");
      "LBP_DEC_CAP0_OFFSET", "LBP_DEC_CAP1_OFFSET", "LBP_DEC_CAP2_OFFSET", "LBP_DEC_CAP3_OFFSET":
      return hv("LBP_DEC_CAP_RESET");
      default: return 32'd0;
    endcase
  endfunction

  task automatic check_reset_and_access();
    logic [31:0] data;
    stimulus = "reset values at the header offsets";
    foreach (header_names[index]) begin
      string name;
      name = header_names[index];
      if (name.len() < 8 || name.substr(name.len() - 7, name.len() - 1) != "_OFFSET") continue;
      if (name == "LBP_BUILD_OFFSET") continue;
      reg_expect(name, hv(name), reset_value(name));
    end

    stimulus = "BUILD fields";
    reg_read(hv("LBP_BUILD_OFFSET"), data);
    if ((data & hv("LBP_BUILD_LANES_MASK")) >> hv("LBP_BUILD_LANES_SHIFT") != LBP_LANES ||
        (data & hv("LBP_BUILD_VARS64_MASK")) >> hv("LBP_BUILD_VARS64_SHIFT") != LBP_VARS / 64 ||
        (data & hv("LBP_BUILD_CHECKS64_MASK")) >> hv("LBP_BUILD_CHECKS64_SHIFT") != LBP_CHECKS / 64 ||
        (data & hv("LBP_BUILD_REVISION_MASK")) >> hv("LBP_BUILD_REVISION_SHIFT") !=
        hv("LBP_BUILD_REVISION_VALUE")) begin
      fail("BUILD fields of the small build", $sformatf("0x%08h", data));
    end

    // Writable bits of every read-write register are exactly its fields
    foreach (rw_offsets[index]) begin
      stimulus = $sformatf("writable bits at %s", rw_offsets[index]);
      reg_write(hv(rw_offsets[index]), 32'hFFFF_FFFF);
      reg_expect(rw_offsets[index], hv(rw_offsets[index]), writable_bits(rw_offsets[index]));
      reg_write(hv(rw_offsets[index]), reset_value(rw_offsets[index]));
    end
  endtask

  // Field positions seen on the settings ports at job start
  task automatic check_settings_fields();
    logic [31:0] caps[4];
    stimulus = "decoder setting fields";
    ctx_active_valid <= 1'b1;
    reg_write(hv("LBP_DEC_NORM_OFFSET"), field("LBP_DEC_NORM_A", 21) | field("LBP_DEC_NORM_B", 9));
    reg_write(hv("LBP_DEC_MODE_OFFSET"), field("LBP_DEC_MODE_ORDER", 0) |
              field("LBP_DEC_MODE_LEGS_M1", 10) | field("LBP_DEC_MODE_SOL_TARGET", 13));
    reg_write(hv("LBP_DEC_GAMMA_OFFSET"), field("LBP_DEC_GAMMA_G_MIN", 8'hA5) |
              field("LBP_DEC_GAMMA_G_MAX", 8'h3C));
    reg_write(hv("LBP_DEC_OSD_OFFSET"), field("LBP_DEC_OSD_ENABLE", 1) |
              field("LBP_DEC_OSD_RADIUS_M1", 0) | field("LBP_DEC_OSD_CS_ORDER", 9) |
              field("LBP_DEC_OSD_MAX_UNSAT", 37));
    caps = '{default: 32'd0};
    for (int leg = 0; leg < 16; leg++) begin
      int reg_index;
      reg_index = (lbp_regs_cap_offset(leg) - int'(hv("LBP_DEC_CAP0_OFFSET"))) / 4;
      caps[reg_index] |= (32'(leg * 7 + 3) & hv("LBP_DEC_CAP_FIELD_MASK")) <<
          lbp_regs_cap_shift(leg);
    end
    for (int index = 0; index < 4; index++) begin
      reg_write(hv("LBP_DEC_CAP0_OFFSET") + 32'(4 * index), caps[index]);
    end
    reg_write(hv("LBP_JOB_ID_OFFSET"), 32'hBEEF & hv("LBP_JOB_ID_MASK"));
    reg_write(hv("LBP_JOB_WINDOWS_OFFSET"), 32'd3 & hv("LBP_JOB_WINDOWS_MASK"));
    reg_write(hv("LBP_JOB_SEED_OFFSET"), 32'h1357_9BDF & hv("LBP_JOB_SEED_MASK"));
    reg_write(hv("LBP_JOB_FLAGS_OFFSET"), field("LBP_JOB_FLAGS_DUMP", 1));
    reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_PUSH_MASK"));
    while (starts == 0) @(posedge clk);
    // ORDER is written 0, the layered order
    if (host_cfg_norm_a !== 5'd21 || host_cfg_norm_b !== 4'd9 || host_cfg_flooding !== 1'b0 ||
        host_cfg_legs !== 5'd11 || host_cfg_sol_target !== 5'd13 ||
        host_cfg_gamma_min !== 8'hA5 || host_cfg_gamma_max !== 8'h3C) begin
      fail("settings 21 9 0 11 13 a5 3c", $sformatf("%0d %0d %0d %0d %0d %h %h", host_cfg_norm_a,
           host_cfg_norm_b, host_cfg_flooding, host_cfg_legs, host_cfg_sol_target,
           host_cfg_gamma_min, host_cfg_gamma_max));
    end
    if (host_cfg_osd_enable !== 1'b1 || host_cfg_osd_radius2 !== 1'b0 ||
        host_cfg_osd_order !== 5'd9 || host_cfg_osd_max_unsat !== 7'd37) begin
      fail("OSD settings 1 0 9 37", $sformatf("%0d %0d %0d %0d", host_cfg_osd_enable,
           host_cfg_osd_radius2, host_cfg_osd_order, host_cfg_osd_max_unsat));
    end
    for (int leg = 0; leg < 16; leg++) begin
      if (host_cfg_caps[8*leg+:8] !== 8'(leg * 7 + 3)) begin
        fail($sformatf("CAP[%0d] = %0d", leg, leg * 7 + 3), $sformatf("%0d",
                                                                      host_cfg_caps[8*leg+:8]));
      end
    end
    if (host_job_id !== 16'hBEEF || host_job_windows !== 16'd3 || host_job_seed !== 32'h1357_9BDF ||
        host_job_dump !== 1'b1) begin
      fail("descriptor BEEF 3 13579BDF 1", "other descriptor");
    end
  endtask

  // Status, interrupt and error bits at the header positions
  task automatic check_status_fields();
    logic [31:0] active;
    stimulus = "STATUS fields";
    active = hv("LBP_STATUS_JOB_ACTIVE_MASK") | hv("LBP_STATUS_ACTIVE_VALID_MASK");
    reg_expect("STATUS with a job", hv("LBP_STATUS_OFFSET"), active);
    for (int index = 1; index <= 3; index++) reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_PUSH_MASK"));
    reg_expect("STATUS with 3 queued", hv("LBP_STATUS_OFFSET"), active | field("LBP_STATUS_QUEUE_COUNT", 3));
    ctx_shadow_valid <= 1'b1;
    @(posedge clk);
    reg_expect("STATUS with a shadow", hv("LBP_STATUS_OFFSET"), active |
               field("LBP_STATUS_QUEUE_COUNT", 3) | hv("LBP_STATUS_SHADOW_VALID_MASK"));
    reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_SWAP_MASK"));
    reg_expect("STATUS with a swap pending", hv("LBP_STATUS_OFFSET"), active |
               field("LBP_STATUS_QUEUE_COUNT", 3) | hv("LBP_STATUS_SHADOW_VALID_MASK") |
               hv("LBP_STATUS_SWAP_PENDING_MASK"));
    ctx_shadow_valid <= 1'b0;
    pulse(PULSE_SWAP_DONE);
    reg_expect("IRQ_STATUS after a swap", hv("LBP_IRQ_STATUS_OFFSET"), hv("LBP_IRQ_SWAP_DONE_MASK"));
    ldr_busy <= 1'b1;
    @(posedge clk);
    reg_expect("STATUS with a load", hv("LBP_STATUS_OFFSET"), active |
               field("LBP_STATUS_QUEUE_COUNT", 3) | hv("LBP_STATUS_LOAD_BUSY_MASK"));
    ldr_busy <= 1'b0;
    clear_status();

    stimulus = "IRQ and ERR fields of a job end";
    pulse(PULSE_JOB_DONE);
    reg_expect("IRQ_STATUS after a job", hv("LBP_IRQ_STATUS_OFFSET"), hv("LBP_IRQ_JOB_DONE_MASK"));
    reg_expect("STAT_JOB", hv("LBP_STAT_JOB_OFFSET"), 32'hBEEF & hv("LBP_STAT_JOB_MASK"));
    clear_status();
    for (int code = 1; code <= 3; code++) begin
      string names[3] = '{"LBP_ERR_CONFLICT", "LBP_ERR_WATCHDOG", "LBP_ERR_FRAMING"};
      while (starts < code + 1) @(posedge clk);
      cmt_job_err_code <= 4'(code);
      cmt_job_error <= 1'b1;
      pulse(PULSE_JOB_DONE);
      cmt_job_error <= 1'b0;
      reg_expect(names[code-1], hv("LBP_ERR_STATUS_OFFSET"), hv({names[code-1], "_MASK"}));
      reg_expect("ERR_FIRST", hv("LBP_ERR_FIRST_OFFSET"), hv({names[code-1], "_SHIFT"}) + 1);
      reg_expect("IRQ_STATUS after a failed job", hv("LBP_IRQ_STATUS_OFFSET"),
                 hv("LBP_IRQ_JOB_ERROR_MASK") | hv("LBP_IRQ_JOB_DONE_MASK"));
      clear_status();
    end

    stimulus = "load error fields";
    for (int kind = 1; kind <= 4; kind++) begin
      string names[4] = '{"LBP_ERR_HEADER", "LBP_ERR_PRIOR", "LBP_ERR_CRC", "LBP_ERR_RRESP"};
      ldr_error_kind <= 4'(kind);
      pulse(PULSE_LDR_ERROR);
      reg_expect(names[kind-1], hv("LBP_ERR_STATUS_OFFSET"), hv({names[kind-1], "_MASK"}));
      reg_expect("ERR_FIRST", hv("LBP_ERR_FIRST_OFFSET"),
                 (hv({names[kind-1], "_SHIFT"}) + 1) & hv("LBP_ERR_FIRST_MASK"));
      reg_expect("IRQ_STATUS after a load error", hv("LBP_IRQ_STATUS_OFFSET"),
                 hv("LBP_IRQ_LOAD_ERROR_MASK"));
      clear_status();
    end
    pulse(PULSE_LDR_DONE);
    reg_expect("IRQ_STATUS after a load", hv("LBP_IRQ_STATUS_OFFSET"), hv("LBP_IRQ_LOAD_DONE_MASK"));

    stimulus = "request error fields";
    reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_SWAP_MASK"));
    reg_expect("SWAP_REJECTED", hv("LBP_ERR_STATUS_OFFSET"), hv("LBP_ERR_SWAP_REJECTED_MASK"));
    clear_status();
    reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_LOAD_MASK"));
    while (loads == 0) @(posedge clk);
    ldr_busy <= 1'b1;
    reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_LOAD_MASK"));
    reg_expect("LOAD_REJECTED", hv("LBP_ERR_STATUS_OFFSET"), hv("LBP_ERR_LOAD_REJECTED_MASK"));
    ldr_busy <= 1'b0;
    pulse(PULSE_LDR_DONE);
    clear_status();
    reg_write(hv("LBP_JOB_WINDOWS_OFFSET"), 32'd0);
    reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_PUSH_MASK"));
    reg_expect("BAD_DESCRIPTOR", hv("LBP_ERR_STATUS_OFFSET"), hv("LBP_ERR_BAD_DESCRIPTOR_MASK"));
    clear_status();
    // One job runs, four wait and the sixth push finds the queue full
    reg_write(hv("LBP_JOB_WINDOWS_OFFSET"), 32'd1);
    for (int index = 0; index < 6; index++) reg_write(hv("LBP_CTRL_OFFSET"), hv("LBP_CTRL_PUSH_MASK"));
    reg_expect("QUEUE_FULL", hv("LBP_ERR_STATUS_OFFSET"), hv("LBP_ERR_QUEUE_FULL_MASK"));
    clear_status();

    stimulus = "BACKLOG field";
    ing_backlog <= 7'h7F;
    @(posedge clk);
    reg_expect("BACKLOG", hv("LBP_BACKLOG_OFFSET"), hv("LBP_BACKLOG_MASK"));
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
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    stimulus = "header macros against lbp_defs.vh";
    read_header_names();
    foreach (header_names[index]) begin
      check_against_defs(header_names[index]);
      check_field_shape(header_names[index]);
    end
    for (int leg = 0; leg < 16; leg++) begin
      if (lbp_regs_cap_offset(leg) != int'(LBP_REG_DEC_CAP0) + 4 * (leg / 4) ||
          lbp_regs_cap_shift(leg) != 8 * (leg % 4)) begin
        fail($sformatf("CAP[%0d] in DEC_CAP%0d at bit %0d", leg, leg / 4, 8 * (leg % 4)),
             $sformatf("offset 0x%0h bit %0d", lbp_regs_cap_offset(leg), lbp_regs_cap_shift(leg)));
      end
    end

    check_reset_and_access();
    check_settings_fields();
    check_status_fields();

    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
