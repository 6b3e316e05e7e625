// ============================================================================
// lbp_cnp_formal.sv : formal harness for lbp_cnp
// ============================================================================

module lbp_cnp_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] host_cfg_norm_a,
    input logic [  3:0] host_cfg_norm_b,
    input logic         sch_valid_rx,
    input logic         sch_valid_cn1,
    input logic         sch_grp_first_cn1,
    input logic         sch_valid_cn2,
    input logic         sch_grp_first_cn2,
    input logic [  7:0] emem_slot_valid_rx,
    input logic         chk_syn_bit_rx,
    input logic [ 63:0] vpu_q8_cn1,
    input logic         cnp_segq_out_valid,
    input logic [ 20:0] cnp_segq_head_out,
    input logic         cnp_rowq_out_valid,
    input logic [ 22:0] cnp_rowq_head_out
);

  logic [20:0] segq_entry_cn2;
  logic [22:0] rowq_entry_fn;
  logic [63:0] r_out;

  lbp_cnp dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_cfg_norm_a   (host_cfg_norm_a),
      .host_cfg_norm_b   (host_cfg_norm_b),
      .sch_valid_rx      (sch_valid_rx),
      .sch_valid_cn1     (sch_valid_cn1),
      .sch_grp_first_cn1 (sch_grp_first_cn1),
      .sch_valid_cn2     (sch_valid_cn2),
      .sch_grp_first_cn2 (sch_grp_first_cn2),
      .sch_valid_fn      (1'b0),
      .sch_valid_out     (1'b0),
      .sch_grp_last_out  (1'b0),
      .emem_slot_valid_rx(emem_slot_valid_rx),
      .chk_syn_bit_rx    (chk_syn_bit_rx),
      .vpu_q8_cn1        (vpu_q8_cn1),
      .cnp_segq_in_ready (1'b1),
      .cnp_segq_out_valid(cnp_segq_out_valid),
      .cnp_segq_count    (7'd0),
      .cnp_segq_head_out (cnp_segq_head_out),
      .cnp_rowq_in_ready (1'b1),
      .cnp_rowq_out_valid(cnp_rowq_out_valid),
      .cnp_rowq_count    (7'd0),
      .cnp_rowq_head_out (cnp_rowq_head_out),
      .cnp_segq_entry_cn2(segq_entry_cn2),
      .cnp_rowq_entry_fn (rowq_entry_fn),
      .cnp_r_out         (r_out)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Pipeline order of the scheduler: RX, CN1 and CN2 in consecutive cycles
  logic valid_cn1_expected = 1'b0;
  logic valid_cn2_expected = 1'b0;
  logic first_cn2_expected;

  always @(posedge clk) begin
    valid_cn1_expected <= rst_n && sch_valid_rx;
    valid_cn2_expected <= rst_n && sch_valid_cn1;
    first_cn2_expected <= sch_grp_first_cn1;
  end

  always @(*) begin
    assume (sch_valid_cn1 == valid_cn1_expected);
    assume (sch_valid_cn2 == valid_cn2_expected);
    if (sch_valid_cn2) assume (sch_grp_first_cn2 == first_cn2_expected);
  end

  // Properties
  // The queue heads come straight from the ports, so every R' pattern that
  // any queue content can give is checked.
  for (genvar slot = 0; slot < 8; slot++) begin : g_slot
    always @(posedge clk) begin
      if (rst_n) p_r_range : assert (r_out[slot*8+:8] != 8'h80);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_row_min_order : assert (dut.cnp_row_min1 <= dut.cnp_row_min2);
    end
  end

endmodule
