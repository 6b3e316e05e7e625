// ============================================================================
// fakeregfile_32x46.v : simulation model of the ASAP7 fakeregfile_32x46 macro
// ============================================================================

// Simulation only. Synthesis and layout use the PDK's own views of the macro.
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  reg [45:0] mem[0:31];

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
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
