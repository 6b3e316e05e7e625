// ============================================================================
// lbp_vpu_checker.sv : bound assertions for lbp_vpu
// ============================================================================

module lbp_vpu_checker (
    clk,
    rst_n,
    host_cfg_flooding,
    sch_valid_out,
    sch_valid_wb,
    vpu_q8_cn1,
    vpu_hazard_hz,
    leg_sweep_valid_sw0,
    leg_sweep_op_sw0,
    post_all,
    bank_wb_en,
    bank_hz_set_pending,
    sw_en_sw3,
    upd_en_sw1,
    cap_en_sw1,
    push_cn1_q,
    queue_head_valid
);

`include "lbp_build.vh"
`include "lbp_defs.vh"

  localparam int PBANKS = LBP_PLANES * LBP_BANKS;
  localparam int MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;

  input logic clk;
  input logic rst_n;
  input logic host_cfg_flooding;
  input logic sch_valid_out;
  input logic sch_valid_wb;
  input logic [MSGS_W-1:0] vpu_q8_cn1;
  input logic [LBP_PLANES-1:0] vpu_hazard_hz;
  input logic leg_sweep_valid_sw0;
  input logic [LBP_SWEEP_OP_W-1:0] leg_sweep_op_sw0;
  input logic [LBP_VARS*LBP_POST_W-1:0] post_all;
  input logic [PBANKS-1:0] bank_wb_en;
  input logic [PBANKS-1:0] bank_hz_set_pending;
  input logic [PBANKS-1:0] sw_en_sw3;
  input logic upd_en_sw1;
  input logic cap_en_sw1;
  input logic push_cn1_q;
  input logic queue_head_valid;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic bit has_min_post(input logic [LBP_VARS*LBP_POST_W-1:0] posts);
    for (int index = 0; index < LBP_VARS; index++) begin
      if (posts[index*LBP_POST_W+:LBP_POST_W] == 12'h800) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit has_min_message(input logic [MSGS_W-1:0] word);
    for (int slot = 0; slot < LBP_LANE_SLOTS; slot++) begin
      if (word[slot*LBP_MSG_W+:LBP_MSG_W] == 8'h80) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A bank write is a WB write, a sweep write at SW3, an update step or a
  // capture
  function automatic bit bank_overload(input logic [PBANKS-1:0] wb, input logic [PBANKS-1:0] sweep,
                                       input logic update, input logic capture);
    for (int bank = 0; bank < PBANKS; bank++) begin
      if (int'(wb[bank]) + int'(sweep[bank]) + int'(update) + int'(capture) > 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Ranges
  // ==========================================================================
  // Posterior flops have no reset, so the range holds once an INIT sweep
  // has written every entry
  logic       init_seen;
  logic [3:0] since_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen  <= 1'b0;
      since_init <= '0;
    end else if (leg_sweep_valid_sw0 && leg_sweep_op_sw0 == LBP_SWEEP_INIT) begin
      init_seen  <= 1'b1;
      since_init <= '0;
    end else if (since_init != 4'hF) begin
      since_init <= since_init + 4'd1;
    end
  end

  a_post_range : assert property (@(posedge clk) disable iff (!rst_n)
      init_seen && since_init > LBP_SWEEP_LAT |-> !has_min_post(post_all));
  a_q8_range : assert property (@(posedge clk) disable iff (!rst_n)
      !has_min_message(vpu_q8_cn1));

  // ==========================================================================
  // Bank writes
  // ==========================================================================
  a_bank_one_write : assert property (@(posedge clk) disable iff (!rst_n)
      !bank_overload(bank_wb_en, sw_en_sw3, upd_en_sw1, cap_en_sw1));
  a_wb_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_wb |-> bank_wb_en == '0);

  // ==========================================================================
  // Flooding order has no interlock
  // ==========================================================================
  a_hazard_flooding : assert property (@(posedge clk) disable iff (!rst_n)
      host_cfg_flooding |-> vpu_hazard_hz == '0);
  a_pending_flooding : assert property (@(posedge clk) disable iff (!rst_n)
      host_cfg_flooding |-> bank_hz_set_pending == '0);

  // ==========================================================================
  // Sweep requests
  // ==========================================================================
  a_sweep_op : assert property (@(posedge clk) disable iff (!rst_n)
      leg_sweep_valid_sw0 |->
      leg_sweep_op_sw0 inside {LBP_SWEEP_INIT, LBP_SWEEP_UPDATE, LBP_SWEEP_CAPTURE,
                               LBP_SWEEP_LEG_END});

  // ==========================================================================
  // OUT queue
  // ==========================================================================
  int queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= 0;
    end else begin
      queued <= queued + int'(push_cn1_q) - int'(sch_valid_out);
    end
  end

  a_pop_has_head : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_out |-> queue_head_valid);
  a_pop_nonempty : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_out |-> queued > 0);
  a_queue_depth : assert property (@(posedge clk) disable iff (!rst_n)
      queued <= LBP_FLIGHT_DEPTH);

endmodule
