// ============================================================================
// lbp_osd_select_checker.sv : bound assertions for lbp_osd_select
// ============================================================================

module lbp_osd_select_checker #(
    parameter int STEPS     = 16,
    parameter int STEP_W    = 4,
    parameter int POSITIONS = 64,
    parameter int KEY_W     = 15,
    parameter int POST_W    = 12,
    parameter int COLS      = 64,
    parameter int COUNT_W   = 7,
    parameter int V_W       = 13,
    parameter int VAR_W     = 10
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       csel_start,
    input logic                       osd_radius2,
    input logic                       csel_key_valid_sw0,
    input logic [         STEP_W-1:0] csel_key_step_sw0,
    input logic [                2:0] kind_sw0_q,
    input logic                       valid_sw1_q,
    input logic [                2:0] kind_sw1_q,
    input logic [POSITIONS*KEY_W-1:0] vpu_key_sw1,
    input logic                       pick_sw3,
    input logic [      POSITIONS-1:0] eligible_pick,
    input logic                       keep_all_q,
    input logic                       valid_k2_q,
    input logic                       first_k2_q,
    input logic [        COUNT_W-1:0] quota_q,
    input logic                       insert_q,
    input logic [            V_W-1:0] insert_v_q,
    input logic [          VAR_W-1:0] insert_index_q,
    input logic [           COLS-1:0] entry_valid_q,
    input logic [       COLS*V_W-1:0] entry_v_q,
    input logic [     COLS*VAR_W-1:0] entry_index_q,
    input logic                       csel_busy,
    input logic                       csel_done,
    input logic [        COUNT_W-1:0] csel_count
);

  localparam int KINDS = 5;
  localparam logic [2:0] KIND_COARSE = 3'd0;
  localparam logic [2:0] KIND_MIDDLE = 3'd1;
  localparam logic [2:0] KIND_FINE = 3'd2;
  localparam logic [2:0] KIND_COUNT = 3'd3;
  localparam logic [2:0] KIND_PICK = 3'd4;

  // Cycle budget of the selector's rows: three histogram sweeps, the count
  // sweep and the pick
  function automatic int budget(input int columns);
    return (STEPS + 7) + (STEPS + 5) + (STEPS + 3) + (STEPS + 5) + (columns + 5);
  endfunction

  function automatic int marked_in(input logic [POSITIONS*KEY_W-1:0] keys);
    int count = 0;
    for (int pos = 0; pos < POSITIONS; pos++) begin
      logic [KEY_W-1:0] key;
      key = keys[pos*KEY_W+:KEY_W];
      if (key[POST_W+1] || (osd_radius2 && key[POST_W+2])) count++;
    end
    return count;
  endfunction

  function automatic bit entries_sorted();
    for (int col = 0; col + 1 < COLS; col++) begin
      if (entry_valid_q[col+1]) begin
        if (!entry_valid_q[col]) return 1'b0;
        if (entry_v_q[col*V_W+:V_W] > entry_v_q[(col+1)*V_W+:V_W]) return 1'b0;
        if (entry_v_q[col*V_W+:V_W] == entry_v_q[(col+1)*V_W+:V_W] &&
            entry_index_q[col*VAR_W+:VAR_W] >= entry_index_q[(col+1)*VAR_W+:VAR_W])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Run bookkeeping: marked keys seen in the coarse sweep, inserts, steps of
  // each sweep, cycles since the start
  int       marked;
  int       inserts;
  int       cycles;
  int       sweep_steps[KINDS];
  int       last_index;
  int       last_pick_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked         <= 0;
      inserts        <= 0;
      cycles         <= 0;
      last_index     <= -1;
      last_pick_step <= -1;
      for (int kind = 0; kind < KINDS; kind++) sweep_steps[kind] <= 0;
    end else if (csel_start && !csel_busy) begin
      marked         <= 0;
      inserts        <= 0;
      cycles         <= 1;
      last_index     <= -1;
      last_pick_step <= -1;
      for (int kind = 0; kind < KINDS; kind++) sweep_steps[kind] <= 0;
    end else begin
      if (csel_busy) cycles <= cycles + 1;
      if (valid_sw1_q && kind_sw1_q == KIND_COARSE) marked <= marked + marked_in(vpu_key_sw1);
      if (insert_q) begin
        inserts    <= inserts + 1;
        last_index <= int'(insert_index_q);
      end
      if (csel_key_valid_sw0) begin
        sweep_steps[kind_sw0_q] <= sweep_steps[kind_sw0_q] + 1;
        if (kind_sw0_q == KIND_PICK) last_pick_step <= int'(csel_key_step_sw0);
      end
    end
  end

  // No unknown control bits
  a_osd_select_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({csel_busy, csel_done, csel_key_valid_sw0, insert_q, entry_valid_q}) &&
          (!csel_key_valid_sw0 || !$isunknown({csel_key_step_sw0, kind_sw0_q})) &&
          (!csel_done || !$isunknown(csel_count)));

  // Start and done handshake
  a_osd_select_start_idle : assert property (@(posedge clk) disable iff (!rst_n)
      csel_start |-> !csel_busy);
  a_osd_select_start_busy : assert property (@(posedge clk) disable iff (!rst_n)
      csel_start |=> csel_busy);
  a_osd_select_done_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      csel_done |-> !csel_busy ##1 !csel_done);
  a_osd_select_done_follows : assert property (@(posedge clk) disable iff (!rst_n)
      $fell(csel_busy) |-> csel_done);
  a_osd_select_radius_stable : assert property (@(posedge clk) disable iff (!rst_n)
      csel_busy |-> $stable(osd_radius2));

  // Sweep requests only while busy, the four full sweeps in step order
  a_osd_select_sweep_busy : assert property (@(posedge clk) disable iff (!rst_n)
      csel_key_valid_sw0 |-> csel_busy);
  a_osd_select_sweep_order : assert property (@(posedge clk) disable iff (!rst_n)
      csel_key_valid_sw0 && kind_sw0_q != KIND_PICK |->
          int'(csel_key_step_sw0) == sweep_steps[kind_sw0_q]);
  a_osd_select_sweep_whole : assert property (@(posedge clk) disable iff (!rst_n)
      csel_done |-> sweep_steps[KIND_COARSE] == STEPS && sweep_steps[KIND_MIDDLE] == STEPS &&
          sweep_steps[KIND_FINE] == STEPS && sweep_steps[KIND_COUNT] == STEPS &&
          sweep_steps[KIND_PICK] == int'(csel_count));

  // Pick reads in ascending step order, each finding a key to take
  a_osd_pick_ascending : assert property (@(posedge clk) disable iff (!rst_n)
      csel_key_valid_sw0 && kind_sw0_q == KIND_PICK |-> int'(csel_key_step_sw0) >= last_pick_step);
  a_osd_pick_hit : assert property (@(posedge clk) disable iff (!rst_n)
      pick_sw3 |-> eligible_pick != '0);
  a_osd_select_quota_range : assert property (@(posedge clk) disable iff (!rst_n)
      valid_k2_q && first_k2_q && !keep_all_q |-> quota_q >= 1 && quota_q <= COLS);

  // The sorter takes min(64, marked) keys, in ascending sweep index
  a_osd_keep_count : assert property (@(posedge clk) disable iff (!rst_n)
      (insert_q |-> int'(insert_index_q) > last_index && !entry_valid_q[COLS-1]) and
          (csel_done |-> inserts == (marked < COLS ? marked : COLS) &&
              int'(csel_count) == inserts));

  // Sorter entries stay in ascending (V, sweep index) order
  a_osd_sorted : assert property (@(posedge clk) disable iff (!rst_n) entries_sorted());

  // Cycle budget
  a_osd_select_cycles : assert property (@(posedge clk) disable iff (!rst_n)
      csel_done |-> cycles <= budget(int'(csel_count)));

  // Cover points
  c_osd_select_none : cover property (@(posedge clk) csel_done && csel_count == 0);
  c_osd_select_full : cover property (@(posedge clk) csel_done && csel_count == COLS);
  c_osd_select_over : cover property (@(posedge clk) csel_done && marked > COLS);
  c_osd_select_keep_all : cover property (@(posedge clk) csel_done && keep_all_q && marked > 0);
  c_osd_select_equal_v : cover property (@(posedge clk)
      insert_q && entry_valid_q[0] && insert_v_q == entry_v_q[V_W-1:0]);

endmodule
