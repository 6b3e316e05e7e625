// ============================================================================
// lbp_vpu_bank_checker.sv : bound assertions for lbp_vpu_bank
// ============================================================================

module lbp_vpu_bank_checker #(
    parameter int COUNT_W = 4,
    parameter int STEP_W  = 9
) (
    clk,
    rst_n,
    hz_entry,
    hz_read,
    read_fold,
    wb_en,
    wb_entry,
    wb_layered,
    wb_step,
    upd_en,
    upd_entry,
    sw_en,
    sw_entry,
    sum_all,
    count_all
);

`include "lbp_build.vh"
`include "lbp_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [LBP_ENTRY_W-1:0] hz_entry;
  input logic hz_read;
  input logic read_fold;
  input logic wb_en;
  input logic [LBP_ENTRY_W-1:0] wb_entry;
  input logic wb_layered;
  input logic [STEP_W-1:0] wb_step;
  input logic upd_en;
  input logic [LBP_ENTRY_W-1:0] upd_entry;
  input logic sw_en;
  input logic [LBP_ENTRY_W-1:0] sw_entry;
  input logic [LBP_ENTRIES*LBP_DELTA_W-1:0] sum_all;
  input logic [LBP_ENTRIES*COUNT_W-1:0] count_all;

  // ==========================================================================
  // D of every entry, one cycle ahead
  // ==========================================================================
  // D moves only by a sweep or update step, a fold at HZ, or the write-back
  // of a bank whose WB enable is set. The write adds R' - R to D, or starts
  // the new sum when the entry folds in the same cycle.
  logic [LBP_ENTRIES*LBP_DELTA_W-1:0] sum_next;
  logic [LBP_ENTRIES*LBP_DELTA_W-1:0] sum_expect_q;
  logic [            LBP_ENTRIES-1:0] moved;
  logic [            LBP_ENTRIES-1:0] moved_q;
  logic                               expect_valid_q;
  logic [            LBP_ENTRIES-1:0] still_bad;
  logic [            LBP_ENTRIES-1:0] write_bad;

  always_comb begin
    for (int entry = 0; entry < LBP_ENTRIES; entry++) begin
      automatic logic [LBP_DELTA_W-1:0] sum = sum_all[entry*LBP_DELTA_W+:LBP_DELTA_W];
      automatic logic [LBP_DELTA_W-1:0] step = LBP_DELTA_W'($signed(wb_step));
      automatic logic write = wb_en && int'(wb_entry) == entry;
      automatic logic fold = hz_read && read_fold && int'(hz_entry) == entry;
      automatic logic clear = (sw_en && int'(sw_entry) == entry) ||
          (upd_en && int'(upd_entry) == entry);
      moved[entry] = write || fold || clear;
      if (clear) sum = '0;
      else if (fold) sum = write ? step : '0;
      else if (write) sum = sum + step;
      sum_next[entry*LBP_DELTA_W+:LBP_DELTA_W] = sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
    end else begin
      expect_valid_q <= 1'b1;
      sum_expect_q   <= sum_next;
      moved_q        <= moved;
    end
  end

  always_comb begin
    for (int entry = 0; entry < LBP_ENTRIES; entry++) begin
      automatic logic same = sum_all[entry*LBP_DELTA_W+:LBP_DELTA_W] ==
          sum_expect_q[entry*LBP_DELTA_W+:LBP_DELTA_W];
      still_bad[entry] = expect_valid_q && !moved_q[entry] && !same;
      write_bad[entry] = expect_valid_q && moved_q[entry] && !same;
    end
  end

  a_sum_still : assert property (@(posedge clk) disable iff (!rst_n)
      still_bad == '0);
  a_sum_write : assert property (@(posedge clk) disable iff (!rst_n)
      write_bad == '0);

  // ==========================================================================
  // Pending reads
  // ==========================================================================
  // A layered write retires a read of its own entry, including the ORed
  // entry of a conflicting segment, which its HZ read counted
  a_count_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      wb_en && wb_layered |-> count_all[wb_entry*COUNT_W+:COUNT_W] != '0);

endmodule
