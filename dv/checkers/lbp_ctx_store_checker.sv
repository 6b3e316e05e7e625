// ============================================================================
// lbp_ctx_store_checker.sv : bound assertions for lbp_ctx_store
// ============================================================================

module lbp_ctx_store_checker (
    input logic clk,
    input logic rst_n,
    input logic ldr_shadow_inval,
    input logic ldr_shadow_set,
    input logic ldr_geom_wr,
    input logic ldr_desc_wr,
    input logic ldr_seg_wr,
    input logic ldr_prior_wr,
    input logic ldr_obs_wr,
    input logic host_swap_req,
    input logic leg_ctx_busy,
    input logic cmt_ctx_busy,
    input logic leg_win_done,
    input logic ctx_swap_done,
    input logic ctx_shadow_valid,
    input logic ctx_active_valid,
    input logic sch_ctx_rd_tf,
    input logic sweep_valid_sw0,
    input logic cmt_obs_rd
);

  logic swap_now;
  logic loader_writes;

  assign swap_now = host_swap_req && !leg_ctx_busy && !cmt_ctx_busy && !leg_win_done &&
      ctx_shadow_valid;
  assign loader_writes = ldr_shadow_inval || ldr_shadow_set || ldr_geom_wr || ldr_desc_wr ||
      ldr_seg_wr || ldr_prior_wr || ldr_obs_wr;

  // The internal reset can start low at power-on without a falling edge,
  // and then the flops reset only at the first clock edge, so that edge is
  // not checked
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_reset_quiet : assert property (@(posedge clk) reset_seen && !rst_n |->
      !ctx_swap_done && !ctx_shadow_valid && !ctx_active_valid);

  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({ctx_swap_done, ctx_shadow_valid, ctx_active_valid, sch_ctx_rd_tf}));

  // --------------------------------------------------------------------------
  // Swap
  // --------------------------------------------------------------------------
  // The swap is taken in the first cycle with a request, no reader and a
  // valid shadow, and only then
  a_swap_taken : assert property (@(posedge clk) disable iff (!rst_n) swap_now |=> ctx_swap_done);
  a_swap_cause : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_swap_done |-> $past(swap_now));
  a_swap_result : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_swap_done |-> ctx_active_valid && !ctx_shadow_valid);
  a_swap_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_swap_done |=> !ctx_swap_done);

  // The host never loads while a swap can be taken
  a_swap_no_load : assert property (@(posedge clk) disable iff (!rst_n)
      swap_now |-> !loader_writes);

  // The loader writes only an invalid shadow, which no swap can make active
  a_write_invalid_shadow : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_geom_wr || ldr_desc_wr || ldr_seg_wr || ldr_prior_wr || ldr_obs_wr |->
      !ctx_shadow_valid);

  // --------------------------------------------------------------------------
  // Valid flags
  // --------------------------------------------------------------------------
  a_inval : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_shadow_inval |=> !ctx_shadow_valid);
  a_set : assert property (@(posedge clk) disable iff (!rst_n)
      ldr_shadow_set |=> ctx_shadow_valid);
  a_active_kept : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_active_valid |=> ctx_active_valid);
  a_shadow_rise : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(ctx_shadow_valid) |-> $past(ldr_shadow_set));

  // Readers only read a valid active context. The read at TF is formed
  // here from the scheduler's issue terms, and the scheduler's checker
  // compares the same terms with its own issue.
  a_read_valid : assert property (@(posedge clk) disable iff (!rst_n)
      sch_ctx_rd_tf || sweep_valid_sw0 |-> ctx_active_valid);

  // The store reads the observable table with the context of the cycle
  // before the read, so no swap may fall in that cycle
  a_obs_read_valid : assert property (@(posedge clk) disable iff (!rst_n)
      cmt_obs_rd |-> $past(ctx_active_valid) && !$past(swap_now));

  c_swap_waited : cover property (@(posedge clk) disable iff (!rst_n)
      host_swap_req && ctx_shadow_valid && (leg_ctx_busy || cmt_ctx_busy || leg_win_done) ##1
      swap_now);

endmodule
