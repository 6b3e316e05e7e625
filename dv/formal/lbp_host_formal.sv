// ============================================================================
// lbp_host_formal.sv : formal harness for lbp_host
// ============================================================================

module lbp_host_formal (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_araddr,
    s_axil_awvalid,
    s_axil_wvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_rready,
    ldr_busy,
    ldr_done,
    ldr_error,
    ldr_error_kind,
    ctx_shadow_valid,
    ctx_active_valid,
    ctx_swap_done,
    ing_win_complete,
    ing_win_age,
    ing_in_stall,
    ing_backlog,
    sch_hold_cycle,
    cmt_win_done,
    cmt_win_converged,
    cmt_win_failed,
    cmt_win_legs,
    cmt_win_iters,
    cmt_win_osd,
    cmt_job_done,
    cmt_job_error,
    cmt_job_err_code,
    m_res_tvalid,
    m_res_tready
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int FAIR_LIMIT = 3;

  input logic clk;
  input logic rst_n;
  input logic [LBP_REG_ADDR_W-1:0] s_axil_awaddr;
  input logic [LBP_REG_ADDR_W-1:0] s_axil_araddr;
  input logic s_axil_awvalid;
  input logic s_axil_wvalid;
  input logic [31:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_bready;
  input logic s_axil_arvalid;
  input logic s_axil_rready;
  input logic ldr_busy;
  input logic ldr_done;
  input logic ldr_error;
  input logic [LBP_LDERR_W-1:0] ldr_error_kind;
  input logic ctx_shadow_valid;
  input logic ctx_active_valid;
  input logic ctx_swap_done;
  input logic ing_win_complete;
  input logic [31:0] ing_win_age;
  input logic ing_in_stall;
  input logic [6:0] ing_backlog;
  input logic sch_hold_cycle;
  input logic cmt_win_done;
  input logic cmt_win_converged;
  input logic cmt_win_failed;
  input logic [LBP_LEG_W-1:0] cmt_win_legs;
  input logic [LBP_ITER_CNT_W-1:0] cmt_win_iters;
  input logic [LBP_OSD_CODE_W-1:0] cmt_win_osd;
  input logic cmt_job_done;
  input logic cmt_job_error;
  input logic [LBP_ERR_CODE_W-1:0] cmt_job_err_code;
  input logic m_res_tvalid;
  input logic m_res_tready;

  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
  logic host_job_start;
  logic [15:0] host_job_id;
  logic [15:0] host_job_windows;
  logic [31:0] host_job_seed;
  logic host_job_dump;
  logic [LBP_NORM_A_W-1:0] host_cfg_norm_a;
  logic [LBP_NORM_B_W-1:0] host_cfg_norm_b;
  logic host_cfg_flooding;
  logic [LBP_LEG_W-1:0] host_cfg_legs;
  logic [LBP_LEG_W-1:0] host_cfg_sol_target;
  logic [LBP_GAMMA_W-1:0] host_cfg_gamma_min;
  logic [LBP_GAMMA_W-1:0] host_cfg_gamma_max;
  logic [LBP_MAX_LEGS*LBP_CAP_W-1:0] host_cfg_caps;
  logic host_cfg_osd_enable;
  logic host_cfg_osd_radius2;
  logic [LBP_OSD_ORDER_W-1:0] host_cfg_osd_order;
  logic [LBP_DEC_OSD_UNSAT_W-1:0] host_cfg_osd_max_unsat;
  logic host_load_start;
  logic [31:0] host_load_addr;
  logic [19:0] host_load_words;
  logic host_swap_pending;
  logic host_job_running;

  lbp_host dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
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
      .ing_win_complete   (ing_win_complete),
      .ing_win_age        (ing_win_age),
      .ing_in_stall       (ing_in_stall),
      .ing_backlog        (ing_backlog),
      .sch_hold_cycle     (sch_hold_cycle),
      .cmt_win_done       (cmt_win_done),
      .cmt_win_converged  (cmt_win_converged),
      .cmt_win_failed     (cmt_win_failed),
      .cmt_win_legs       (cmt_win_legs),
      .cmt_win_iters      (cmt_win_iters),
      .cmt_win_osd        (cmt_win_osd),
      .cmt_job_done       (cmt_job_done),
      .cmt_job_error      (cmt_job_error),
      .cmt_job_err_code   (cmt_job_err_code),
      .m_res_tvalid       (m_res_tvalid),
      .m_res_tready       (m_res_tready)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // AXI4-Lite master: VALID and payload held until READY
  logic aw_wait = 1'b0;
  logic w_wait = 1'b0;
  logic ar_wait = 1'b0;
  logic [LBP_REG_ADDR_W-1:0] aw_last;
  logic [35:0] w_last;
  logic [LBP_REG_ADDR_W-1:0] ar_last;

  always @(posedge clk) begin
    aw_wait <= rst_n && s_axil_awvalid && !s_axil_awready;
    w_wait  <= rst_n && s_axil_wvalid && !s_axil_wready;
    ar_wait <= rst_n && s_axil_arvalid && !s_axil_arready;
    aw_last <= s_axil_awaddr;
    w_last  <= {s_axil_wstrb, s_axil_wdata};
    ar_last <= s_axil_araddr;
  end

  always @(*) begin
    if (aw_wait) assume (s_axil_awvalid && s_axil_awaddr == aw_last);
    if (w_wait) assume (s_axil_wvalid && {s_axil_wstrb, s_axil_wdata} == w_last);
    if (ar_wait) assume (s_axil_arvalid && s_axil_araddr == ar_last);
  end

  // Master fairness: BREADY and RREADY are never low for more than FAIR_LIMIT
  // cycles in a row
  logic [1:0] b_low = '0;
  logic [1:0] r_low = '0;

  always @(posedge clk) begin
    b_low <= s_axil_bready ? 2'd0 : b_low + 2'd1;
    r_low <= s_axil_rready ? 2'd0 : r_low + 2'd1;
  end

  always @(*) begin
    assume (b_low < FAIR_LIMIT || s_axil_bready);
    assume (r_low < FAIR_LIMIT || s_axil_rready);
  end

  // Open requests
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [1:0] aw_open = '0;
  logic [1:0] w_open = '0;
  logic [1:0] ar_open = '0;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + 2'(aw_fire) - 2'(b_fire);
      w_open  <= w_open + 2'(w_fire) - 2'(b_fire);
      ar_open <= ar_open + 2'(ar_fire) - 2'(r_fire);
    end
  end

  // Slave outputs one cycle back
  logic b_wait = 1'b0;
  logic r_wait = 1'b0;
  logic [31:0] r_data_last;
  logic [2:0] b_late = '0;
  logic [2:0] r_late = '0;
  logic [2:0] ar_late = '0;

  always @(posedge clk) begin
    b_wait      <= rst_n && s_axil_bvalid && !s_axil_bready;
    r_wait      <= rst_n && s_axil_rvalid && !s_axil_rready;
    r_data_last <= s_axil_rdata;
    b_late      <= (rst_n && aw_open != 0 && w_open != 0 && !b_fire) ? b_late + 3'd1 : 3'd0;
    r_late      <= (rst_n && ar_open != 0 && !r_fire) ? r_late + 3'd1 : 3'd0;
    ar_late     <= (rst_n && s_axil_arvalid && !s_axil_arready) ? ar_late + 3'd1 : 3'd0;
  end

  // Properties: AXI4-Lite slave
  always @(posedge clk) begin
    if (rst_n) begin
      if (b_wait) p_b_hold : assert (s_axil_bvalid && s_axil_bresp == 2'b00);
      if (r_wait) p_r_hold : assert (s_axil_rvalid && s_axil_rdata == r_data_last);
      p_one_aw : assert (aw_open <= 1);
      p_one_w : assert (w_open <= 1);
      p_one_ar : assert (ar_open <= 1);
      if (s_axil_bvalid) p_b_after_both : assert (aw_open == 1 && w_open == 1);
      p_r_after_ar : assert (ar_open == 2'(s_axil_rvalid));
      p_aw_held : assert (aw_open == 2'(dut.u_axil.wr_addr_full_q || dut.u_axil.wr_resp_q));
      p_w_held : assert (w_open == 2'(dut.u_axil.wr_data_full_q || dut.u_axil.wr_resp_q));
      p_resp_alone : assert (!dut.u_axil.wr_resp_q || !(dut.u_axil.wr_addr_full_q || dut.u_axil.wr_data_full_q));
      p_b_bound : assert (b_late <= FAIR_LIMIT + 1 && b_late <= 3'(b_low) + 3'd1);
      p_r_bound : assert (r_late <= FAIR_LIMIT && r_late <= 3'(r_low));
      p_ar_bound : assert (ar_late <= FAIR_LIMIT + 1);
      if (s_axil_arvalid && !s_axil_arready) p_ar_wait_rready : assert (ar_late <= 3'(r_low));
    end
  end

  // Job queue reference: descriptors in push order
  localparam int DESC_W = 65;
  localparam int QUEUE_DEPTH = LBP_QUEUE_DEPTH;

  logic [DESC_W-1:0] model_desc[QUEUE_DEPTH];
  logic [1:0] model_head;
  logic [2:0] model_count;
  logic [DESC_W-1:0] expected_desc;
  logic popped = 1'b0;
  logic queue_push;
  logic queue_pop;

  assign queue_push = dut.queue_in_valid && dut.queue_in_ready;
  assign queue_pop  = dut.queue_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_head  <= '0;
      model_count <= '0;
      popped      <= 1'b0;
    end else begin
      if (queue_push) model_desc[2'(model_head + model_count[1:0])] <= dut.queue_in_data;
      if (queue_pop) model_head <= model_head + 2'd1;
      model_count <= model_count + 3'(queue_push) - 3'(queue_pop);
      popped <= queue_pop;
      expected_desc <= model_desc[model_head];
    end
  end

  // Properties: every pushed descriptor starts one job, in push order
  always @(posedge clk) begin
    if (rst_n) begin
      p_queue_count : assert (model_count <= QUEUE_DEPTH && model_count == dut.queue_count);
      if (model_count != 0) begin
        p_queue_head : assert (dut.queue_out_data == model_desc[model_head]);
      end
      p_start_once : assert (host_job_start == popped);
      if (host_job_start) begin
        p_start_desc : assert ({host_job_dump, host_job_seed, host_job_windows, host_job_id} ==
                               expected_desc);
      end
    end
  end

  // DEC_OSD as it stood when the job left the queue, held to the legal
  // ranges, and legal settings at every time
  logic [LBP_DEC_OSD_UNSAT_W+LBP_OSD_ORDER_W+1:0] osd_expected;
  logic [LBP_OSD_ORDER_W-1:0] osd_order_raw;
  logic [LBP_DEC_OSD_UNSAT_W-1:0] osd_unsat_raw;

  assign osd_order_raw = dut.reg_dec_osd_q[LBP_DEC_OSD_ORDER_LSB+:LBP_OSD_ORDER_W];
  assign osd_unsat_raw = dut.reg_dec_osd_q[LBP_DEC_OSD_UNSAT_LSB+:LBP_DEC_OSD_UNSAT_W];

  always @(posedge clk) begin
    if (queue_pop) begin
      osd_expected <= {
        dut.reg_dec_osd_q[LBP_DEC_OSD_ENABLE],
        dut.reg_dec_osd_q[LBP_DEC_OSD_RADIUS_M1],
        (osd_order_raw > 5'd16) ? 5'd16 : osd_order_raw,
        (osd_unsat_raw == 7'd0) ? 7'd1 : (osd_unsat_raw > 7'd64) ? 7'd64 : osd_unsat_raw
      };
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_osd_legal : assert (host_cfg_osd_order <= 5'd16 && host_cfg_osd_max_unsat >= 7'd1 &&
                            host_cfg_osd_max_unsat <= 7'd64);
      if (host_job_start) begin
        p_osd_latch : assert ({host_cfg_osd_enable, host_cfg_osd_radius2, host_cfg_osd_order,
                               host_cfg_osd_max_unsat} == osd_expected);
      end
    end
  end

  // Invariants that close the induction: the queue storage holds the model
  always @(posedge clk) begin
    if (rst_n) begin
      p_queue_ptrs : assert (dut.u_job_queue.fifo_wr_ptr_q ==
                             2'(dut.u_job_queue.fifo_rd_ptr_q + model_count[1:0]));
      p_queue_flags : assert (dut.u_job_queue.fifo_full_q == (model_count == QUEUE_DEPTH) &&
                              dut.u_job_queue.fifo_valid_q == (model_count != 0));
    end
  end

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
    always @(posedge clk) begin
      if (rst_n && slot < model_count) begin
        p_queue_slot : assert (dut.u_job_queue.g_flops.fifo_mem[2'(dut.u_job_queue.fifo_rd_ptr_q + slot)] ==
                               model_desc[2'(model_head + slot)]);
      end
    end
  end

endmodule
