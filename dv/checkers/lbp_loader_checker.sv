// ============================================================================
// lbp_loader_checker.sv : bound assertions for lbp_loader
// ============================================================================

module lbp_loader_checker #(
    parameter int LDERR_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               m_axi_arvalid,
    input logic               m_axi_arready,
    input logic [       31:0] m_axi_araddr,
    input logic [        7:0] m_axi_arlen,
    input logic [        2:0] m_axi_arsize,
    input logic [        1:0] m_axi_arburst,
    input logic [        3:0] m_axi_arid,
    input logic               m_axi_rvalid,
    input logic               m_axi_rready,
    input logic [        1:0] m_axi_rresp,
    input logic               m_axi_rlast,
    input logic [        3:0] m_axi_rid,
    input logic               host_load_start,
    input logic               ldr_busy,
    input logic               ldr_done,
    input logic               ldr_error,
    input logic [LDERR_W-1:0] ldr_error_kind,
    input logic               ldr_shadow_inval,
    input logic               ldr_shadow_set,
    input logic               ldr_geom_wr,
    input logic               ldr_desc_wr,
    input logic               ldr_seg_wr,
    input logic               ldr_prior_wr,
    input logic               ldr_obs_wr,
    input logic [        6:0] ldr_obs_pos
);

  localparam int OUTSTANDING_MAX = 4;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 8;
  localparam int FAIR_LIMIT = 3;

  int outstanding;
  logic ar_fire;
  logic burst_end;

  // A beat taken while no burst is outstanding is a stray beat, which the
  // loader drops, so its RLAST ends no burst
  assign ar_fire   = m_axi_arvalid && m_axi_arready;
  assign burst_end = m_axi_rvalid && m_axi_rready && m_axi_rlast && outstanding != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(ar_fire) - int'(burst_end);
    end
  end

  // The internal reset can start low at power-on without a falling edge,
  // and then the flops reset only at the first clock edge, so that edge is
  // not checked
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_reset_quiet : assert property (@(posedge clk) reset_seen && !rst_n |->
      !m_axi_arvalid && !m_axi_rready && !ldr_busy && !ldr_done && !ldr_error &&
      !ldr_shadow_set);

  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({m_axi_arvalid, m_axi_rready, ldr_busy, ldr_done, ldr_error, ldr_shadow_inval,
                   ldr_shadow_set, ldr_geom_wr, ldr_desc_wr, ldr_seg_wr, ldr_prior_wr, ldr_obs_wr}));

  // --------------------------------------------------------------------------
  // Read address channel
  // --------------------------------------------------------------------------
  a_ar_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid}));
  a_ar_fixed : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 && m_axi_arid == 4'd0 &&
      m_axi_araddr[2:0] == 3'd0);
  a_ar_page : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES);
  a_ar_busy : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(m_axi_arvalid) |-> ldr_busy);
  a_outstanding : assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= OUTSTANDING_MAX);

  // Address wait under a fair memory. The formal proof assumes ARREADY is
  // never low for more than FAIR_LIMIT cycles in a row, and the testbench
  // memory may stall longer, so the bound is claimed only for a request in
  // whose wait every ARREADY-low run stayed within FAIR_LIMIT. The age runs
  // from the first cycle of ARVALID to the handshake, so a request that is
  // withdrawn keeps ageing while ARREADY is high.
  int ar_low;
  int ar_age;
  int ar_low_peak;
  logic ar_waiting;
  logic ar_fair;

  assign ar_waiting = (m_axi_arvalid || ar_age != 0) && !ar_fire;
  assign ar_fair    = ar_low_peak <= FAIR_LIMIT && ar_low <= FAIR_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_low      <= 0;
      ar_age      <= 0;
      ar_low_peak <= 0;
    end else begin
      ar_low      <= m_axi_arready ? 0 : ar_low + 1;
      ar_age      <= ar_waiting ? ar_age + 1 : 0;
      ar_low_peak <= ar_waiting ? ((ar_low > ar_low_peak) ? ar_low : ar_low_peak) : 0;
    end
  end

  a_ar_bound : assert property (@(posedge clk) disable iff (!rst_n)
      ar_fair |-> ar_age <= ar_low && ar_age <= FAIR_LIMIT);

  // Read data comes only for requested bursts, in order with ID 0, and
  // stray beats only while no load runs
  a_r_requested : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> outstanding > 0 || !ldr_busy);
  a_r_id : assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rid == 4'd0);
  a_r_resp_known : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> !$isunknown(m_axi_rresp));

  // Every beat is taken in the cycle it is offered
  a_r_ready : assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready);

  // --------------------------------------------------------------------------
  // Load sequence
  // --------------------------------------------------------------------------
  a_start_idle : assert property (@(posedge clk) disable iff (!rst_n)
      host_load_start |-> !ldr_busy);
  a_start_inval : assert property (@(posedge clk) disable iff (!rst_n)
      host_load_start |=> ldr_shadow_inval && ldr_busy);
  a_end_one : assert property (@(posedge clk) disable iff (!rst_n) !(ldr_done && ldr_error));
  a_set_done : assert property (@(posedge clk) disable iff (!rst_n) ldr_shadow_set == ldr_done);
  a_error_kind : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_error |-> ldr_error_kind != '0);
  a_end_drained : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_done || ldr_error |-> outstanding == 0 && !m_axi_arvalid);
  a_busy_end : assert property (@(posedge clk) disable iff (!rst_n)
      $fell(ldr_busy) |-> ldr_done || ldr_error);
  a_end_busy : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_done || ldr_error |-> $past(ldr_busy) && !ldr_busy);
  a_write_busy : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_geom_wr || ldr_desc_wr || ldr_seg_wr || ldr_prior_wr || ldr_obs_wr |-> ldr_busy);

  // Shadow writes fall strictly between the inval that opens a load and the
  // set or error that closes it
  logic load_open;
  logic shadow_write;

  assign shadow_write = ldr_geom_wr || ldr_desc_wr || ldr_seg_wr || ldr_prior_wr || ldr_obs_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open <= 1'b0;
    end else if (ldr_shadow_set || ldr_error) begin
      load_open <= 1'b0;
    end else if (ldr_shadow_inval) begin
      load_open <= 1'b1;
    end
  end

  a_write_in_load : assert property (@(posedge clk) disable iff (!rst_n)
      shadow_write |-> load_open && !ldr_shadow_inval && !ldr_shadow_set);
  a_set_in_load : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_shadow_set |-> load_open);
  a_obs_pos : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_obs_wr |-> ldr_obs_pos <= 7'd64);

  // Cover points
  c_full_burst : cover property (@(posedge clk) disable iff (!rst_n)
      ar_fire && m_axi_arlen == 8'd255);
  c_page_split : cover property (@(posedge clk) disable iff (!rst_n)
      ar_fire && int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES == PAGE_BYTES &&
      m_axi_arlen != 8'd255);
  c_ar_wait_fair : cover property (@(posedge clk) disable iff (!rst_n)
      ar_fire && ar_age >= 1 && ar_fair);
  c_four_outstanding : cover property (@(posedge clk) disable iff (!rst_n)
      outstanding == OUTSTANDING_MAX);
  c_rresp_error : cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

endmodule
