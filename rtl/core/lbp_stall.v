// ============================================================================
// lbp_stall.v : TF to HZ stall from the scheduler terms
// ============================================================================

module lbp_stall (
    stall_iter,
    stall_scan,
    hazard,
    scan_hold,
    stall
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire stall_iter;
  input wire stall_scan;
  input wire [LBP_PLANES-1:0] hazard;
  input wire scan_hold;
  output wire stall;

  // ==========================================================================
  // Interlock or collector hold
  // ==========================================================================
  assign stall = (stall_iter & (|hazard)) | (stall_scan & scan_hold);

endmodule
