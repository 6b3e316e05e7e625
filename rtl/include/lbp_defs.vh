// ============================================================================
// lbp_defs.vh : shared fields, encodings and register map
// ============================================================================

// Every module includes the whole file and uses a subset of it
// verilator lint_off UNUSEDPARAM

// ----------------------------------------------------------------------------
// Number formats
// ----------------------------------------------------------------------------
localparam integer LBP_MSG_W         = 8;
localparam integer LBP_MSG_MAX       = 127;
localparam integer LBP_POST_W        = 12;
localparam integer LBP_POST_MAX      = 2047;
localparam integer LBP_Q_W           = 13;
localparam integer LBP_DELTA_W       = 13;
localparam integer LBP_NORM_A_W      = 5;
localparam integer LBP_NORM_B_W      = 4;
localparam integer LBP_GAMMA_W       = 8;
localparam integer LBP_WEIGHT_W      = 20;
localparam integer LBP_UNSAT_W       = 11;
localparam integer LBP_ITER_CNT_W    = 12;
localparam integer LBP_CAP_W         = 8;
localparam integer LBP_LEG_W         = 5;
localparam integer LBP_MAX_LEGS      = 16;
localparam integer LBP_OBS           = 64;
localparam integer LBP_SWEEP_VARS    = 64;

// Observable masks of a sweep step, 64-bit words packed five to a RAM
// group, each group with its own copy of the commit unit's read request
localparam integer LBP_OBS_GROUP_WORDS = 5;
localparam integer LBP_OBS_GROUPS      = (LBP_SWEEP_VARS + 1) / LBP_OBS_GROUP_WORDS;

// ----------------------------------------------------------------------------
// Engine pipeline
// ----------------------------------------------------------------------------
// Segments between HZ and WB at any time never exceed this depth
localparam integer LBP_FLIGHT_DEPTH    = 64;
localparam integer LBP_FLIGHT_W        = 6;
localparam integer LBP_MAX_ROW_SEGS    = 32;
localparam integer LBP_WATCHDOG_HOLD   = 128;

// Pipeline control word carried with every segment
localparam integer LBP_CTL_W           = 12;
localparam integer LBP_CTL_MODE_LSB    = 0;
localparam integer LBP_CTL_MODE_W      = 3;
localparam integer LBP_CTL_FIRST_IT    = 3;
localparam integer LBP_CTL_GRP_FIRST   = 4;
localparam integer LBP_CTL_GRP_LAST    = 5;
localparam integer LBP_CTL_PASS_LAST   = 6;
localparam integer LBP_CTL_LAYER_END   = 7;
localparam integer LBP_CTL_FLOODING    = 8;
localparam integer LBP_CTL_ITER_START  = 9;
localparam integer LBP_CTL_ITER_END    = 10;
localparam integer LBP_CTL_LAYER_START = 11;

// Iteration name of a row result: none, or {1, iteration number bit 0}
localparam integer LBP_ITER_ID_W       = 2;
localparam [1:0] LBP_ITER_ID_NONE      = 2'b00;

// Pass modes
localparam [2:0] LBP_MODE_ITER       = 3'd0;
localparam [2:0] LBP_MODE_EVAL       = 3'd1;
localparam [2:0] LBP_MODE_OUTPUT     = 3'd2;
localparam [2:0] LBP_MODE_MARK_NEAR  = 3'd3;
localparam [2:0] LBP_MODE_MARK_FAR   = 3'd4;
localparam [2:0] LBP_MODE_SCAN       = 3'd5;

// Sweep operations
localparam integer LBP_SWEEP_OP_W    = 3;
localparam [2:0] LBP_SWEEP_NONE      = 3'd0;
localparam [2:0] LBP_SWEEP_INIT      = 3'd1;
localparam [2:0] LBP_SWEEP_UPDATE    = 3'd2;
localparam [2:0] LBP_SWEEP_CAPTURE   = 3'd3;
localparam [2:0] LBP_SWEEP_LEG_END   = 3'd4;
localparam [2:0] LBP_SWEEP_KEY       = 3'd5;
localparam [2:0] LBP_SWEEP_APPLY     = 3'd6;

// Post-processor fields of D, kept after the last LEG_END sweep
localparam integer LBP_D_NEAR        = 0;
localparam integer LBP_D_FAR         = 1;
localparam integer LBP_D_LOCAL       = 2;
localparam integer LBP_D_INDEX_LSB   = 3;
localparam integer LBP_D_INDEX_W     = 6;

// ----------------------------------------------------------------------------
// Table image
// ----------------------------------------------------------------------------
localparam [31:0] LBP_TABLE_MAGIC    = 32'h5450_424C;
localparam [7:0]  LBP_TABLE_VERSION  = 8'd1;
localparam integer LBP_HEADER_WORDS  = 8;
localparam integer LBP_RING_BEATS    = 64;
localparam integer LBP_WINDOW_BEATS  = 32;

// Image slot field (12 bits per slot, 8 slots in bits 95:0)
localparam integer LBP_IMG_SLOT_W    = 12;
localparam integer LBP_IMG_ENTRY_LSB = 0;
localparam integer LBP_IMG_BANK_LSB  = 4;
localparam integer LBP_IMG_VALID_BIT = 11;
localparam integer LBP_IMG_CHECK_LSB = 96;
localparam integer LBP_IMG_ROW_VALID = 111;

// Group descriptor bits
localparam integer LBP_DESC_W        = 3;
localparam integer LBP_DESC_FIRST    = 0;
localparam integer LBP_DESC_LAST     = 1;
localparam integer LBP_DESC_LAYER    = 2;

// ----------------------------------------------------------------------------
// Result record
// ----------------------------------------------------------------------------
localparam integer LBP_REC_JOB_LSB   = 0;
localparam integer LBP_REC_WIN_LSB   = 16;
localparam integer LBP_REC_CONV_BIT  = 32;
localparam integer LBP_REC_FAIL_BIT  = 33;
localparam integer LBP_REC_ERR_BIT   = 34;
localparam integer LBP_REC_LAST_BIT  = 35;
localparam integer LBP_REC_DUMP_BIT  = 36;
localparam integer LBP_REC_OSD_LSB   = 37;
localparam integer LBP_REC_LEGS_LSB  = 40;
localparam integer LBP_REC_ITER_LSB  = 48;
localparam integer LBP_REC_WGT_LSB   = 0;
localparam integer LBP_REC_UNSAT_LSB = 32;
localparam integer LBP_REC_SOLS_LSB  = 43;
localparam integer LBP_REC_CODE_LSB  = 48;

// Post-processor outcome of the record
localparam integer LBP_OSD_CODE_W    = 3;
localparam [2:0] LBP_OSD_NOT_RUN     = 3'd0;
localparam [2:0] LBP_OSD_SKIPPED     = 3'd1;
localparam [2:0] LBP_OSD_INCONSIST   = 3'd2;
localparam [2:0] LBP_OSD_SOLVED      = 3'd3;
localparam [2:0] LBP_OSD_NOT_BETTER  = 3'd4;

// Job error codes
localparam integer LBP_ERR_CODE_W    = 4;
localparam [3:0] LBP_JOB_OK          = 4'd0;
localparam [3:0] LBP_JOB_CONFLICT    = 4'd1;
localparam [3:0] LBP_JOB_WATCHDOG    = 4'd2;
localparam [3:0] LBP_JOB_FRAMING     = 4'd3;

// ----------------------------------------------------------------------------
// Register map (byte offsets)
// ----------------------------------------------------------------------------
localparam integer LBP_REG_ADDR_W    = 12;
localparam [11:0] LBP_REG_ID           = 12'h000;
localparam [11:0] LBP_REG_BUILD        = 12'h004;
localparam [11:0] LBP_REG_CTRL         = 12'h008;
localparam [11:0] LBP_REG_STATUS       = 12'h00C;
localparam [11:0] LBP_REG_IRQ_STATUS   = 12'h010;
localparam [11:0] LBP_REG_IRQ_ENABLE   = 12'h014;
localparam [11:0] LBP_REG_ERR_STATUS   = 12'h018;
localparam [11:0] LBP_REG_ERR_FIRST    = 12'h01C;
localparam [11:0] LBP_REG_LOAD_ADDR    = 12'h020;
localparam [11:0] LBP_REG_LOAD_WORDS   = 12'h024;
localparam [11:0] LBP_REG_DEC_NORM     = 12'h030;
localparam [11:0] LBP_REG_DEC_MODE     = 12'h034;
localparam [11:0] LBP_REG_DEC_GAMMA    = 12'h038;
localparam [11:0] LBP_REG_DEC_OSD      = 12'h03C;
localparam [11:0] LBP_REG_DEC_CAP0     = 12'h040;
localparam [11:0] LBP_REG_DEC_CAP1     = 12'h044;
localparam [11:0] LBP_REG_DEC_CAP2     = 12'h048;
localparam [11:0] LBP_REG_DEC_CAP3     = 12'h04C;
localparam [11:0] LBP_REG_JOB_ID       = 12'h050;
localparam [11:0] LBP_REG_JOB_WINS     = 12'h054;
localparam [11:0] LBP_REG_JOB_SEED     = 12'h058;
localparam [11:0] LBP_REG_JOB_FLAGS    = 12'h05C;
localparam [11:0] LBP_REG_STAT_JOB     = 12'h080;
localparam [11:0] LBP_REG_STAT_WINS    = 12'h084;
localparam [11:0] LBP_REG_STAT_ITERS   = 12'h088;
localparam [11:0] LBP_REG_STAT_LEGS    = 12'h08C;
localparam [11:0] LBP_REG_STAT_SAT     = 12'h090;
localparam [11:0] LBP_REG_STAT_FAIL    = 12'h094;
localparam [11:0] LBP_REG_STAT_LAT     = 12'h098;
localparam [11:0] LBP_REG_STAT_HOLD    = 12'h09C;
localparam [11:0] LBP_REG_STAT_INST    = 12'h0A0;
localparam [11:0] LBP_REG_STAT_OUTST   = 12'h0A4;
localparam [11:0] LBP_REG_STAT_OSD_RUN = 12'h0A8;
localparam [11:0] LBP_REG_STAT_OSD_SAT = 12'h0AC;
localparam [11:0] LBP_REG_BACKLOG      = 12'h0B0;

localparam [31:0] LBP_ID_VALUE       = 32'h4C42_5044;
localparam [7:0]  LBP_REVISION       = 8'h10;  // release 1.0

// CTRL pulse bits
localparam integer LBP_CTRL_LOAD     = 0;
localparam integer LBP_CTRL_SWAP     = 1;
localparam integer LBP_CTRL_PUSH     = 2;

// DEC_OSD fields and reset value
localparam integer LBP_DEC_OSD_ENABLE    = 0;
localparam integer LBP_DEC_OSD_RADIUS_M1 = 8;
localparam integer LBP_DEC_OSD_ORDER_LSB = 16;
localparam integer LBP_DEC_OSD_UNSAT_LSB = 24;
localparam integer LBP_DEC_OSD_UNSAT_W   = 7;
localparam [31:0] LBP_DEC_OSD_RESET      = 32'h4010_0100;

// Interrupt causes
localparam integer LBP_IRQ_W         = 5;
localparam integer LBP_IRQ_JOB_DONE  = 0;
localparam integer LBP_IRQ_JOB_ERROR = 1;
localparam integer LBP_IRQ_LOAD_DONE = 2;
localparam integer LBP_IRQ_LOAD_ERR  = 3;
localparam integer LBP_IRQ_SWAP_DONE = 4;

// Sticky error causes (first-error code is the bit index plus one)
localparam integer LBP_ERRS_W        = 11;
localparam integer LBP_ERRS_CONFLICT = 0;
localparam integer LBP_ERRS_WATCHDOG = 1;
localparam integer LBP_ERRS_FRAMING  = 2;
localparam integer LBP_ERRS_Q_FULL   = 3;
localparam integer LBP_ERRS_BAD_DESC = 4;
localparam integer LBP_ERRS_HEADER   = 5;
localparam integer LBP_ERRS_PRIOR    = 6;
localparam integer LBP_ERRS_CRC      = 7;
localparam integer LBP_ERRS_RRESP    = 8;
localparam integer LBP_ERRS_SWAP_REJ = 9;
localparam integer LBP_ERRS_LOAD_REJ = 10;

// Loader error kinds reported to the host
localparam integer LBP_LDERR_W       = 4;
localparam [3:0] LBP_LDERR_NONE      = 4'd0;
localparam [3:0] LBP_LDERR_HEADER    = 4'd1;
localparam [3:0] LBP_LDERR_PRIOR     = 4'd2;
localparam [3:0] LBP_LDERR_CRC       = 4'd3;
localparam [3:0] LBP_LDERR_RRESP     = 4'd4;

// Job queue
localparam integer LBP_QUEUE_DEPTH   = 4;

// ----------------------------------------------------------------------------
// Segment word in the context RAM: slot i at [i*LBP_SLOT_W +: LBP_SLOT_W]
// holds {valid, bank, entry}; CHECK sits above the slots, ROW_VALID on top
// ----------------------------------------------------------------------------
localparam integer LBP_SEG_CHECK_LSB = 8 * LBP_SLOT_W;
localparam integer LBP_SEG_ROW_VALID = 8 * LBP_SLOT_W + LBP_CHECK_W;
localparam integer LBP_SLOT_BANK_LSB = LBP_ENTRY_W;
localparam integer LBP_SLOT_VALID    = LBP_ENTRY_W + LBP_BANK_W;

// Sweep pipeline: a step issued at SW0 has made every write by SW0 + 4
localparam integer LBP_SWEEP_LAT     = 4;

// ----------------------------------------------------------------------------
// Post-processor local system
// ----------------------------------------------------------------------------
localparam integer LBP_OSD_COLS       = 64;
localparam integer LBP_OSD_COL_W      = 6;
localparam integer LBP_OSD_NCOL_W     = 7;
localparam integer LBP_OSD_ROW_W      = LBP_OSD_COLS + 1;
localparam integer LBP_OSD_ROW_R      = LBP_OSD_COLS;
localparam integer LBP_OSD_FIELD_W    = LBP_OSD_COL_W + 1;
localparam integer LBP_OSD_FIELD_LOC  = LBP_OSD_COL_W;
localparam integer LBP_OSD_PEND_W     = LBP_LANE_W + 1;
localparam integer LBP_OSD_PUSH_AHEAD = 4;
localparam integer LBP_OSD_MAX_ORDER  = 16;
localparam integer LBP_OSD_ORDER_W    = 5;
localparam integer LBP_OSD_CANDS      = LBP_OSD_MAX_ORDER + 1;
localparam integer LBP_OSD_CAND_W     = 5;
localparam integer LBP_OSD_PRIOR_W    = LBP_MSG_W;
localparam integer LBP_OSD_DW_W       = 14;

// Column selector key: {FAR, NEAR, best, P} of each sweep position
localparam integer LBP_OSD_KEY_W      = LBP_POST_W + 3;
localparam integer LBP_OSD_KEY_BEST   = LBP_POST_W;
localparam integer LBP_OSD_KEY_NEAR   = LBP_POST_W + 1;
localparam integer LBP_OSD_KEY_FAR    = LBP_POST_W + 2;
localparam integer LBP_OSD_V_W        = LBP_POST_W + 1;
localparam integer LBP_OSD_DIGIT_W    = 5;
localparam integer LBP_OSD_FINE_W     = 3;
localparam integer LBP_OSD_BINS       = 32;
localparam integer LBP_OSD_GROUP      = 8;
localparam integer LBP_OSD_GROUPS     = LBP_OSD_BINS / LBP_OSD_GROUP;
localparam integer LBP_OSD_INDEX_LAND = 2;

// verilator lint_on UNUSEDPARAM
