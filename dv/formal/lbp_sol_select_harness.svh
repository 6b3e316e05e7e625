// ============================================================================
// lbp_sol_select_harness.svh : solution selector instance for formal
// ============================================================================

// Included in a formal harness that declares clk and rst_n and defines
// SELECT_INSTANCE as the name of the instance.

  // Selector inputs
  input logic leg_win_start;
  input logic leg_sweep_valid_sw0;
  input logic [LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  input logic leg_sweep_last_sw0;
  input logic [LBP_SWEEP_VARS*LBP_MSG_W-1:0] ctx_prior_sw1;
  input logic [LBP_SWEEP_VARS-1:0] vpu_cand_sw1;
  input logic leg_sel_req;
  input logic [LBP_UNSAT_W-1:0] leg_sel_unsat;

  // Selector outputs
  logic sel_done;
  logic sel_flip;
  logic [LBP_LEG_W-1:0] sel_found;
  logic [LBP_UNSAT_W-1:0] sel_best_unsat;
  logic [LBP_WEIGHT_W-1:0] sel_best_weight;

  // The post-processor's apply steps and selections are left out, so the
  // proofs cover the selector as the legs use it
  always @(*) begin
    if (rst_n) assume (!(leg_sweep_valid_sw0 && leg_sweep_op_sw0 == LBP_SWEEP_APPLY));
  end

  lbp_sol_select `SELECT_INSTANCE (
      .clk                (clk),
      .rst_n              (rst_n),
      .leg_win_start      (leg_win_start),
      .leg_sweep_valid_sw0(leg_sweep_valid_sw0),
      .leg_sweep_op_sw0   (leg_sweep_op_sw0),
      .leg_sweep_last_sw0 (leg_sweep_last_sw0),
      .ctx_prior_sw1      (ctx_prior_sw1),
      .vpu_cand_sw1       (vpu_cand_sw1),
      .vpu_apply_sw3      ({LBP_SWEEP_VARS{1'b0}}),
      .leg_sel_req        (leg_sel_req),
      .leg_sel_unsat      (leg_sel_unsat),
      .leg_osd_active     (1'b0),
      .osd_sel_req        (1'b0),
      .osd_sel_unsat      ({LBP_UNSAT_W{1'b0}}),
      .osd_sweep_valid_sw0(1'b0),
      .osd_sweep_op_sw0   (LBP_SWEEP_NONE),
      .osd_sweep_last_sw0 (1'b0),
      .sel_done           (sel_done),
      .sel_flip           (sel_flip),
      .sel_found          (sel_found),
      .sel_best_unsat     (sel_best_unsat),
      .sel_best_weight    (sel_best_weight)
  );

  // With no apply step and no post-processed request the apply stages stay
  // empty and every request counts, which closes the induction
  always @(posedge clk) begin
    if (rst_n) begin
      p_osd_idle :
      assert (!`SELECT_INSTANCE.apply_sw1_q && !`SELECT_INSTANCE.apply_sw2_q &&
              !`SELECT_INSTANCE.apply_sw3_q && `SELECT_INSTANCE.apply_select_sw3_q == '0 &&
              !`SELECT_INSTANCE.req_osd_q);
    end
  end

  `undef SELECT_INSTANCE
