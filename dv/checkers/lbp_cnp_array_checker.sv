// ============================================================================
// lbp_cnp_array_checker.sv : bound assertions for the check-node lanes
// ============================================================================

// Bound into every lbp_cnp instance of the array.
module lbp_cnp_array_checker #(
    parameter int SLOTS      = 8,
    parameter int MSG_W      = 8,
    parameter int MAG_W      = 7,
    parameter int DEPTH      = 64,
    parameter int COUNT_W    = 7,
    parameter int EDGE_IDX_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sch_valid_cn1,
    input logic                   sch_valid_cn2,
    input logic                   sch_valid_fn,
    input logic                   sch_valid_out,
    input logic                   sch_grp_last_out,
    input logic                   grp_first_cn1,
    input logic [      SLOTS-1:0] slot_valid_cn1,
    input logic [SLOTS*MSG_W-1:0] q8_cn1,
    input logic                   segq_in_ready,
    input logic                   segq_out_valid,
    input logic [    COUNT_W-1:0] segq_count,
    input logic                   rowq_in_ready,
    input logic                   rowq_out_valid,
    input logic [    COUNT_W-1:0] rowq_count,
    input logic [      MAG_W-1:0] row_min1,
    input logic [      MAG_W-1:0] row_min2,
    input logic [SLOTS*MSG_W-1:0] r_out,
    input logic                   grp_first_cn2,
    input logic [      SLOTS-1:0] slot_valid_cn2,
    input logic                   syn_bit_cn2,
    input logic [ EDGE_IDX_W-1:0] row_edge,
    input logic                   row_parity,
    input logic [      SLOTS-1:0] slot_valid_out
);

  localparam logic [MSG_W-1:0] MSG_MOST_NEGATIVE = {1'b1, {(MSG_W - 1) {1'b0}}};

  // Pops seen, read by testbenches to confirm the checker is bound
  int unsigned pops_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pops_checked <= 0;
    end else if (sch_valid_out) begin
      pops_checked <= pops_checked + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Message range
  // --------------------------------------------------------------------------
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_r_in_range : assert property (@(posedge clk) disable iff (!rst_n)
        sch_valid_out |-> r_out[slot*MSG_W+:MSG_W] != MSG_MOST_NEGATIVE)
    else $error("R' of slot %0d is -128", slot);

    a_r_known : assert property (@(posedge clk) disable iff (!rst_n)
        sch_valid_out |-> !$isunknown(r_out[slot*MSG_W+:MSG_W]));

    // Input contract of the posterior unit
    a_q8_in_range : assert property (@(posedge clk) disable iff (!rst_n)
        sch_valid_cn1 && slot_valid_cn1[slot] |-> q8_cn1[slot*MSG_W+:MSG_W] != MSG_MOST_NEGATIVE)
    else $error("Q8 of slot %0d is -128", slot);
  end

  // --------------------------------------------------------------------------
  // Invalid slots
  // --------------------------------------------------------------------------
  // Q8 of an invalid slot comes from an R that may never have been written,
  // such as that of an address whose every lane is padding. Such a slot
  // must not move the row state, and its own R' is zero.
  localparam logic [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};

  logic seg_empty_cn2;

  assign seg_empty_cn2 = sch_valid_cn2 && slot_valid_cn2 == '0;

  a_empty_segment_row_kept : assert property (@(posedge clk) disable iff (!rst_n)
      seg_empty_cn2 && !grp_first_cn2 |=>
      row_min1 == $past(row_min1) && row_min2 == $past(row_min2) &&
      row_edge == $past(row_edge) && row_parity == $past(row_parity))
  else $error("a segment with no valid slot changed the row state");

  a_empty_segment_row_start : assert property (@(posedge clk) disable iff (!rst_n)
      seg_empty_cn2 && grp_first_cn2 |=>
      row_min1 == MAG_MAX && row_min2 == MAG_MAX && row_parity == $past(syn_bit_cn2))
  else $error("a row started by a segment with no valid slot holds min1 %0d, min2 %0d",
              row_min1, row_min2);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_invalid_slot
    a_invalid_slot_r_zero : assert property (@(posedge clk) disable iff (!rst_n)
        sch_valid_out && !slot_valid_out[slot] |-> r_out[slot*MSG_W+:MSG_W] == '0)
    else $error("R' of invalid slot %0d is not zero", slot);
  end

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  a_segq_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_cn2 |-> segq_in_ready)
  else $error("segment pushed into a full queue");

  a_segq_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_out |-> segq_out_valid)
  else $error("segment popped from an empty queue");

  a_rowq_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_fn |-> rowq_in_ready)
  else $error("row pushed into a full queue");

  a_rowq_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_out && sch_grp_last_out |-> rowq_out_valid)
  else $error("row popped from an empty queue");

  // Every queued row still has its last segment queued
  a_rows_within_segments : assert property (@(posedge clk) disable iff (!rst_n)
      rowq_count <= segq_count)
  else $error("row queue holds %0d rows, segment queue %0d segments", rowq_count, segq_count);

  // FN follows CN2 of the row's last segment, which cannot have left yet
  a_fn_after_last_segment : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_fn |-> segq_count > rowq_count)
  else $error("FN with no segment of its row queued");

  a_segq_bound : assert property (@(posedge clk) disable iff (!rst_n)
      int'(segq_count) <= DEPTH);

  // --------------------------------------------------------------------------
  // Row state
  // --------------------------------------------------------------------------
  a_row_min_order : assert property (@(posedge clk) disable iff (!rst_n)
      row_min1 <= row_min2)
  else $error("row state min1 %0d above min2 %0d", row_min1, row_min2);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_segq_full : cover property (@(posedge clk) disable iff (!rst_n) int'(segq_count) == DEPTH);
  c_fn_and_first_merge : cover property (@(posedge clk) disable iff (!rst_n)
      sch_valid_fn && sch_valid_cn2);
  c_row_pop_after_fn : cover property (@(posedge clk) disable iff (!rst_n)
      sch_valid_fn ##1 sch_valid_out && sch_grp_last_out);

  // Row weight, summed over the segments of a group at CN1. A row is
  // counted when the next group starts, so the last row of a run is not.
  int row_weight;
  int seg_weight;

  assign seg_weight = $countones(slot_valid_cn1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_weight <= 0;
    end else if (sch_valid_cn1) begin
      row_weight <= grp_first_cn1 ? seg_weight : row_weight + seg_weight;
    end
  end

  c_row_weight_1 : cover property (@(posedge clk) disable iff (!rst_n)
      sch_valid_cn1 && grp_first_cn1 && row_weight == 1);
  c_row_weight_32 : cover property (@(posedge clk) disable iff (!rst_n)
      sch_valid_cn1 && grp_first_cn1 && row_weight == 32);

  // Equal minima below the largest magnitude, as FN reads them
  c_equal_minima : cover property (@(posedge clk) disable iff (!rst_n)
      sch_valid_fn && row_min1 == row_min2 && row_min2 != {MAG_W{1'b1}});

endmodule
