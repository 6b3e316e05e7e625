// ============================================================================
// tb_gls_reset.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module tb_gls_reset;

  localparam integer HALF_PERIOD = 1111;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 4;
  localparam integer CONTROLS = 14;

  // --------------------------------------------------------------------------
  // Clock and ports
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  wire        s_syn_tready;
  wire        m_res_tvalid;
  wire [63:0] m_res_tdata;
  wire        m_res_tlast;
  wire        s_axil_awready;
  wire        s_axil_wready;
  wire        s_axil_bvalid;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_arready;
  wire        s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        m_axi_arvalid;
  wire [31:0] m_axi_araddr;
  wire [ 7:0] m_axi_arlen;
  wire [ 2:0] m_axi_arsize;
  wire [ 1:0] m_axi_arburst;
  wire [ 3:0] m_axi_arid;
  wire        m_axi_rready;
  wire        irq;

  // Inputs idle, every master with nothing to offer and every slave ready
  lbp_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_syn_tvalid  (1'b0),
      .s_syn_tready  (s_syn_tready),
      .s_syn_tdata   (64'd0),
      .s_syn_tuser   (1'b0),
      .s_syn_tlast   (1'b0),
      .m_res_tvalid  (m_res_tvalid),
      .m_res_tready  (1'b1),
      .m_res_tdata   (m_res_tdata),
      .m_res_tlast   (m_res_tlast),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (12'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (12'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arid    (m_axi_arid),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (64'd0),
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (1'b0),
      .m_axi_rid     (4'd0),
      .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs and their reset values
  // --------------------------------------------------------------------------
  // The Interface Specification, section 2.6, holds every ready, every valid
  // and irq low in reset, and its port table gives both AXI4-Lite responses
  // as always OKAY.
  wire [CONTROLS-1:0] controls = {
    s_syn_tready,
    m_res_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  function [8*16-1:0] control_name(input integer index);
    case (index)
      13: control_name = "s_syn_tready";
      12: control_name = "m_res_tvalid";
      11: control_name = "awready";
      10: control_name = "wready";
      9: control_name = "bvalid";
      8: control_name = "bresp[1]";
      7: control_name = "bresp[0]";
      6: control_name = "arready";
      5: control_name = "rvalid";
      4: control_name = "rresp[1]";
      3: control_name = "rresp[0]";
      2: control_name = "m_arvalid";
      1: control_name = "m_rready";
      default: control_name = "irq";
    endcase
  endfunction

  function integer unknown_bits(input [63:0] value);
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, half a cycle after the rising
  // edge that sets them. rst_n rises at a falling edge, so cycle 1 after
  // reset is the period that starts at the next rising edge.
  integer cycle;
  integer index;
  integer errors = 0;

  // A ready may rise from cycle 2 on, once the synchronized reset ends, so
  // it is then only required to be known.
  localparam [CONTROLS-1:0] READIES = 14'b10_1100_0100_0010;

  task check_controls(input integer after);
    begin
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (after > 1 && READIES[index]) begin
          if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
            $display("FAIL cycle %0d after reset: %0s is %b, expected 0 or 1", after, control_name(
                     index), controls[index]);
            errors = errors + 1;
          end
        end else if (controls[index] !== 1'b0) begin
          $display("FAIL cycle %0d after reset: %0s is %b, expected 0", after, control_name(index),
                   controls[index]);
          errors = errors + 1;
        end
      end
      $display("cycle %0d after reset: controls %b", after, controls);
    end
  endtask

  initial begin
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
    end
    check_controls(0);
    rst_n = 1'b1;

    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls(cycle);
    end

    // Data outputs from registers without reset stay unknown, which shows
    // that the run started from X
    $display("unknown data bits after reset: m_res_tdata %0d, s_axil_rdata %0d, m_axi_araddr %0d",
             unknown_bits(m_res_tdata), unknown_bits(s_axil_rdata), unknown_bits(m_axi_araddr));

    if (errors == 0) begin
      $display("GLS RESET PASSED");
    end else begin
      $display("GLS RESET FAILED: %0d control values unknown or wrong", errors);
    end
    $finish;
  end

endmodule
