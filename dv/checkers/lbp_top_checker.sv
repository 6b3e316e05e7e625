// ============================================================================
// lbp_top_checker.sv : cover points across units of lbp_top
// ============================================================================

module lbp_top_checker #(
    parameter int LEG_W     = 5,
    parameter int OP_W      = 3,
    parameter int PRIORS    = 64,
    parameter int MSG_W     = 8,
    parameter int HOLD_LIMIT = 69
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_active,
    input logic                    swap_pending,
    input logic                    host_load_start,
    input logic                    ctx_swap_done,
    input logic                    leg_ctx_busy,
    input logic                    cmt_ctx_busy,
    input logic                    m_res_tvalid,
    input logic                    m_res_tready,
    input logic                    leg_sweep_valid_sw0,
    input logic [        OP_W-1:0] leg_sweep_op_sw0,
    input logic [PRIORS*MSG_W-1:0] ctx_prior_sw1,
    input logic                    leg_win_done,
    input logic                    leg_win_error,
    input logic [       LEG_W-1:0] leg_win_legs,
    input logic [       LEG_W-1:0] host_cfg_legs,
    input logic                    sch_stall
);

  localparam logic [OP_W-1:0] OP_INIT = 1;
  localparam logic [MSG_W-1:0] PRIOR_ZERO = 8'h00;
  localparam logic [MSG_W-1:0] PRIOR_POS_MAX = 8'h7f;
  localparam logic [MSG_W-1:0] PRIOR_NEG_MAX = 8'h81;
  localparam int MAX_LEGS = 16;

  // --------------------------------------------------------------------------
  // Hold bound
  // --------------------------------------------------------------------------
  // A legal table never holds a read at HZ for more than 69 cycles (64
  // segments in flight), well inside the watchdog limit
  int unsigned hold_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_run <= 0;
    end else begin
      hold_run <= sch_stall ? hold_run + 1 : 0;
    end
  end

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sch_stall |-> hold_run < HOLD_LIMIT)
  else $error("read held at HZ for more than %0d cycles", HOLD_LIMIT);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Priors are sampled at SW1 of an INIT step, where the store presents them
  logic init_sw1;
  logic prior_zero_sw1;
  logic prior_saturated_sw1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_sw1 <= 1'b0;
    end else begin
      init_sw1 <= leg_sweep_valid_sw0 && leg_sweep_op_sw0 == OP_INIT;
    end
  end

  always_comb begin
    prior_zero_sw1 = 1'b0;
    prior_saturated_sw1 = 1'b0;
    for (int index = 0; index < PRIORS; index++) begin
      if (ctx_prior_sw1[index*MSG_W+:MSG_W] == PRIOR_ZERO) prior_zero_sw1 = 1'b1;
      if (ctx_prior_sw1[index*MSG_W+:MSG_W] inside {PRIOR_POS_MAX, PRIOR_NEG_MAX}) begin
        prior_saturated_sw1 = 1'b1;
      end
    end
  end

  c_prior_zero : cover property (@(posedge clk) disable iff (!rst_n) init_sw1 && prior_zero_sw1);
  c_prior_saturated : cover property (@(posedge clk) disable iff (!rst_n)
      init_sw1 && prior_saturated_sw1);

  // Legs
  c_sixteen_legs : cover property (@(posedge clk) disable iff (!rst_n)
      leg_win_done && !leg_win_error && int'(leg_win_legs) == MAX_LEGS);
  c_stop_on_solutions : cover property (@(posedge clk) disable iff (!rst_n)
      leg_win_done && !leg_win_error && leg_win_legs < host_cfg_legs);

  // Contexts and loads
  c_swap_in_flight_backpressure : cover property (@(posedge clk) disable iff (!rst_n)
      swap_pending && (leg_ctx_busy || cmt_ctx_busy) && m_res_tvalid && !m_res_tready);
  c_swap_window_boundary : cover property (@(posedge clk) disable iff (!rst_n)
      ctx_swap_done && job_active);
  c_load_during_decode : cover property (@(posedge clk) disable iff (!rst_n)
      host_load_start && job_active && leg_ctx_busy);

endmodule
