// ============================================================================
// lbp_osd_select.v : column selector, histograms, picker and sorter
// ============================================================================

module lbp_osd_select (
    clk,
    rst_n,
    csel_start,
    osd_radius2,
    csel_key_valid_sw0,
    csel_key_step_sw0,
    vpu_key_sw1,
    ctx_prior_sw1,
    csel_busy,
    csel_done,
    csel_count,
    csel_index,
    csel_flip,
    csel_prior
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam integer POSITIONS = LBP_SWEEP_VARS;
  localparam integer POS_W = 6;
  localparam integer STEPS = LBP_SWEEP_STEPS;
  localparam integer STEP_W = LBP_SWEEP_W;
  localparam integer VAR_W = LBP_VAR_W;
  localparam integer COLS = LBP_OSD_COLS;
  localparam integer COUNT_W = LBP_OSD_NCOL_W;
  localparam integer KEY_W = LBP_OSD_KEY_W;
  localparam integer POST_W = LBP_POST_W;
  localparam integer PRIOR_W = LBP_OSD_PRIOR_W;
  localparam integer V_W = LBP_OSD_V_W;
  localparam integer DIGIT_W = LBP_OSD_DIGIT_W;
  localparam integer FINE_W = LBP_OSD_FINE_W;
  localparam integer BINS = LBP_OSD_BINS;
  localparam integer GROUP = LBP_OSD_GROUP;
  localparam integer GROUPS = LBP_OSD_GROUPS;
  localparam integer GROUP_W = 2;
  localparam integer BIN_W = 3;
  localparam integer LOCAL_W = COUNT_W + BIN_W;
  localparam integer LAST_STEP_INT = STEPS - 1;
  localparam [COUNT_W-1:0] FULL = COLS[COUNT_W-1:0];
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INT[STEP_W-1:0];
  localparam [POST_W-1:0] KEY_OFFSET = LBP_POST_MAX[POST_W-1:0];

  // Idle cycles between sweeps, set by when the digits, T, Q and the count
  // table are ready. The later sweeps start before the coarse total is known,
  // so they always run, and their result is ignored when every marked key is
  // kept.
  localparam integer GAP_W = 3;
  localparam [GAP_W-1:0] GAP_MIDDLE = 3'd5;
  localparam [GAP_W-1:0] GAP_FINE = 3'd5;
  localparam [GAP_W-1:0] GAP_COUNT = 3'd3;
  localparam [GAP_W-1:0] GAP_PICK = 3'd5;

  // Sequencer states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_COARSE = 3'd1;
  localparam [2:0] ST_MIDDLE = 3'd2;
  localparam [2:0] ST_FINE = 3'd3;
  localparam [2:0] ST_COUNT = 3'd4;
  localparam [2:0] ST_PICK = 3'd5;
  localparam [2:0] ST_GAP = 3'd6;
  localparam [2:0] ST_DRAIN = 3'd7;

  // Sweep kinds carried with each step
  localparam integer KIND_W = 3;
  localparam [KIND_W-1:0] KIND_COARSE = 3'd0;
  localparam [KIND_W-1:0] KIND_MIDDLE = 3'd1;
  localparam [KIND_W-1:0] KIND_FINE = 3'd2;
  localparam [KIND_W-1:0] KIND_COUNT = 3'd3;
  localparam [KIND_W-1:0] KIND_PICK = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire csel_start;
  input wire osd_radius2;
  output reg csel_key_valid_sw0;
  output reg [STEP_W-1:0] csel_key_step_sw0;
  input wire [POSITIONS*KEY_W-1:0] vpu_key_sw1;
  input wire [POSITIONS*PRIOR_W-1:0] ctx_prior_sw1;
  output wire csel_busy;
  output reg csel_done;
  output reg [COUNT_W-1:0] csel_count;
  output wire [COLS*VAR_W-1:0] csel_index;
  output wire [COLS-1:0] csel_flip;
  output wire [COLS*PRIOR_W-1:0] csel_prior;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Ones in 64 bits, as a balanced adder tree
  function [COUNT_W-1:0] count_ones;
    input [POSITIONS-1:0] bits;
    reg     [63:0] level1;
    reg     [47:0] level2;
    reg     [31:0] level3;
    reg     [19:0] level4;
    reg     [11:0] level5;
    integer        index;
    begin
      for (index = 0; index < 32; index = index + 1) begin
        level1[2*index+:2] = {1'b0, bits[2*index]} + {1'b0, bits[2*index+1]};
      end
      for (index = 0; index < 16; index = index + 1) begin
        level2[3*index+:3] = {1'b0, level1[4*index+:2]} + {1'b0, level1[4*index+2+:2]};
      end
      for (index = 0; index < 8; index = index + 1) begin
        level3[4*index+:4] = {1'b0, level2[6*index+:3]} + {1'b0, level2[6*index+3+:3]};
      end
      for (index = 0; index < 4; index = index + 1) begin
        level4[5*index+:5] = {1'b0, level3[8*index+:4]} + {1'b0, level3[8*index+4+:4]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        level5[6*index+:6] = {1'b0, level4[10*index+:5]} + {1'b0, level4[10*index+5+:5]};
      end
      count_ones = {1'b0, level5[0+:6]} + {1'b0, level5[6+:6]};
    end
  endfunction

  // Sum of two counts, saturating at 64
  function [COUNT_W-1:0] add_sat;
    input [COUNT_W-1:0] left;
    input [COUNT_W-1:0] right;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, left} + {1'b0, right};
      add_sat = (sum > {1'b0, FULL}) ? FULL : sum[COUNT_W-1:0];
    end
  endfunction

  // Lowest set bit of a step mask
  function [STEP_W-1:0] first_step;
    input [STEPS-1:0] mask;
    integer index;
    begin
      first_step = {STEP_W{1'b0}};
      for (index = STEPS - 1; index >= 0; index = index - 1) begin
        if (mask[index]) first_step = index[STEP_W-1:0];
      end
    end
  endfunction

  // Position of a one-hot word
  function [POS_W-1:0] position_of;
    input [POSITIONS-1:0] onehot;
    integer index;
    begin
      position_of = {POS_W{1'b0}};
      for (index = 0; index < POSITIONS; index = index + 1) begin
        position_of = position_of | ({POS_W{onehot[index]}} & index[POS_W-1:0]);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  // Sequencer
  reg  [                  2:0] state_q;
  reg  [                  2:0] after_gap_q;
  reg  [            GAP_W-1:0] gap_q;
  reg  [           STEP_W-1:0] step_q;
  reg  [          COUNT_W-1:0] pick_left_q;
  reg                          pick_begin_q;
  reg  [            STEPS-1:0] pend_q;

  // Step tags, SW0 to SW3
  reg  [           KIND_W-1:0] kind_sw0_q;
  reg                          first_sw0_q;
  reg                          last_sw0_q;
  reg                          step_first_sw0_q;
  reg                          valid_sw1_q;
  reg  [           KIND_W-1:0] kind_sw1_q;
  reg                          first_sw1_q;
  reg                          last_sw1_q;
  reg                          step_first_sw1_q;
  reg  [           STEP_W-1:0] step_sw1_q;
  reg                          valid_sw2_q;
  reg  [           KIND_W-1:0] kind_sw2_q;
  reg                          first_sw2_q;
  reg                          last_sw2_q;
  reg                          step_first_sw2_q;
  reg  [           STEP_W-1:0] step_sw2_q;
  reg                          valid_sw3_q;
  reg  [           KIND_W-1:0] kind_sw3_q;
  reg                          first_sw3_q;
  reg                          last_sw3_q;
  reg                          step_first_sw3_q;
  reg  [           STEP_W-1:0] step_sw3_q;

  // Key data, SW2 and SW3
  reg  [  POSITIONS*KEY_W-1:0] key_sw2_q;
  reg  [POSITIONS*PRIOR_W-1:0] prior_sw2_q;
  reg  [    POSITIONS*V_W-1:0] v_sw3_q;
  reg  [        POSITIONS-1:0] mark_sw3_q;
  reg  [        POSITIONS-1:0] below_sw3_q;
  reg  [        POSITIONS-1:0] equal_sw3_q;
  reg  [        POSITIONS-1:0] best_sw3_q;
  reg  [POSITIONS*PRIOR_W-1:0] prior_sw3_q;

  // Histogram
  reg                          valid_h2_q;
  reg                          last_h2_q;
  reg  [           KIND_W-1:0] kind_h2_q;
  reg  [     BINS*COUNT_W-1:0] count_h2_q;
  reg  [     BINS*COUNT_W-1:0] bin_q;
  reg                          valid_s1_q;
  reg                          middle_s1_q;
  reg                          valid_s2_q;
  reg                          middle_s2_q;
  reg  [   GROUPS*COUNT_W-1:0] group_s2_q;
  reg                          valid_s3_q;
  reg                          middle_s3_q;
  reg  [   GROUPS*COUNT_W-1:0] prefix_s3_q;
  reg                          valid_s4_q;
  reg                          middle_s4_q;
  reg                          fine_s4_q;
  reg  [          GROUP_W-1:0] group_s4_q;
  reg  [          COUNT_W-1:0] below_s4_q;
  reg  [    GROUP*COUNT_W-1:0] group_bins_s4_q;

  // Threshold and quota
  reg                          keep_all_q;
  reg  [          DIGIT_W-1:0] coarse_q;
  reg  [          DIGIT_W-1:0] middle_q;
  reg  [           FINE_W-1:0] fine_q;
  reg  [          COUNT_W-1:0] below_digits_q;
  reg  [          COUNT_W-1:0] quota_q;

  // Count table
  reg                          valid_k2_q;
  reg                          first_k2_q;
  reg  [           STEP_W-1:0] step_k2_q;
  reg  [          COUNT_W-1:0] below_k2_q;
  reg  [          COUNT_W-1:0] equal_k2_q;
  reg  [          COUNT_W-1:0] count_left_q;
  reg  [    STEPS*COUNT_W-1:0] kept_q;

  // Picker and sorter
  reg  [        POSITIONS-1:0] taken_q;
  reg  [          COUNT_W-1:0] pick_quota_q;
  reg                          insert_q;
  reg  [              V_W-1:0] insert_v_q;
  reg  [            VAR_W-1:0] insert_index_q;
  reg                          insert_best_q;
  reg  [          PRIOR_W-1:0] insert_prior_q;
  reg  [             COLS-1:0] entry_valid_q;
  reg  [         COLS*V_W-1:0] entry_v_q;
  reg  [       COLS*VAR_W-1:0] entry_index_q;
  reg  [             COLS-1:0] entry_best_q;
  reg  [     COLS*PRIOR_W-1:0] entry_prior_q;

  wire [              V_W-1:0] threshold;
  wire                         pipe_busy;
  wire                         sweep_last;
  wire                         hist_sw3;
  wire                         middle_sw3;
  wire                         fine_sw3;
  wire                         count_sw3;
  wire                         pick_sw3;
  wire [           STEP_W-1:0] next_pick_step;
  wire [          COUNT_W-1:0] below_count_sw3;
  wire [          COUNT_W-1:0] equal_count_sw3;
  wire [          COUNT_W-1:0] quota_k2;
  wire [          COUNT_W-1:0] equal_take_k2;
  wire [          COUNT_W-1:0] kept_q_next;

  assign threshold = {coarse_q, middle_q, fine_q};
  assign csel_busy = (state_q != ST_IDLE);
  assign pipe_busy = csel_key_valid_sw0 | valid_sw1_q | valid_sw2_q | valid_sw3_q | insert_q;
  assign sweep_last = (step_q == LAST_STEP);
  assign hist_sw3 = valid_sw3_q & (kind_sw3_q < KIND_COUNT);
  assign middle_sw3 = (kind_sw3_q == KIND_MIDDLE);
  assign fine_sw3 = (kind_sw3_q == KIND_FINE);
  assign count_sw3 = valid_sw3_q & (kind_sw3_q == KIND_COUNT);
  assign pick_sw3 = valid_sw3_q & (kind_sw3_q == KIND_PICK);
  assign next_pick_step = first_step(pend_q);

  // ==========================================================================
  // Sequencer and SW0 requests
  // ==========================================================================
  // The pick register holds the reads still due for the step now at SW0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= ST_IDLE;
      after_gap_q        <= ST_IDLE;
      gap_q              <= {GAP_W{1'b0}};
      step_q             <= {STEP_W{1'b0}};
      pick_left_q        <= {COUNT_W{1'b0}};
      pick_begin_q       <= 1'b0;
      csel_key_valid_sw0 <= 1'b0;
      csel_key_step_sw0  <= {STEP_W{1'b0}};
      kind_sw0_q         <= KIND_COARSE;
      first_sw0_q        <= 1'b0;
      last_sw0_q         <= 1'b0;
      step_first_sw0_q   <= 1'b0;
      csel_done          <= 1'b0;
    end else begin
      csel_done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          csel_key_valid_sw0 <= 1'b0;
          if (csel_start) begin
            state_q <= ST_COARSE;
            step_q  <= {STEP_W{1'b0}};
          end
        end

        ST_COARSE, ST_MIDDLE, ST_FINE, ST_COUNT: begin
          csel_key_valid_sw0 <= 1'b1;
          csel_key_step_sw0 <= step_q;
          kind_sw0_q         <= (state_q == ST_COARSE) ? KIND_COARSE :
                                (state_q == ST_MIDDLE) ? KIND_MIDDLE :
                                (state_q == ST_FINE) ? KIND_FINE : KIND_COUNT;
          first_sw0_q <= (step_q == {STEP_W{1'b0}});
          last_sw0_q <= sweep_last;
          step_first_sw0_q <= 1'b1;
          step_q <= step_q + 1'b1;
          if (sweep_last) begin
            state_q <= ST_GAP;
            case (state_q)
              ST_COARSE: begin
                gap_q       <= GAP_MIDDLE - 1'b1;
                after_gap_q <= ST_MIDDLE;
              end
              ST_MIDDLE: begin
                gap_q       <= GAP_FINE - 1'b1;
                after_gap_q <= ST_FINE;
              end
              ST_FINE: begin
                gap_q       <= GAP_COUNT - 1'b1;
                after_gap_q <= ST_COUNT;
              end
              default: begin
                gap_q       <= GAP_PICK - 1'b1;
                after_gap_q <= ST_PICK;
              end
            endcase
          end
        end

        ST_GAP: begin
          csel_key_valid_sw0 <= 1'b0;
          gap_q              <= gap_q - 1'b1;
          if (gap_q == {GAP_W{1'b0}}) begin
            state_q      <= after_gap_q;
            step_q       <= {STEP_W{1'b0}};
            pick_left_q  <= {COUNT_W{1'b0}};
            pick_begin_q <= 1'b1;
          end
        end

        ST_PICK: begin
          kind_sw0_q <= KIND_PICK;
          last_sw0_q <= 1'b0;
          if (pick_left_q != {COUNT_W{1'b0}}) begin
            csel_key_valid_sw0 <= 1'b1;
            first_sw0_q        <= 1'b0;
            step_first_sw0_q   <= 1'b0;
            pick_left_q        <= pick_left_q - 1'b1;
          end else if (pend_q != {STEPS{1'b0}}) begin
            csel_key_valid_sw0 <= 1'b1;
            csel_key_step_sw0  <= next_pick_step;
            first_sw0_q        <= pick_begin_q;
            step_first_sw0_q   <= 1'b1;
            pick_left_q        <= kept_q[next_pick_step*COUNT_W+:COUNT_W] - 1'b1;
            pick_begin_q       <= 1'b0;
          end else begin
            csel_key_valid_sw0 <= 1'b0;
            state_q            <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          csel_key_valid_sw0 <= 1'b0;
          if (!pipe_busy) begin
            state_q   <= ST_IDLE;
            csel_done <= 1'b1;
          end
        end

        default: begin
          csel_key_valid_sw0 <= 1'b0;
          state_q            <= ST_IDLE;
        end
      endcase
    end
  end

  // Steps not yet picked, set by the count table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {STEPS{1'b0}};
    end else if (csel_start && state_q == ST_IDLE) begin
      pend_q <= {STEPS{1'b0}};
    end else begin
      if (valid_k2_q) begin
        pend_q[step_k2_q] <= (kept_q_next != {COUNT_W{1'b0}});
      end
      if (state_q == ST_PICK && pick_left_q == {COUNT_W{1'b0}} && pend_q != {STEPS{1'b0}}) begin
        pend_q[next_pick_step] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // SW1 to SW3: tags and key value
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sw1_q <= 1'b0;
      valid_sw2_q <= 1'b0;
      valid_sw3_q <= 1'b0;
    end else begin
      valid_sw1_q <= csel_key_valid_sw0;
      valid_sw2_q <= valid_sw1_q;
      valid_sw3_q <= valid_sw2_q;
    end
  end

  always @(posedge clk) begin
    kind_sw1_q       <= kind_sw0_q;
    first_sw1_q      <= first_sw0_q;
    last_sw1_q       <= last_sw0_q;
    step_first_sw1_q <= step_first_sw0_q;
    step_sw1_q       <= csel_key_step_sw0;
    kind_sw2_q       <= kind_sw1_q;
    first_sw2_q      <= first_sw1_q;
    last_sw2_q       <= last_sw1_q;
    step_first_sw2_q <= step_first_sw1_q;
    step_sw2_q       <= step_sw1_q;
    kind_sw3_q       <= kind_sw2_q;
    first_sw3_q      <= first_sw2_q;
    last_sw3_q       <= last_sw2_q;
    step_first_sw3_q <= step_first_sw2_q;
    step_sw3_q       <= step_sw2_q;
    key_sw2_q        <= vpu_key_sw1;
    prior_sw2_q      <= ctx_prior_sw1;
    prior_sw3_q      <= prior_sw2_q;
  end

  // SW2: V = {class, k_v + 2047}, compared with T for the count and the pick
  genvar pos;
  generate
    for (pos = 0; pos < POSITIONS; pos = pos + 1) begin : g_key
      wire [ KEY_W-1:0] key;
      wire [POST_W-1:0] flip_cost;
      wire [   V_W-1:0] value;
      wire              marked;

      assign key = key_sw2_q[pos*KEY_W+:KEY_W];
      assign flip_cost = key[LBP_OSD_KEY_BEST] ? -key[POST_W-1:0] : key[POST_W-1:0];
      assign value = {~key[LBP_OSD_KEY_NEAR], flip_cost + KEY_OFFSET};
      assign marked = key[LBP_OSD_KEY_NEAR] | (osd_radius2 & key[LBP_OSD_KEY_FAR]);

      always @(posedge clk) begin
        v_sw3_q[pos*V_W+:V_W] <= value;
        mark_sw3_q[pos]       <= marked;
        best_sw3_q[pos]       <= key[LBP_OSD_KEY_BEST];
        below_sw3_q[pos]      <= marked & (keep_all_q | (value < threshold));
        equal_sw3_q[pos]      <= marked & ~keep_all_q & (value == threshold);
      end
    end
  endgenerate

  // ==========================================================================
  // Histogram H1 and H2
  // ==========================================================================
  // V splits into a coarse digit V[12:8], a middle digit V[7:3] and a fine
  // digit V[2:0]. Each later sweep counts only the keys whose upper digits
  // equal those already chosen, and the fine sweep uses bins 0 to 7.
  wire [POSITIONS*DIGIT_W-1:0] digit_h1;
  wire [        POSITIONS-1:0] counted_h1;
  wire [     BINS*COUNT_W-1:0] count_h1;

  generate
    for (pos = 0; pos < POSITIONS; pos = pos + 1) begin : g_digit
      wire [    V_W-1:0] value;
      wire [DIGIT_W-1:0] coarse;
      wire [DIGIT_W-1:0] middle;
      wire [ FINE_W-1:0] fine;

      assign value = v_sw3_q[pos*V_W+:V_W];
      assign coarse = value[V_W-1-:DIGIT_W];
      assign middle = value[FINE_W+:DIGIT_W];
      assign fine = value[FINE_W-1:0];
      assign digit_h1[pos*DIGIT_W+:DIGIT_W] = middle_sw3 ? middle :
          fine_sw3 ? {{(DIGIT_W - FINE_W) {1'b0}}, fine} : coarse;
      assign counted_h1[pos] = mark_sw3_q[pos] &
          (~(middle_sw3 | fine_sw3) | ((coarse == coarse_q) & (middle_sw3 | (middle == middle_q))));
    end
  endgenerate

  genvar bin;
  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin
      wire [POSITIONS-1:0] match;
      wire [  COUNT_W-1:0] total;

      for (pos = 0; pos < POSITIONS; pos = pos + 1) begin : g_match
        assign match[pos] = counted_h1[pos] & (digit_h1[pos*DIGIT_W+:DIGIT_W] == bin);
      end

      assign count_h1[bin*COUNT_W+:COUNT_W] = count_ones(match);
      assign total = add_sat(bin_q[bin*COUNT_W+:COUNT_W], count_h2_q[bin*COUNT_W+:COUNT_W]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bin_q[bin*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if ((csel_start && state_q == ST_IDLE) || valid_s4_q) begin
          bin_q[bin*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (valid_h2_q) begin
          bin_q[bin*COUNT_W+:COUNT_W] <= total;
        end
      end
    end
  endgenerate

  // The fine sweep skips S1 to S3, because its bins all lie in group 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_h2_q  <= 1'b0;
      last_h2_q   <= 1'b0;
      valid_s1_q  <= 1'b0;
      middle_s1_q <= 1'b0;
      fine_s4_q   <= 1'b0;
    end else begin
      valid_h2_q <= hist_sw3;
      last_h2_q  <= hist_sw3 & last_sw3_q;
      valid_s1_q <= valid_h2_q & last_h2_q & (kind_h2_q != KIND_FINE);
      fine_s4_q  <= valid_h2_q & last_h2_q & (kind_h2_q == KIND_FINE);
      if (valid_h2_q & last_h2_q) begin
        middle_s1_q <= (kind_h2_q == KIND_MIDDLE);
      end
    end
  end

  always @(posedge clk) begin
    count_h2_q <= count_h1;
    kind_h2_q  <= kind_sw3_q;
  end

  // ==========================================================================
  // S1 to S4: digit search
  // ==========================================================================
  // Counts saturate at 64, which keeps every comparison with the need exact
  wire [GROUPS*COUNT_W-1:0] group_s1;
  wire [GROUPS*COUNT_W-1:0] prefix_s2;
  wire [       COUNT_W-1:0] need;
  wire [        GROUPS-1:0] reach_s3;
  wire [       GROUP_W-1:0] group_s3;
  wire [       COUNT_W-1:0] below_s3;
  wire [ GROUP*COUNT_W-1:0] bins_s4;
  wire [       COUNT_W-1:0] base_s4;
  wire [       GROUP_W-1:0] group_s4;
  wire [       COUNT_W-1:0] remain_s4;
  wire [ GROUP*LOCAL_W-1:0] local_s4;
  wire [         GROUP-1:0] reach_s4;
  wire [         BIN_W-1:0] bin_s4;
  wire [       COUNT_W-1:0] below_s4;

  assign need = FULL - below_digits_q;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [COUNT_W-1:0] sum01;
      wire [COUNT_W-1:0] sum23;
      wire [COUNT_W-1:0] sum45;
      wire [COUNT_W-1:0] sum67;

      assign sum01 = add_sat(
          bin_q[(group*GROUP+0)*COUNT_W+:COUNT_W], bin_q[(group*GROUP+1)*COUNT_W+:COUNT_W]
      );
      assign sum23 = add_sat(
          bin_q[(group*GROUP+2)*COUNT_W+:COUNT_W], bin_q[(group*GROUP+3)*COUNT_W+:COUNT_W]
      );
      assign sum45 = add_sat(
          bin_q[(group*GROUP+4)*COUNT_W+:COUNT_W], bin_q[(group*GROUP+5)*COUNT_W+:COUNT_W]
      );
      assign sum67 = add_sat(
          bin_q[(group*GROUP+6)*COUNT_W+:COUNT_W], bin_q[(group*GROUP+7)*COUNT_W+:COUNT_W]
      );
      assign group_s1[group*COUNT_W+:COUNT_W] = add_sat(
          add_sat(sum01, sum23), add_sat(sum45, sum67)
      );
      assign reach_s3[group] = (prefix_s3_q[group*COUNT_W+:COUNT_W] >= need);
    end
  endgenerate

  // S2: prefix over the four groups, two levels
  wire [COUNT_W-1:0] pair01_s2;
  wire [COUNT_W-1:0] pair23_s2;

  assign pair01_s2 = add_sat(group_s2_q[0*COUNT_W+:COUNT_W], group_s2_q[1*COUNT_W+:COUNT_W]);
  assign pair23_s2 = add_sat(group_s2_q[2*COUNT_W+:COUNT_W], group_s2_q[3*COUNT_W+:COUNT_W]);
  assign prefix_s2[0*COUNT_W+:COUNT_W] = group_s2_q[0*COUNT_W+:COUNT_W];
  assign prefix_s2[1*COUNT_W+:COUNT_W] = pair01_s2;
  assign prefix_s2[2*COUNT_W+:COUNT_W] = add_sat(pair01_s2, group_s2_q[2*COUNT_W+:COUNT_W]);
  assign prefix_s2[3*COUNT_W+:COUNT_W] = add_sat(pair01_s2, pair23_s2);

  // S3: first group whose prefix reaches the need
  reg [GROUP_W-1:0] group_pick;
  integer group_index;

  always @(*) begin
    group_pick = {GROUP_W{1'b0}};
    for (group_index = GROUPS - 1; group_index >= 0; group_index = group_index - 1) begin
      if (reach_s3[group_index]) group_pick = group_index[GROUP_W-1:0];
    end
  end

  wire [GROUP_W-1:0] group_ahead_s3;

  assign group_s3 = group_pick;
  assign group_ahead_s3 = group_s3 - 1'b1;
  assign below_s3 = (group_s3 == {GROUP_W{1'b0}}) ? {COUNT_W{1'b0}} :
      prefix_s3_q[group_ahead_s3*COUNT_W+:COUNT_W];

  // S4: first bin of the group reaching the need, exact sums within the group.
  // The fine sweep reads group 0 straight from the counters.
  assign bins_s4 = fine_s4_q ? bin_q[0+:GROUP*COUNT_W] : group_bins_s4_q;
  assign base_s4 = fine_s4_q ? {COUNT_W{1'b0}} : below_s4_q;
  assign group_s4 = fine_s4_q ? {GROUP_W{1'b0}} : group_s4_q;
  assign remain_s4 = need - base_s4;

  generate
    for (group = 0; group < GROUP; group = group + 1) begin : g_local
      reg [LOCAL_W-1:0] sum;
      integer part;

      always @(*) begin
        sum = {LOCAL_W{1'b0}};
        for (part = 0; part <= group; part = part + 1) begin
          sum = sum + {{BIN_W{1'b0}}, bins_s4[part*COUNT_W+:COUNT_W]};
        end
      end

      assign local_s4[group*LOCAL_W+:LOCAL_W] = sum;
      assign reach_s4[group] = (sum >= {{BIN_W{1'b0}}, remain_s4});
    end
  endgenerate

  reg [BIN_W-1:0] bin_pick;
  integer bin_index;

  always @(*) begin
    bin_pick = {BIN_W{1'b0}};
    for (bin_index = GROUP - 1; bin_index >= 0; bin_index = bin_index - 1) begin
      if (reach_s4[bin_index]) bin_pick = bin_index[BIN_W-1:0];
    end
  end

  wire [BIN_W-1:0] bin_ahead_s4;

  assign bin_s4 = bin_pick;
  assign bin_ahead_s4 = bin_s4 - 1'b1;
  assign below_s4 = base_s4 + ((bin_s4 == {BIN_W{1'b0}}) ? {COUNT_W{1'b0}} :
      local_s4[bin_ahead_s4*LOCAL_W+:COUNT_W]);

  // The count below the chosen digits adds up over the coarse and middle
  // sweeps, and the fine sweep leaves Q = need - below
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q     <= 1'b0;
      valid_s3_q     <= 1'b0;
      valid_s4_q     <= 1'b0;
      middle_s2_q    <= 1'b0;
      middle_s3_q    <= 1'b0;
      middle_s4_q    <= 1'b0;
      keep_all_q     <= 1'b0;
      coarse_q       <= {DIGIT_W{1'b0}};
      middle_q       <= {DIGIT_W{1'b0}};
      fine_q         <= {FINE_W{1'b0}};
      below_digits_q <= {COUNT_W{1'b0}};
      quota_q        <= {COUNT_W{1'b0}};
    end else begin
      valid_s2_q  <= valid_s1_q;
      valid_s3_q  <= valid_s2_q;
      valid_s4_q  <= valid_s3_q;
      middle_s2_q <= middle_s1_q;
      middle_s3_q <= middle_s2_q;
      middle_s4_q <= middle_s3_q;
      if (valid_s3_q && !middle_s3_q) begin
        keep_all_q <= (prefix_s3_q[(GROUPS-1)*COUNT_W+:COUNT_W] < FULL);
      end
      if (csel_start && state_q == ST_IDLE) begin
        below_digits_q <= {COUNT_W{1'b0}};
      end else if (valid_s4_q && !middle_s4_q) begin
        coarse_q       <= {group_s4, bin_s4};
        below_digits_q <= below_s4;
      end else if (valid_s4_q && middle_s4_q) begin
        middle_q       <= {group_s4, bin_s4};
        below_digits_q <= below_s4 + below_digits_q;
      end
      if (fine_s4_q) begin
        fine_q  <= bin_s4;
        quota_q <= need - below_s4;
      end
    end
  end

  always @(posedge clk) begin
    group_s2_q      <= group_s1;
    prefix_s3_q     <= prefix_s2;
    group_s4_q      <= group_s3;
    below_s4_q      <= below_s3;
    group_bins_s4_q <= bin_q[group_s3*GROUP*COUNT_W+:GROUP*COUNT_W];
  end

  // ==========================================================================
  // Count sweep: kept keys of each step
  // ==========================================================================
  assign below_count_sw3 = count_ones(below_sw3_q);
  assign equal_count_sw3 = count_ones(equal_sw3_q);
  assign quota_k2 = first_k2_q ? quota_q : count_left_q;
  assign equal_take_k2 = (equal_k2_q < quota_k2) ? equal_k2_q : quota_k2;
  assign kept_q_next = below_k2_q + equal_take_k2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_k2_q   <= 1'b0;
      count_left_q <= {COUNT_W{1'b0}};
    end else begin
      valid_k2_q <= count_sw3;
      if (valid_k2_q) begin
        count_left_q <= quota_k2 - equal_take_k2;
      end
    end
  end

  always @(posedge clk) begin
    first_k2_q <= first_sw3_q;
    step_k2_q  <= step_sw3_q;
    below_k2_q <= below_count_sw3;
    equal_k2_q <= equal_count_sw3;
    if (valid_k2_q) begin
      kept_q[step_k2_q*COUNT_W+:COUNT_W] <= kept_q_next;
    end
  end

  // ==========================================================================
  // Picker
  // ==========================================================================
  // Equal keys stay eligible while the quota lasts, so the first Q_s equal
  // keys of a step are taken in position order
  wire    [POSITIONS-1:0] taken_pick;
  wire    [  COUNT_W-1:0] quota_pick;
  wire    [POSITIONS-1:0] eligible_pick;
  wire    [POSITIONS-1:0] onehot_pick;
  wire                    equal_pick;
  wire    [    POS_W-1:0] position_pick;
  reg     [      V_W-1:0] value_pick;
  reg                     best_pick;
  reg     [  PRIOR_W-1:0] prior_pick;
  integer                 select;

  assign taken_pick = step_first_sw3_q ? {POSITIONS{1'b0}} : taken_q;
  assign quota_pick = first_sw3_q ? quota_q : pick_quota_q;
  assign eligible_pick = (below_sw3_q | (equal_sw3_q & {POSITIONS{quota_pick != {COUNT_W{1'b0}}}})) &
      ~taken_pick;
  assign onehot_pick = eligible_pick & (~eligible_pick + 1'b1);
  assign equal_pick = |(onehot_pick & equal_sw3_q);
  assign position_pick = position_of(onehot_pick);

  always @(*) begin
    value_pick = {V_W{1'b0}};
    best_pick  = 1'b0;
    prior_pick = {PRIOR_W{1'b0}};
    for (select = 0; select < POSITIONS; select = select + 1) begin
      value_pick = value_pick | ({V_W{onehot_pick[select]}} & v_sw3_q[select*V_W+:V_W]);
      best_pick = best_pick | (onehot_pick[select] & best_sw3_q[select]);
      prior_pick = prior_pick |
          ({PRIOR_W{onehot_pick[select]}} & prior_sw3_q[select*PRIOR_W+:PRIOR_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q      <= {POSITIONS{1'b0}};
      pick_quota_q <= {COUNT_W{1'b0}};
      insert_q     <= 1'b0;
    end else begin
      insert_q <= pick_sw3 & (eligible_pick != {POSITIONS{1'b0}});
      if (pick_sw3) begin
        taken_q      <= taken_pick | onehot_pick;
        pick_quota_q <= quota_pick - {{(COUNT_W - 1) {1'b0}}, equal_pick};
      end
    end
  end

  always @(posedge clk) begin
    insert_v_q     <= value_pick;
    insert_index_q <= {step_sw3_q, position_pick};
    insert_best_q  <= best_pick;
    insert_prior_q <= prior_pick;
  end

  // ==========================================================================
  // Sorter
  // ==========================================================================
  // An equal V goes behind, because keys arrive in sweep index order
  wire [COLS-1:0] ahead;

  genvar col;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_entry
      wire               shift;
      wire               prev_valid;
      wire [    V_W-1:0] prev_v;
      wire [  VAR_W-1:0] prev_index;
      wire               prev_best;
      wire [PRIOR_W-1:0] prev_prior;

      assign ahead[col] = ~entry_valid_q[col] | (insert_v_q < entry_v_q[col*V_W+:V_W]);
      if (col == 0) begin : g_head
        assign shift      = 1'b0;
        assign prev_valid = 1'b0;
        assign prev_v     = {V_W{1'b0}};
        assign prev_index = {VAR_W{1'b0}};
        assign prev_best  = 1'b0;
        assign prev_prior = {PRIOR_W{1'b0}};
      end else begin : g_tail
        assign shift      = ahead[col-1];
        assign prev_valid = entry_valid_q[col-1];
        assign prev_v     = entry_v_q[(col-1)*V_W+:V_W];
        assign prev_index = entry_index_q[(col-1)*VAR_W+:VAR_W];
        assign prev_best  = entry_best_q[col-1];
        assign prev_prior = entry_prior_q[(col-1)*PRIOR_W+:PRIOR_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_valid_q[col] <= 1'b0;
        end else if (csel_start && state_q == ST_IDLE) begin
          entry_valid_q[col] <= 1'b0;
        end else if (insert_q && (shift || ahead[col])) begin
          entry_valid_q[col] <= shift ? prev_valid : 1'b1;
        end
      end

      always @(posedge clk) begin
        if (insert_q && shift) begin
          entry_v_q[col*V_W+:V_W]             <= prev_v;
          entry_index_q[col*VAR_W+:VAR_W]     <= prev_index;
          entry_best_q[col]                   <= prev_best;
          entry_prior_q[col*PRIOR_W+:PRIOR_W] <= prev_prior;
        end else if (insert_q && ahead[col]) begin
          entry_v_q[col*V_W+:V_W]             <= insert_v_q;
          entry_index_q[col*VAR_W+:VAR_W]     <= insert_index_q;
          entry_best_q[col]                   <= insert_best_q;
          entry_prior_q[col*PRIOR_W+:PRIOR_W] <= insert_prior_q;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csel_count <= {COUNT_W{1'b0}};
    end else if (csel_start && state_q == ST_IDLE) begin
      csel_count <= {COUNT_W{1'b0}};
    end else if (insert_q) begin
      csel_count <= csel_count + 1'b1;
    end
  end

  assign csel_index = entry_index_q;
  assign csel_flip  = entry_best_q;
  assign csel_prior = entry_prior_q;

endmodule
