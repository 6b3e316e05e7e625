// ============================================================================
// lbp_build.vh : small build sizes
// ============================================================================

// Every module includes the whole file and uses a subset of it
// verilator lint_off UNUSEDPARAM

localparam integer LBP_BUILD_ID      = 0;
localparam integer LBP_LANES         = 8;
localparam integer LBP_LANE_W        = 3;
localparam integer LBP_PLANES        = 8;
localparam integer LBP_PLANE_W       = 3;
localparam integer LBP_BANKS         = 8;
localparam integer LBP_BANK_W        = 3;
localparam integer LBP_ENTRIES       = 16;
localparam integer LBP_ENTRY_W       = 4;
localparam integer LBP_VARS          = 1024;
localparam integer LBP_VAR_W         = 10;
localparam integer LBP_CHECKS        = 256;
localparam integer LBP_CHECK_W       = 8;
localparam integer LBP_EDGES         = 6144;
localparam integer LBP_SLOTS         = 8;
localparam integer LBP_LANE_SLOTS    = 8 * 8;
localparam integer LBP_SWEEP_STEPS   = 1024 / 64;
localparam integer LBP_SWEEP_W       = 4;
localparam integer LBP_BANK_GROUPS   = 8 / 8;
localparam integer LBP_SEG_ADDRS     = 512;
localparam integer LBP_SEG_ADDR_W    = 9;
localparam integer LBP_ITER_ADDRS    = 256;
localparam integer LBP_ITER_ADDR_W   = 8;
localparam integer LBP_SLOT_W        = 8;
localparam integer LBP_SEG_W         = 73;

// verilator lint_on UNUSEDPARAM
