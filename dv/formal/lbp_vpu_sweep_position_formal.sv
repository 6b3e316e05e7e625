// ============================================================================
// lbp_vpu_sweep_position_formal.sv : formal harness for lbp_vpu_sweep_position
// ============================================================================

module lbp_vpu_sweep_position_formal #(
    parameter int STEPS  = 16,
    parameter int STEP_W = 4,
    parameter int POST_W = 12
) (
    input logic                    clk,
    input logic [      STEP_W-1:0] step_sw1,
    input logic [STEPS*POST_W-1:0] post_choices,
    input logic [       STEPS-1:0] cand_choices,
    input logic [             7:0] prior_sw1,
    input logic [             7:0] gamma_sw1,
    input logic                    load_sw1,
    input logic                    load_sw2,
    input logic                    init_sw3
);

  localparam logic [POST_W-1:0] POST_WRAP = {1'b1, {(POST_W - 1) {1'b0}}};

  logic              cand_sw1;
  logic [POST_W-1:0] value_sw3;

  lbp_vpu_sweep_position dut (
      .clk         (clk),
      .step_sw1    (step_sw1),
      .post_choices(post_choices),
      .cand_choices(cand_choices),
      .prior_sw1   (prior_sw1),
      .gamma_sw1   (gamma_sw1),
      .load_sw1    (load_sw1),
      .load_sw2    (load_sw2),
      .init_sw3    (init_sw3),
      .cand_sw1    (cand_sw1),
      .value_sw3   (value_sw3)
  );

  // Priors are checked by the loader, and posteriors come from the banks
  always @(*) assume (prior_sw1 != 8'h80);

  // The pipeline loads in order: SW1 then SW2, and SW3 uses what SW2 loaded
  logic loaded_sw2 = 1'b0;
  logic loaded_sw3 = 1'b0;

  always @(posedge clk) begin
    if (load_sw1) loaded_sw2 <= 1'b1;
    if (load_sw2) loaded_sw3 <= loaded_sw2;
  end

  // Properties
  always @(posedge clk) begin
    if (loaded_sw3) p_value_range : assert (value_sw3 != POST_WRAP);
  end

endmodule
