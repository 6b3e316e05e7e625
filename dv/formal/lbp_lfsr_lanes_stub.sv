// ============================================================================
// lbp_lfsr_lanes_stub.sv : LFSR lanes with free strengths for proofs
// ============================================================================

module lbp_lfsr_lanes (
    clk,
    rst_n,
    lfsr_seed_load,
    lfsr_seed,
    lfsr_gamma_min,
    lfsr_gamma_max,
    lfsr_draw,
    lfsr_gamma
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic lfsr_seed_load;
  input logic [31:0] lfsr_seed;
  input logic [LBP_GAMMA_W-1:0] lfsr_gamma_min;
  input logic [LBP_GAMMA_W-1:0] lfsr_gamma_max;
  input logic lfsr_draw;
  output logic [LBP_SWEEP_VARS*LBP_GAMMA_W-1:0] lfsr_gamma;

endmodule
