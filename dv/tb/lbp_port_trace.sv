// ============================================================================
// lbp_port_trace.sv : per-cycle trace of the lbp_top ports
// ============================================================================

module lbp_port_trace (
    input logic        clk,
    input logic [63:0] cycle,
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
    input logic        irq
);

  localparam string HEADER = {
    "# cycle rst_n",
    " s_syn_tvalid s_syn_tready s_syn_tdata s_syn_tuser s_syn_tlast",
    " m_res_tvalid m_res_tready m_res_tdata m_res_tlast",
    " s_axil_awvalid s_axil_awready s_axil_awaddr s_axil_wvalid s_axil_wready s_axil_wdata",
    " s_axil_wstrb s_axil_bvalid s_axil_bready s_axil_bresp s_axil_arvalid s_axil_arready",
    " s_axil_araddr s_axil_rvalid s_axil_rready s_axil_rdata s_axil_rresp",
    " m_axi_arvalid m_axi_arready m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst",
    " m_axi_arid m_axi_rvalid m_axi_rready m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rid",
    " irq"
  };

  int    file = 0;
  string sampled;
  string written;

  initial begin
    string name;
    if ($value$plusargs("port_trace=%s", name)) begin
      file = $fopen(name, "w");
      if (file == 0) lbp_tb_pkg::fail($sformatf("port trace: cannot open %s", name));
      else $fdisplay(file, HEADER);
    end
  end

  // Ports are sampled at the falling edge, once every driver of the
  // testbench has settled, and written with the cycle of the next rising
  // edge, at which the block takes the same values.
  always @(negedge clk) begin
    if (file != 0) begin
      sampled <= $sformatf(
          {"%h", {40{" %h"}}},
          rst_n, s_syn_tvalid, s_syn_tready, s_syn_tdata, s_syn_tuser, s_syn_tlast, m_res_tvalid,
          m_res_tready, m_res_tdata, m_res_tlast, s_axil_awvalid, s_axil_awready, s_axil_awaddr,
          s_axil_wvalid, s_axil_wready, s_axil_wdata, s_axil_wstrb, s_axil_bvalid, s_axil_bready,
          s_axil_bresp, s_axil_arvalid, s_axil_arready, s_axil_araddr, s_axil_rvalid,
          s_axil_rready, s_axil_rdata, s_axil_rresp, m_axi_arvalid, m_axi_arready, m_axi_araddr,
          m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_rvalid, m_axi_rready,
          m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rid, irq);
    end
  end

  // One line for each cycle in which a value changed
  always @(posedge clk) begin
    if (file != 0 && sampled.len() != 0 && sampled != written) begin
      $fdisplay(file, "%0d %s", cycle, sampled);
      written <= sampled;
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule
