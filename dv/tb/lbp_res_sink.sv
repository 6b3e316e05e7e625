// ============================================================================
// lbp_res_sink.sv : AXI4-Stream result sink with backpressure
// ============================================================================

`include "lbp_seed.svh"

module lbp_res_sink (
    input  logic clk,
    input  logic rst_n,
    input  logic record_accept,
    output logic tready
);

  import lbp_tb_pkg::*;

  localparam int unsigned SEED_SALT = 32'h7265_7300;

  int     stall_percent = 0;
  longint records_accepted = 0;
  longint hold_after = -1;

  function automatic void set_stall(input int percent);
    stall_percent = percent;
  endfunction

  // TREADY stays low once the given number of records has been accepted
  function automatic void hold_after_records(input longint records);
    hold_after = records;
  endfunction

  function automatic void release_hold();
    hold_after = -1;
  endfunction

  function automatic bit holding();
    return hold_after >= 0 && records_accepted >= hold_after;
  endfunction

  // TREADY is low in a cycle with probability stall_percent, whether or not a
  // beat is offered, so backpressure also meets the first beat of a record.
  initial begin : p_drive
    process::self().srandom(lbp_seed_from_name(lbp_seed_name()) ^ SEED_SALT);
    tready = 1'b0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        tready     <= 1'b0;
        hold_after = -1;
      end else begin
        if (record_accept) records_accepted++;
        tready <= !holding() && $urandom_range(99) >= stall_percent;
      end
    end
  end

endmodule
