// ============================================================================
// lbp_osd_index_checker.sv : bound assertions for lbp_osd_index
// ============================================================================

module lbp_osd_index_checker #(
    parameter int COLS    = 64,
    parameter int COL_W   = 6,
    parameter int COUNT_W = 7,
    parameter int VAR_W   = 10,
    parameter int BANKS   = 8,
    parameter int ENTRIES = 16,
    parameter int LAND    = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   idx_start,
    input logic [    COUNT_W-1:0] csel_count,
    input logic [ COLS*VAR_W-1:0] csel_index,
    input logic                   osd_index_wr,
    input logic [      VAR_W-1:0] osd_index_wr_id,
    input logic [      COL_W-1:0] osd_index_wr_col,
    input logic                   idx_busy,
    input logic                   idx_done
);

  // Physical ID of a sweep index, from the sweep order of the posterior
  // entries: step s, position k, plane k / 8, bank (s / 16) x 8 + k mod 8
  function automatic int physical_id(input int sweep_index);
    int step;
    int position;
    int plane;
    int bank;
    step = sweep_index / 64;
    position = sweep_index % 64;
    plane = position / 8;
    bank = (step / 16) * 8 + position % 8;
    return (plane * BANKS + bank) * ENTRIES + step % 16;
  endfunction

  int written;
  int since_end;
  bit running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written   <= 0;
      since_end <= -1;
      running   <= 1'b0;
    end else begin
      if (idx_start) begin
        written <= 0;
        running <= 1'b1;
      end else if (osd_index_wr) begin
        written <= written + 1;
      end
      if (idx_done) running <= 1'b0;
      if (idx_start && csel_count == 0) since_end <= 0;
      else if (osd_index_wr && written + 1 == int'(csel_count)) since_end <= 0;
      else if (since_end >= 0) since_end <= since_end + 1;
      if (idx_done) since_end <= -1;
    end
  end

  // No unknown control bits, and a write names a known entry
  a_osd_index_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({idx_busy, idx_done, osd_index_wr}) &&
          (!osd_index_wr || !$isunknown({osd_index_wr_id, osd_index_wr_col})));

  // Start and done handshake
  a_osd_index_start_idle : assert property (@(posedge clk) disable iff (!rst_n)
      idx_start |-> !idx_busy && !running);
  a_osd_index_done_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      idx_done |=> !idx_done);
  a_osd_index_inputs_stable : assert property (@(posedge clk) disable iff (!rst_n)
      running && !idx_start |-> $stable(csel_count) && $stable(csel_index));

  // Column j in order, one a cycle, with the ID of its sweep index
  a_osd_index_in_run : assert property (@(posedge clk) disable iff (!rst_n)
      osd_index_wr |-> running);
  a_osd_index_order : assert property (@(posedge clk) disable iff (!rst_n)
      osd_index_wr |-> int'(osd_index_wr_col) == written && written < int'(csel_count));
  a_osd_index_back_to_back : assert property (@(posedge clk) disable iff (!rst_n)
      osd_index_wr && written + 1 < int'(csel_count) |=> osd_index_wr);
  a_osd_index_id : assert property (@(posedge clk) disable iff (!rst_n)
      osd_index_wr |-> int'(osd_index_wr_id) ==
          physical_id(int'(csel_index[int'(osd_index_wr_col)*VAR_W+:VAR_W])));

  // Done when the last write has landed, after every column
  a_osd_index_done_count : assert property (@(posedge clk) disable iff (!rst_n)
      idx_done |-> written == int'(csel_count) && since_end == LAND - 1);
  a_osd_index_done_time : assert property (@(posedge clk) disable iff (!rst_n)
      since_end == LAND - 1 |-> idx_done);

  c_osd_index_none : cover property (@(posedge clk) idx_done && csel_count == 0);
  c_osd_index_full : cover property (@(posedge clk) idx_done && csel_count == COLS);

endmodule
