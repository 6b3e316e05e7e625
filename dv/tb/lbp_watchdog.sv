// ============================================================================
// lbp_watchdog.sv : cycle limit for the top-level test
// ============================================================================

module lbp_watchdog (
    input logic        clk,
    input logic [63:0] cycle
);

  import lbp_tb_pkg::*;

  localparam longint DEFAULT_MAX_CYCLES = 2_000_000;

  longint max_cycles = DEFAULT_MAX_CYCLES;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      $display("watchdog: no +max_cycles, using %0d", DEFAULT_MAX_CYCLES);
    end
    if (max_cycles <= 0) fail($sformatf("watchdog: bad +max_cycles %0d", max_cycles));
  end

  always @(posedge clk) begin
    if (cycle >= 64'(max_cycles)) begin
      fail($sformatf("watchdog expired after %0d cycles, during %s", cycle, activity));
    end
  end

endmodule
