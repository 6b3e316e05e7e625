// ============================================================================
// fakeram7_256x32.v : simulation model of the ASAP7 fakeram7_256x32 macro
// ============================================================================

// Simulation only. Synthesis and layout use the PDK's own views of the macro.
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  reg [31:0] mem[0:255];

  // Write
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read
  // The output goes unknown in every cycle without a read, so a user that
  // relies on a held word or on the output of a write cycle fails in
  // simulation.
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {32{1'bx}};
    end
  end

endmodule
