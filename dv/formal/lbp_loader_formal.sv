// ============================================================================
// lbp_loader_formal.sv : formal harness for lbp_loader
// ============================================================================

module lbp_loader_formal (
    clk,
    rst_n,
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rdata,
    m_axi_rresp,
    stray_last,
    host_load_start,
    host_load_addr,
    host_load_words
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int FAIR_LIMIT = 3;

  input logic clk;
  input logic rst_n;
  input logic m_axi_arready;
  input logic m_axi_rvalid;
  input logic [63:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic stray_last;
  input logic host_load_start;
  input logic [31:0] host_load_addr;
  input logic [19:0] host_load_words;

  logic m_axi_arvalid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arid;
  logic m_axi_rready;
  logic m_axi_rlast;
  logic ldr_busy;
  logic ldr_done;
  logic ldr_error;
  logic [LBP_LDERR_W-1:0] ldr_error_kind;
  logic ldr_shadow_inval;
  logic ldr_shadow_set;
  logic ldr_geom_wr;
  logic [10:0] ldr_geom_r_d;
  logic [7:0] ldr_geom_w;
  logic [7:0] ldr_geom_c;
  logic [8:0] ldr_geom_l_it;
  logic [8:0] ldr_geom_l_cm;
  logic ldr_desc_wr;
  logic [LBP_SEG_ADDR_W-1:0] ldr_desc_addr;
  logic [LBP_DESC_W-1:0] ldr_desc_data;
  logic ldr_seg_wr;
  logic [LBP_SEG_ADDR_W-1:0] ldr_seg_addr;
  logic [LBP_LANE_W-1:0] ldr_seg_lane;
  logic [LBP_SEG_W-1:0] ldr_seg_data;
  logic ldr_prior_wr;
  logic [LBP_SWEEP_W-1:0] ldr_prior_step;
  logic [511:0] ldr_prior_data;
  logic ldr_obs_wr;
  logic [LBP_SWEEP_W-1:0] ldr_obs_step;
  logic [6:0] ldr_obs_pos;
  logic [63:0] ldr_obs_data;

  lbp_loader dut (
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
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rid       (4'd0),
      .host_load_start (host_load_start),
      .host_load_addr  (host_load_addr),
      .host_load_words (host_load_words),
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

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Host starts a load only when the loader is idle
  always @(*) if (host_load_start) assume (!ldr_busy);

  // Memory: bursts in order, LEN + 1 beats each, at most four outstanding.
  // While no load runs it may also send stray beats with any RLAST, which
  // belong to no burst.
  logic [2:0] outstanding = '0;
  logic [7:0] burst_len[4];
  logic [1:0] burst_head = '0;
  logic [7:0] beat = '0;
  logic       ar_fire;
  logic       r_fire;
  logic       r_stray;
  logic       r_last;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign r_stray = outstanding == 0;
  assign r_last  = beat == burst_len[burst_head];
  assign m_axi_rlast = r_stray ? stray_last : r_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      burst_head  <= '0;
      beat        <= '0;
    end else begin
      if (ar_fire) burst_len[2'(burst_head + outstanding[1:0])] <= m_axi_arlen;
      if (r_fire && !r_stray) begin
        beat <= r_last ? 8'd0 : beat + 8'd1;
        if (r_last) burst_head <= burst_head + 2'd1;
      end
      outstanding <= outstanding + 3'(ar_fire) - 3'(r_fire && !r_stray && r_last);
    end
  end

  always @(*) if (m_axi_rvalid) assume (!r_stray || !ldr_busy);

  // Memory fairness: ARREADY is never low for more than FAIR_LIMIT cycles in a
  // row
  logic [1:0] ar_low = '0;

  always @(posedge clk) ar_low <= m_axi_arready ? 2'd0 : ar_low + 2'd1;

  always @(*) assume (ar_low < FAIR_LIMIT || m_axi_arready);

  // Load window: from the cycle after the inval to the set
  logic loading = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || ldr_shadow_set || ldr_error) loading <= 1'b0;
    else if (ldr_shadow_inval) loading <= 1'b1;
  end

  logic [6:0] past_obs_pos;

  always @(posedge clk) past_obs_pos <= dut.ps_obs_pos_q;

  // Address channel one cycle back
  logic        ar_wait = 1'b0;
  logic [44:0] ar_last;
  logic [ 2:0] ar_wait_cycles = '0;

  always @(posedge clk) begin
    ar_wait        <= rst_n && m_axi_arvalid && !m_axi_arready;
    ar_last        <= {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst};
    ar_wait_cycles <= (rst_n && m_axi_arvalid && !m_axi_arready) ? ar_wait_cycles + 3'd1 : 3'd0;
  end

  // Properties: AXI read master
  always @(posedge clk) begin
    if (rst_n) begin
      if (ar_wait) begin
        p_ar_hold : assert (m_axi_arvalid &&
                            {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst} == ar_last);
      end
      if (m_axi_arvalid) begin
        p_ar_fixed : assert (m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 &&
                             m_axi_arid == 4'd0 && m_axi_araddr[2:0] == 3'd0);
        p_ar_page : assert ({1'b0, m_axi_araddr[11:0]} + {2'b0, m_axi_arlen, 3'b0} + 13'd8 <= 13'd4096);
        p_ar_busy : assert (ldr_busy);
      end
      p_ar_bound : assert (ar_wait_cycles <= FAIR_LIMIT && ar_wait_cycles <= 3'(ar_low));
      p_outstanding : assert ({1'b0, outstanding} + 4'(m_axi_arvalid) <= 4'd4 && outstanding == dut.ar_outstanding_q);
      p_r_ready : assert (!started || m_axi_rready);
    end
  end

  // Invariants that close the induction
  always @(posedge clk) begin
    if (rst_n) begin
      p_parse_pos : assert (dut.ps_obs_pos_q <= 7'd64);
      if (ldr_obs_wr) p_obs_pos_copy : assert (ldr_obs_pos == past_obs_pos);
    end
  end

  // Properties: shadow writes only inside the load window
  always @(posedge clk) begin
    if (rst_n) begin
      if (ldr_geom_wr || ldr_desc_wr || ldr_seg_wr || ldr_prior_wr || ldr_obs_wr) begin
        p_write_in_load : assert (loading && !ldr_shadow_inval && !ldr_shadow_set);
      end
      if (ldr_shadow_set) p_set_in_load : assert (loading);
      p_busy_load : assert (ldr_busy == ((loading && !ldr_shadow_set && !ldr_error) || ldr_shadow_inval));
      p_inval_idle : assert (!ldr_shadow_inval || !loading);
      p_end_one : assert (!(ldr_done && ldr_error) && ldr_done == ldr_shadow_set);
      if (ldr_obs_wr) p_obs_pos : assert (ldr_obs_pos <= 7'd64);
    end
  end

endmodule
