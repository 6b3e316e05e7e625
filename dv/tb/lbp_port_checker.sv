// ============================================================================
// lbp_port_checker.sv : protocol assertions on the lbp_top ports
// ============================================================================

module lbp_port_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_syn_tvalid,
    input logic        s_syn_tready,
    input logic [63:0] s_syn_tdata,
    input logic        s_syn_tuser,
    input logic        s_syn_tlast,
    input logic        m_res_tvalid,
    input logic        m_res_tready,
    input logic [63:0] m_res_tdata,
    input logic        m_res_tlast,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic [ 3:0] m_axi_arid,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [63:0] m_axi_rdata,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rlast,
    input logic [ 3:0] m_axi_rid,
    input logic        irq,
    input logic        load_busy
);

  localparam int         MAX_BURSTS   = 4;
  localparam int         PAGE_BYTES   = 4096;
  localparam int         BEAT_BYTES   = 8;
  localparam int         SYNC_CYCLES  = 2;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] BURST_INCR   = 2'b01;
  localparam logic [1:0] RESP_OKAY    = 2'b00;

  // --------------------------------------------------------------------------
  // Reset window
  // --------------------------------------------------------------------------
  // Edges sampled with rst_n high since it last fell. The block may not
  // accept or offer a transfer while rst_n is low or at the first
  // SYNC_CYCLES such edges.
  //
  // Two-state simulation starts the internal reset from a random value, and
  // when that value is already low there is no falling edge to reset the
  // block. The first edge of the power-on reset is therefore not checked.
  int   release_edges;
  bit   reset_seen;
  logic reset_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < SYNC_CYCLES) release_edges <= release_edges + 1;
  end

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign reset_window = !rst_n || release_edges < SYNC_CYCLES;

  a_quiet_in_reset : assert property (@(posedge clk)
      reset_seen && reset_window |-> !(s_syn_tready || s_axil_awready || s_axil_wready ||
                                       s_axil_arready || m_axi_rready || m_res_tvalid ||
                                       s_axil_bvalid || s_axil_rvalid || m_axi_arvalid || irq))
  else $error("lbp_top offers or accepts a transfer, or raises irq, within %0d cycles of reset",
              SYNC_CYCLES);

  // --------------------------------------------------------------------------
  // First transfers after reset
  // --------------------------------------------------------------------------
  // A transfer offered at the first edge after rst_n rises must be accepted
  // once the ready rises, at most four cycles after the release, plus
  // FIRST_ACCESS_SLACK cycles of ordinary slave latency. An empty ring keeps
  // s_syn_tready high, so it has no slack.
  localparam int RESET_READY_EDGES  = 4;
  localparam int FIRST_ACCESS_SLACK = 3;

  int  edges_since_release;
  bit  first_offered[4];
  bit  first_accepted[4];
  logic [3:0] offered_now;
  logic [3:0] accepted_now;

  assign offered_now  = {s_syn_tvalid, s_axil_awvalid, s_axil_wvalid, s_axil_arvalid};
  assign accepted_now = {s_syn_tvalid && s_syn_tready, s_axil_awvalid && s_axil_awready,
                         s_axil_wvalid && s_axil_wready, s_axil_arvalid && s_axil_arready};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= 0;
      for (int index = 0; index < 4; index++) begin
        first_offered[index]  <= 1'b0;
        first_accepted[index] <= 1'b0;
      end
    end else begin
      edges_since_release <= edges_since_release + 1;
      for (int index = 0; index < 4; index++) begin
        if (edges_since_release == 0) first_offered[index] <= offered_now[3-index];
        if (accepted_now[3-index] && !first_accepted[index]) begin
          first_accepted[index] <= 1'b1;
          if (reset_seen && (edges_since_release == 0 || first_offered[index])) begin
            $display("port checker: first transfer after reset on channel %0d accepted at edge %0d",
                     index, edges_since_release + 1);
          end
        end
      end
    end
  end

  for (genvar index = 0; index < 4; index++) begin : g_first_access
    localparam int LIMIT = (index == 0) ? RESET_READY_EDGES : RESET_READY_EDGES + FIRST_ACCESS_SLACK;
    a_first_access : assert property (@(posedge clk) disable iff (!rst_n)
        reset_seen && first_offered[index] && !first_accepted[index] && !accepted_now[3-index] |->
            edges_since_release < LIMIT)
    else $error("transfer offered in the first cycle after reset (channel %0d: syndrome, AW, W, AR) not accepted within %0d cycles",
                index, LIMIT);
  end

  // --------------------------------------------------------------------------
  // Outstanding transfers
  // --------------------------------------------------------------------------
  logic aw_accept;
  logic w_accept;
  logic b_accept;
  logic lite_ar_accept;
  logic lite_r_accept;
  logic ar_accept;
  logic r_accept;
  logic burst_end;

  assign aw_accept      = s_axil_awvalid && s_axil_awready;
  assign w_accept       = s_axil_wvalid && s_axil_wready;
  assign b_accept       = s_axil_bvalid && s_axil_bready;
  assign lite_ar_accept = s_axil_arvalid && s_axil_arready;
  assign lite_r_accept  = s_axil_rvalid && s_axil_rready;
  assign ar_accept      = m_axi_arvalid && m_axi_arready;
  assign r_accept       = m_axi_rvalid && m_axi_rready;

  int aw_open;
  int w_open;
  int lite_ar_open;
  int bursts_open;
  int beats_left[$];

  // A beat taken while no burst is open is a stray beat, and its RLAST ends
  // no burst
  assign burst_end = r_accept && m_axi_rlast && bursts_open != 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open      <= 0;
      w_open       <= 0;
      lite_ar_open <= 0;
      bursts_open  <= 0;
    end else begin
      aw_open      <= aw_open + int'(aw_accept) - int'(b_accept);
      w_open       <= w_open + int'(w_accept) - int'(b_accept);
      lite_ar_open <= lite_ar_open + int'(lite_ar_accept) - int'(lite_r_accept);
      bursts_open  <= bursts_open + int'(ar_accept) - int'(burst_end);
    end
  end

  // Beats left in each accepted burst, oldest first
  initial begin : p_bursts
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        beats_left.delete();
      end else begin
        if (r_accept && beats_left.size() != 0) begin
          a_r_last : assert (m_axi_rlast == (beats_left[0] == 1))
          else $error("AXI4 RLAST %0d with %0d beats left in the burst", m_axi_rlast,
                      beats_left[0]);
          if (beats_left[0] == 1) void'(beats_left.pop_front());
          else beats_left[0] = beats_left[0] - 1;
        end
        if (ar_accept) beats_left.push_back(int'(m_axi_arlen) + 1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Syndrome stream (testbench master)
  // --------------------------------------------------------------------------
  a_syn_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_syn_tvalid && !s_syn_tready |=> s_syn_tvalid)
  else $error("s_syn_tvalid dropped before s_syn_tready");
  a_syn_stable : assert property (@(posedge clk) disable iff (!rst_n)
      s_syn_tvalid && !s_syn_tready |=> $stable({s_syn_tdata, s_syn_tuser, s_syn_tlast}))
  else $error("syndrome beat changed while waiting for s_syn_tready");

  // --------------------------------------------------------------------------
  // Result stream (block master)
  // --------------------------------------------------------------------------
  a_res_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && !m_res_tready |=> m_res_tvalid)
  else $error("m_res_tvalid dropped before m_res_tready");
  a_res_stable : assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && !m_res_tready |=> $stable({m_res_tdata, m_res_tlast}))
  else $error("result beat changed while waiting for m_res_tready");

  // --------------------------------------------------------------------------
  // AXI4-Lite requests (testbench master)
  // --------------------------------------------------------------------------
  a_aw_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("AXI4-Lite AW changed before AWREADY");
  a_w_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}))
  else $error("AXI4-Lite W changed before WREADY");
  a_lite_ar_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("AXI4-Lite AR changed before ARREADY");

  // --------------------------------------------------------------------------
  // AXI4-Lite responses (block slave)
  // --------------------------------------------------------------------------
  a_b_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("AXI4-Lite B changed before BREADY");
  a_lite_r_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}))
  else $error("AXI4-Lite R changed before RREADY");
  a_b_after_request : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_open > 0 && w_open > 0)
  else $error("AXI4-Lite BVALID before both AW and W were accepted");
  a_lite_r_after_request : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> lite_ar_open > 0)
  else $error("AXI4-Lite RVALID without an accepted read address");
  a_bresp_okay : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == RESP_OKAY)
  else $error("AXI4-Lite BRESP is not OKAY");
  a_lite_rresp_okay : assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == RESP_OKAY)
  else $error("AXI4-Lite RRESP is not OKAY");

  // --------------------------------------------------------------------------
  // AXI4 read address (block master)
  // --------------------------------------------------------------------------
  a_ar_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
          $stable({m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid}))
  else $error("AXI4 AR changed before ARREADY");
  a_ar_size : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == SIZE_8_BYTES)
  else $error("AXI4 ARSIZE %0d, must be 3", m_axi_arsize);
  a_ar_burst : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arburst == BURST_INCR)
  else $error("AXI4 ARBURST %0d, must be INCR", m_axi_arburst);
  a_ar_id : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == 4'd0)
  else $error("AXI4 ARID %0d, must be 0", m_axi_arid);
  a_ar_aligned : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_araddr[2:0] == 3'd0)
  else $error("AXI4 ARADDR %08h not 8-byte aligned", m_axi_araddr);
  a_ar_page : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |->
          int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("AXI4 burst at %08h of %0d beats crosses a 4 KB boundary", m_axi_araddr,
              int'(m_axi_arlen) + 1);
  a_ar_outstanding : assert property (@(posedge clk) disable iff (!rst_n)
      ar_accept |-> bursts_open - int'(burst_end) < MAX_BURSTS)
  else $error("AXI4 read master has more than %0d bursts outstanding", MAX_BURSTS);

  // --------------------------------------------------------------------------
  // AXI4 read data (testbench slave)
  // --------------------------------------------------------------------------
  a_r_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
          $stable({m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rid}))
  else $error("AXI4 R changed before RREADY");
  // The ports do not show whether a load runs, so load_busy is the loader's
  // busy flag, the one internal net that this checker reads
  a_r_after_request : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> bursts_open > 0 || !load_busy)
  else $error("AXI4 RVALID without an outstanding burst while a load runs");
  a_r_id : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rid == 4'd0)
  else $error("AXI4 RID %0d, must be 0", m_axi_rid);

endmodule
