// ============================================================================
// fakeram7_64x21.v : simulation model of the ASAP7 fakeram7_64x21 macro
// ============================================================================

// Simulation only. Synthesis and layout use the PDK's own views of the macro.
module fakeram7_64x21 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in,
    output reg  [20:0] rd_out
);

  reg [20:0] mem[0:63];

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
      rd_out <= {21{1'bx}};
    end
  end

endmodule
