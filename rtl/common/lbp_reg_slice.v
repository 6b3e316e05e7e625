// ============================================================================
// lbp_reg_slice.v : full-throughput register slice with skid buffer
// ============================================================================

module lbp_reg_slice #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              slice_ready_q;
  reg              slice_valid_q;
  reg  [WIDTH-1:0] slice_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;
  wire             slice_push;
  wire             slice_load;
  wire             skid_valid_next;

  assign slice_push      = s_valid & slice_ready_q;
  assign slice_load      = ~slice_valid_q | m_ready;
  assign skid_valid_next = ~slice_load & (skid_valid_q | slice_push);

  // Control
  // slice_ready_q stays low in reset and rises at the first clock edge that
  // samples rst_n high, so nothing is accepted while the slice is in reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_ready_q <= 1'b0;
      slice_valid_q <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else begin
      slice_ready_q <= ~skid_valid_next;
      skid_valid_q  <= skid_valid_next;
      if (slice_load) begin
        slice_valid_q <= skid_valid_q | slice_push;
      end
    end
  end

  // Data
  always @(posedge clk) begin
    if (slice_load && skid_valid_q) begin
      slice_data_q <= skid_data_q;
    end else if (slice_load && slice_push) begin
      slice_data_q <= s_data;
    end
    if (slice_push && !slice_load) begin
      skid_data_q <= s_data;
    end
  end

  assign s_ready = slice_ready_q;
  assign m_valid = slice_valid_q;
  assign m_data  = slice_data_q;

endmodule
