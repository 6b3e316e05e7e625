// ============================================================================
// lbp_build.vh : reduced layout build sizes
// ============================================================================

// The small build with two posterior entries a bank instead of 16, for
// layout runs. Lanes, slots, planes and banks are those of the small
// build, so the crossbars, the min trees and every pipeline stage keep
// their depth. Only the entry select inside a bank is shorter.

// Every module includes the whole file and uses a subset of it
// verilator lint_off UNUSEDPARAM

localparam integer LBP_BUILD_ID      = 2;
localparam integer LBP_LANES         = 8;
localparam integer LBP_LANE_W        = 3;
localparam integer LBP_PLANES        = 8;
localparam integer LBP_PLANE_W       = 3;
localparam integer LBP_BANKS         = 8;
localparam integer LBP_BANK_W        = 3;
localparam integer LBP_ENTRIES       = 2;
localparam integer LBP_ENTRY_W       = 1;
localparam integer LBP_VARS          = 128;
localparam integer LBP_VAR_W         = 7;
localparam integer LBP_CHECKS        = 64;
localparam integer LBP_CHECK_W       = 6;
localparam integer LBP_EDGES         = 768;
localparam integer LBP_SLOTS         = 8;
localparam integer LBP_LANE_SLOTS    = 8 * 8;
localparam integer LBP_SWEEP_STEPS   = 128 / 64;
localparam integer LBP_SWEEP_W       = 1;
localparam integer LBP_BANK_GROUPS   = 8 / 8;
localparam integer LBP_SEG_ADDRS     = 512;
localparam integer LBP_SEG_ADDR_W    = 9;
localparam integer LBP_ITER_ADDRS    = 256;
localparam integer LBP_ITER_ADDR_W   = 8;
localparam integer LBP_SLOT_W        = 5;
localparam integer LBP_SEG_W         = 47;

// verilator lint_on UNUSEDPARAM
