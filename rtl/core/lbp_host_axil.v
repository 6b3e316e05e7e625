// ============================================================================
// lbp_host_axil.v : AXI4-Lite slave port of the host registers
// ============================================================================

module lbp_host_axil #(
    parameter ADDR_W = 12
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_axil_awvalid,
    output wire              s_axil_awready,
    // Registers are word aligned, so the byte lane address bits are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              s_axil_wvalid,
    output wire              s_axil_wready,
    input  wire [      31:0] s_axil_wdata,
    input  wire [       3:0] s_axil_wstrb,
    output wire              s_axil_bvalid,
    input  wire              s_axil_bready,
    output wire [       1:0] s_axil_bresp,
    input  wire              s_axil_arvalid,
    output wire              s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire              s_axil_rvalid,
    input  wire              s_axil_rready,
    output wire [      31:0] s_axil_rdata,
    output wire [       1:0] s_axil_rresp,
    output wire              reg_wr,
    output wire [ADDR_W-3:0] reg_wr_index,
    output wire [      31:0] reg_wr_data,
    output wire [      31:0] reg_wr_mask,
    output wire [ADDR_W-3:0] reg_rd_index,
    input  wire [      31:0] reg_rd_value
);

  localparam [1:0] AXI_RESP_OKAY = 2'b00;

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------
  // AW and W are captured in either order. The write takes effect in the
  // cycle after both are held, and B follows one cycle later. Ready is
  // gated by the reset input so that the first cycle after reset accepts.
  reg               wr_addr_full_q;
  reg  [ADDR_W-3:0] wr_index_q;
  reg               wr_data_full_q;
  reg  [      31:0] wr_data_q;
  reg  [       3:0] wr_strb_q;
  reg               wr_resp_q;
  wire              wr_fire;

  assign s_axil_awready = rst_n & ~wr_addr_full_q & ~wr_resp_q;
  assign s_axil_wready  = rst_n & ~wr_data_full_q & ~wr_resp_q;
  assign wr_fire        = wr_addr_full_q & wr_data_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_full_q <= 1'b0;
      wr_data_full_q <= 1'b0;
      wr_resp_q      <= 1'b0;
    end else begin
      if (wr_fire) begin
        wr_addr_full_q <= 1'b0;
        wr_data_full_q <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) begin
          wr_addr_full_q <= 1'b1;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          wr_data_full_q <= 1'b1;
        end
      end
      if (wr_fire) begin
        wr_resp_q <= 1'b1;
      end else if (s_axil_bready) begin
        wr_resp_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      wr_index_q <= s_axil_awaddr[ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      wr_data_q <= s_axil_wdata;
      wr_strb_q <= s_axil_wstrb;
    end
  end

  assign reg_wr = wr_fire;
  assign reg_wr_index = wr_index_q;
  assign reg_wr_data = wr_data_q;
  assign reg_wr_mask = {{8{wr_strb_q[3]}}, {8{wr_strb_q[2]}}, {8{wr_strb_q[1]}}, {8{wr_strb_q[0]}}};

  assign s_axil_bvalid = wr_resp_q;
  assign s_axil_bresp = AXI_RESP_OKAY;

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------
  // The value is taken in the cycle the address is accepted, so a read that
  // meets a write in that cycle returns the value before the write.
  reg         rd_valid_q;
  reg  [31:0] rd_data_q;
  wire        rd_accept;

  assign s_axil_arready = rst_n & ~rd_valid_q;
  assign rd_accept = s_axil_arvalid & s_axil_arready;
  assign reg_rd_index = s_axil_araddr[ADDR_W-1:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (rd_accept) begin
      rd_valid_q <= 1'b1;
    end else if (s_axil_rready) begin
      rd_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_accept) begin
      rd_data_q <= reg_rd_value;
    end
  end

  assign s_axil_rvalid = rd_valid_q;
  assign s_axil_rdata  = rd_data_q;
  assign s_axil_rresp  = AXI_RESP_OKAY;

endmodule
