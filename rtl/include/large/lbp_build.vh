// ============================================================================
// lbp_build.vh : large build sizes
// ============================================================================

// Every module includes the whole file and uses a subset of it
// verilator lint_off UNUSEDPARAM

localparam integer LBP_BUILD_ID      = 1;
localparam integer LBP_LANES         = 32;
localparam integer LBP_LANE_W        = 5;
localparam integer LBP_PLANES        = 8;
localparam integer LBP_PLANE_W       = 3;
localparam integer LBP_BANKS         = 32;
localparam integer LBP_BANK_W        = 5;
localparam integer LBP_ENTRIES       = 16;
localparam integer LBP_ENTRY_W       = 4;
localparam integer LBP_VARS          = 4096;
localparam integer LBP_VAR_W         = 12;
localparam integer LBP_CHECKS        = 1024;
localparam integer LBP_CHECK_W       = 10;
localparam integer LBP_EDGES         = 24576;
localparam integer LBP_SLOTS         = 8;
localparam integer LBP_LANE_SLOTS    = 32 * 8;
localparam integer LBP_SWEEP_STEPS   = 4096 / 64;
localparam integer LBP_SWEEP_W       = 6;
localparam integer LBP_BANK_GROUPS   = 32 / 8;
localparam integer LBP_SEG_ADDRS     = 512;
localparam integer LBP_SEG_ADDR_W    = 9;
localparam integer LBP_ITER_ADDRS    = 256;
localparam integer LBP_ITER_ADDR_W   = 8;
localparam integer LBP_SLOT_W        = 10;
localparam integer LBP_SEG_W         = 91;

// verilator lint_on UNUSEDPARAM
