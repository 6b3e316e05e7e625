// ============================================================================
// lbp_sol_select.v : candidate weight, ranking and best selection
// ============================================================================

module lbp_sol_select (
    clk,
    rst_n,
    leg_win_start,
    leg_sweep_valid_sw0,
    leg_sweep_op_sw0,
    leg_sweep_last_sw0,
    ctx_prior_sw1,
    vpu_cand_sw1,
    vpu_apply_sw3,
    leg_sel_req,
    leg_sel_unsat,
    leg_osd_active,
    osd_sel_req,
    osd_sel_unsat,
    osd_sweep_valid_sw0,
    osd_sweep_op_sw0,
    osd_sweep_last_sw0,
    sel_done,
    sel_flip,
    sel_found,
    sel_best_unsat,
    sel_best_weight
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POSITIONS = LBP_SWEEP_VARS;
  localparam integer PRIOR_W = LBP_MSG_W;
  localparam integer GROUPS = 8;
  localparam integer GROUP_SIZE = POSITIONS / GROUPS;
  localparam integer PART_W = PRIOR_W + 3;
  localparam integer STEP_W = PART_W + 3;
  localparam integer WEIGHT_W = LBP_WEIGHT_W;
  localparam integer UNSAT_W = LBP_UNSAT_W;
  localparam integer LEG_W = LBP_LEG_W;

  localparam [LEG_W-1:0] LEG_ONE = 1;
  localparam [LEG_W-1:0] FOUND_MAX = LBP_MAX_LEGS[LEG_W-1:0];

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire leg_win_start;
  input wire leg_sweep_valid_sw0;
  input wire [LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  input wire leg_sweep_last_sw0;
  input wire [POSITIONS*PRIOR_W-1:0] ctx_prior_sw1;
  input wire [POSITIONS-1:0] vpu_cand_sw1;
  input wire [POSITIONS-1:0] vpu_apply_sw3;
  input wire leg_sel_req;
  input wire [UNSAT_W-1:0] leg_sel_unsat;
  input wire leg_osd_active;
  input wire osd_sel_req;
  input wire [UNSAT_W-1:0] osd_sel_unsat;
  input wire osd_sweep_valid_sw0;
  input wire [LBP_SWEEP_OP_W-1:0] osd_sweep_op_sw0;
  input wire osd_sweep_last_sw0;
  output wire sel_done;
  output wire sel_flip;
  output wire [LEG_W-1:0] sel_found;
  output wire [UNSAT_W-1:0] sel_best_unsat;
  output wire [WEIGHT_W-1:0] sel_best_weight;

  // --------------------------------------------------------------------------
  // Balanced sums of eight
  // --------------------------------------------------------------------------
  function [PART_W-1:0] tree8_part;
    input [8*PART_W-1:0] terms;
    begin
      tree8_part = ((terms[0*PART_W+:PART_W] + terms[1*PART_W+:PART_W]) +
                    (terms[2*PART_W+:PART_W] + terms[3*PART_W+:PART_W])) +
                   ((terms[4*PART_W+:PART_W] + terms[5*PART_W+:PART_W]) +
                    (terms[6*PART_W+:PART_W] + terms[7*PART_W+:PART_W]));
    end
  endfunction

  function [STEP_W-1:0] tree8_step;
    input [8*STEP_W-1:0] terms;
    begin
      tree8_step = ((terms[0*STEP_W+:STEP_W] + terms[1*STEP_W+:STEP_W]) +
                    (terms[2*STEP_W+:STEP_W] + terms[3*STEP_W+:STEP_W])) +
                   ((terms[4*STEP_W+:STEP_W] + terms[5*STEP_W+:STEP_W]) +
                    (terms[6*STEP_W+:STEP_W] + terms[7*STEP_W+:STEP_W]));
    end
  endfunction

  // ==========================================================================
  // SW0: leg-end and apply steps enter the weight pipeline
  // ==========================================================================
  // A step is the first of its sweep when the previous leg-end or apply
  // step was the last one
  reg                       sweep_open_q;
  reg                       valid_sw1_q;
  reg                       first_sw1_q;
  reg                       apply_sw1_q;

  wire                      sweep_valid_sw0;
  wire [LBP_SWEEP_OP_W-1:0] sweep_op_sw0;
  wire                      sweep_last_sw0;
  wire                      step_sw0;
  wire                      apply_sw0;

  // Sweep of the leg controller or the post-processor
  assign sweep_valid_sw0 = leg_sweep_valid_sw0 | (leg_osd_active & osd_sweep_valid_sw0);
  assign sweep_op_sw0 = leg_osd_active ?
      (osd_sweep_valid_sw0 ? osd_sweep_op_sw0 : LBP_SWEEP_NONE) : leg_sweep_op_sw0;
  assign sweep_last_sw0 = leg_sweep_last_sw0 |
      (leg_osd_active & osd_sweep_valid_sw0 & osd_sweep_last_sw0);

  assign step_sw0 = sweep_valid_sw0 & (sweep_op_sw0 == LBP_SWEEP_LEG_END);
  assign apply_sw0 = sweep_valid_sw0 & (sweep_op_sw0 == LBP_SWEEP_APPLY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_open_q <= 1'b0;
      valid_sw1_q  <= 1'b0;
      first_sw1_q  <= 1'b0;
      apply_sw1_q  <= 1'b0;
    end else begin
      valid_sw1_q <= step_sw0;
      apply_sw1_q <= apply_sw0;
      if (step_sw0 || apply_sw0) begin
        first_sw1_q  <= ~sweep_open_q;
        sweep_open_q <= ~sweep_last_sw0;
      end
    end
  end

  // ==========================================================================
  // Apply steps: priors held until the written bits return at SW3
  // ==========================================================================
  // The apply bit is formed two stages after the candidate bit of a leg-end
  // step, so the step joins the group sums two cycles later with its own
  // copy of the priors. The select is kept once a group to bound its load.
  reg [POSITIONS*PRIOR_W-1:0] apply_prior_sw2_q;
  reg [POSITIONS*PRIOR_W-1:0] apply_prior_sw3_q;
  reg                         apply_sw2_q;
  reg                         apply_sw3_q;
  reg                         apply_first_sw2_q;
  reg                         apply_first_sw3_q;
  reg [           GROUPS-1:0] apply_select_sw3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_sw2_q       <= 1'b0;
      apply_sw3_q       <= 1'b0;
      apply_first_sw2_q <= 1'b0;
      apply_first_sw3_q <= 1'b0;
    end else begin
      apply_sw2_q       <= apply_sw1_q;
      apply_sw3_q       <= apply_sw2_q;
      apply_first_sw2_q <= first_sw1_q;
      apply_first_sw3_q <= apply_first_sw2_q;
    end
  end

  // The keep attribute stops synthesis from merging the group copies back
  // into one net
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_select_sw3_q <= {GROUPS{1'b0}};
    end else begin
      apply_select_sw3_q <= {GROUPS{apply_sw2_q}};
    end
  end

  // The copies load in every cycle, so no enable fans out to their 1,024
  // bits. They are read only under the apply valid bits.
  always @(posedge clk) begin
    apply_prior_sw2_q <= ctx_prior_sw1;
    apply_prior_sw3_q <= apply_prior_sw2_q;
  end

  // ==========================================================================
  // SW1 (apply: SW3): priors of set bits, summed in groups of eight
  // ==========================================================================
  wire [GROUPS*PART_W-1:0] part_sw1;
  reg  [GROUPS*PART_W-1:0] part_sw2_q;
  reg                      valid_sw2_q;
  reg                      first_sw2_q;
  wire                     part_valid;
  wire                     part_first;

  genvar group;
  genvar member;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_part
      wire [GROUP_SIZE*PART_W-1:0] masked;
      for (member = 0; member < GROUP_SIZE; member = member + 1) begin : g_member
        localparam integer POS = group * GROUP_SIZE + member;
        wire [PRIOR_W-1:0] prior = apply_select_sw3_q[group] ?
            apply_prior_sw3_q[POS*PRIOR_W+:PRIOR_W] : ctx_prior_sw1[POS*PRIOR_W+:PRIOR_W];
        wire bit_set = apply_select_sw3_q[group] ? vpu_apply_sw3[POS] : vpu_cand_sw1[POS];
        assign masked[member*PART_W+:PART_W] = bit_set ?
            {{(PART_W - PRIOR_W) {prior[PRIOR_W-1]}}, prior} : {PART_W{1'b0}};
      end
      assign part_sw1[group*PART_W+:PART_W] = tree8_part(masked);
    end
  endgenerate

  assign part_valid = valid_sw1_q | apply_sw3_q;
  assign part_first = (valid_sw1_q & first_sw1_q) | (apply_sw3_q & apply_first_sw3_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sw2_q <= 1'b0;
      first_sw2_q <= 1'b0;
    end else begin
      valid_sw2_q <= part_valid;
      first_sw2_q <= part_first;
    end
  end

  always @(posedge clk) begin
    if (part_valid) begin
      part_sw2_q <= part_sw1;
    end
  end

  // ==========================================================================
  // SW2: step sum
  // ==========================================================================
  wire [GROUPS*STEP_W-1:0] part_wide_sw2;
  wire [       STEP_W-1:0] step_sw2;
  reg  [       STEP_W-1:0] step_sw3_q;
  reg                      valid_sw3_q;
  reg                      first_sw3_q;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_widen
      wire [PART_W-1:0] part = part_sw2_q[group*PART_W+:PART_W];
      assign part_wide_sw2[group*STEP_W+:STEP_W] = {{(STEP_W - PART_W) {part[PART_W-1]}}, part};
    end
  endgenerate

  assign step_sw2 = tree8_step(part_wide_sw2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sw3_q <= 1'b0;
      first_sw3_q <= 1'b0;
    end else begin
      valid_sw3_q <= valid_sw2_q;
      first_sw3_q <= first_sw2_q;
    end
  end

  always @(posedge clk) begin
    if (valid_sw2_q) begin
      step_sw3_q <= step_sw2;
    end
  end

  // ==========================================================================
  // SW3: weight of the leg
  // ==========================================================================
  reg  [WEIGHT_W-1:0] weight_q;
  wire [WEIGHT_W-1:0] weight_base;

  assign weight_base = first_sw3_q ? {WEIGHT_W{1'b0}} : weight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= {WEIGHT_W{1'b0}};
    end else if (valid_sw3_q) begin
      weight_q <= weight_base + {{(WEIGHT_W - STEP_W) {step_sw3_q[STEP_W-1]}}, step_sw3_q};
    end
  end

  // ==========================================================================
  // Ranking
  // ==========================================================================
  // A request waits until no leg-end step is left in the weight pipeline.
  // Results change in the cycle that sel_done is high.
  reg                 req_pending_q;
  reg  [ UNSAT_W-1:0] req_unsat_q;
  reg                 req_osd_q;
  reg                 have_best_q;
  reg  [ UNSAT_W-1:0] best_unsat_q;
  reg  [WEIGHT_W-1:0] best_weight_q;
  reg  [   LEG_W-1:0] found_q;
  reg                 done_q;
  reg                 flip_q;

  wire                sel_req;
  wire [ UNSAT_W-1:0] sel_unsat;
  wire                leg_sel_osd;
  wire                drained;
  wire                decide;
  wire                fewer_unsat;
  wire                same_unsat;
  wire                lighter;
  wire                better;
  wire                satisfying;

  // Request of the leg controller or the post-processor
  assign sel_req = leg_sel_req | (leg_osd_active & osd_sel_req);
  assign sel_unsat = leg_osd_active ? osd_sel_unsat : leg_sel_unsat;
  assign leg_sel_osd = leg_osd_active & osd_sel_req;

  assign drained     = ~step_sw0 & ~valid_sw1_q & ~valid_sw2_q & ~valid_sw3_q & ~apply_sw0 &
      ~apply_sw1_q & ~apply_sw2_q & ~apply_sw3_q;
  assign decide = req_pending_q & drained;
  assign fewer_unsat = req_unsat_q < best_unsat_q;
  assign same_unsat = req_unsat_q == best_unsat_q;
  assign lighter = $signed(weight_q) < $signed(best_weight_q);
  assign better = ~have_best_q | fewer_unsat | (same_unsat & lighter);
  assign satisfying = req_unsat_q == {UNSAT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pending_q <= 1'b0;
      req_unsat_q   <= {UNSAT_W{1'b0}};
      req_osd_q     <= 1'b0;
      have_best_q   <= 1'b0;
      best_unsat_q  <= {UNSAT_W{1'b0}};
      best_weight_q <= {WEIGHT_W{1'b0}};
      found_q       <= {LEG_W{1'b0}};
      done_q        <= 1'b0;
      flip_q        <= 1'b0;
    end else if (leg_win_start) begin
      req_pending_q <= 1'b0;
      have_best_q   <= 1'b0;
      best_unsat_q  <= {UNSAT_W{1'b0}};
      best_weight_q <= {WEIGHT_W{1'b0}};
      found_q       <= {LEG_W{1'b0}};
      done_q        <= 1'b0;
      flip_q        <= 1'b0;
    end else begin
      done_q <= decide;
      flip_q <= decide & better;
      if (sel_req) begin
        req_pending_q <= 1'b1;
        req_unsat_q   <= sel_unsat;
        req_osd_q     <= leg_sel_osd;
      end else if (decide) begin
        req_pending_q <= 1'b0;
      end
      if (decide) begin
        if (better) begin
          have_best_q   <= 1'b1;
          best_unsat_q  <= req_unsat_q;
          best_weight_q <= weight_q;
        end
        // A post-processed candidate is ranked but is not a satisfying leg
        if (satisfying && !req_osd_q && found_q != FOUND_MAX) begin
          found_q <= found_q + LEG_ONE;
        end
      end
    end
  end

  assign sel_done        = done_q;
  assign sel_flip        = flip_q;
  assign sel_found       = found_q;
  assign sel_best_unsat  = best_unsat_q;
  assign sel_best_weight = best_weight_q;

endmodule
