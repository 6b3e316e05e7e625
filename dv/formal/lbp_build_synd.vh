// ============================================================================
// lbp_build_synd.vh : syndrome checker formal sizes
// ============================================================================

// The reduced build with four lanes and 16 checks. Every lane of the
// checker is alike, and four lanes still let rows of one group share a
// check.
// verilator lint_off UNUSEDPARAM

localparam integer LBP_BUILD_ID      = 2;
localparam integer LBP_LANES         = 4;
localparam integer LBP_LANE_W        = 2;
localparam integer LBP_PLANES        = 8;
localparam integer LBP_PLANE_W       = 3;
localparam integer LBP_BANKS         = 8;
localparam integer LBP_BANK_W        = 3;
localparam integer LBP_ENTRIES       = 2;
localparam integer LBP_ENTRY_W       = 1;
localparam integer LBP_VARS          = 128;
localparam integer LBP_VAR_W         = 7;
localparam integer LBP_CHECKS        = 16;
localparam integer LBP_CHECK_W       = 4;
localparam integer LBP_EDGES         = 768;
localparam integer LBP_SLOTS         = 8;
localparam integer LBP_LANE_SLOTS    = 4 * 8;
localparam integer LBP_SWEEP_STEPS   = 128 / 64;
localparam integer LBP_SWEEP_W       = 1;
localparam integer LBP_BANK_GROUPS   = 8 / 8;
localparam integer LBP_SEG_ADDRS     = 512;
localparam integer LBP_SEG_ADDR_W    = 9;
localparam integer LBP_ITER_ADDRS    = 256;
localparam integer LBP_ITER_ADDR_W   = 8;
localparam integer LBP_SLOT_W        = 5;
localparam integer LBP_SEG_W         = 45;

// verilator lint_on UNUSEDPARAM
