// ============================================================================
// lbp_crc32.v : CRC-32 over one 64-bit word a cycle
// ============================================================================

module lbp_crc32 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        crc_init,
    input  wire        crc_en,
    input  wire [63:0] crc_data,
    output wire [31:0] crc_value
);

  // Reflected form of polynomial 0x04C11DB7
  localparam [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam [31:0] CRC_SEED = 32'hFFFF_FFFF;
  localparam [31:0] CRC_FINAL_XOR = 32'hFFFF_FFFF;
  localparam integer CRC_DATA_W = 64;

  reg [31:0] crc_state_q;

  // Bit-serial update unrolled into one XOR network, byte 0 first, LSB first
  function [31:0] crc_step;
    input [31:0] state;
    input [CRC_DATA_W-1:0] data;
    integer bit_index;
    reg [31:0] next_state;
    reg feedback;
    begin
      next_state = state;
      for (bit_index = 0; bit_index < CRC_DATA_W; bit_index = bit_index + 1) begin
        feedback   = next_state[0] ^ data[bit_index];
        next_state = {1'b0, next_state[31:1]} ^ (CRC_POLY_REFLECTED & {32{feedback}});
      end
      crc_step = next_state;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state_q <= CRC_SEED;
    end else if (crc_init) begin
      crc_state_q <= CRC_SEED;
    end else if (crc_en) begin
      crc_state_q <= crc_step(crc_state_q, crc_data);
    end
  end

  assign crc_value = crc_state_q ^ CRC_FINAL_XOR;

endmodule
