// ============================================================================
// fakeregfile_64x64.v : simulation model of the ASAP7 fakeregfile_64x64 macro
// ============================================================================

// Simulation only. Synthesis and layout use the PDK's own views of the macro.
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:63];

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read
  // A read that meets a write to the same address on a shared clock returns
  // the old word. The output goes unknown in every cycle without a read, so
  // a user that relies on a held word fails in simulation.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
