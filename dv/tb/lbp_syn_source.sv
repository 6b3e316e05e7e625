// ============================================================================
// lbp_syn_source.sv : AXI4-Stream syndrome source
// ============================================================================

`include "lbp_seed.svh"

module lbp_syn_source #(
    parameter int HALF_PERIOD = 1111
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata,
    output logic        tuser,
    output logic        tlast
);

  import lbp_tb_pkg::*;

  localparam int unsigned SEED_SALT = 32'h7379_6e00;

  // Beat as {TUSER, TLAST, TDATA}
  typedef logic [65:0] beat_t;

  beat_t  beats[$];
  int     stall_percent = 0;
  longint accepted = 0;
  longint dropped = 0;

  event   pushed;

  function automatic void push(input logic user, input logic last, input logic [63:0] data);
    beats.push_back({user, last, data});
    ->pushed;
  endfunction

  function automatic void set_stall(input int percent);
    stall_percent = percent;
  endfunction

  // Beats not yet accepted, including the one on the bus
  function automatic int pending();
    return beats.size();
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  // A beat on the bus is held until TREADY. Between beats, TVALID stays low for
  // a cycle with probability stall_percent, and the payload carries noise.
  initial begin : p_drive
    process::self().srandom(lbp_seed_from_name(lbp_seed_name()) ^ SEED_SALT);
    tvalid = 1'b0;
    tdata  = {$urandom, $urandom};
    tuser  = 1'($urandom);
    tlast  = 1'($urandom);

    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        if (beats.size() != 0) begin
          dropped += longint'(beats.size());
          $display("[%0d] syndrome source: reset drops %0d beats", cycle, beats.size());
        end
        beats.delete();
        tvalid <= 1'b0;
      end else begin
        if (tvalid && tready) begin
          accepted++;
          void'(beats.pop_front());
        end
        if (!tvalid || tready) begin
          if (beats.size() != 0 && $urandom_range(99) >= stall_percent) begin
            {tuser, tlast, tdata} <= beats[0];
            tvalid <= 1'b1;
          end else begin
            tvalid <= 1'b0;
            tdata  <= {$urandom, $urandom};
            tuser  <= 1'($urandom);
            tlast  <= 1'($urandom);
          end
        end
      end
    end
  end

  // A beat queued between clock edges is offered at once, so a stream that
  // follows a reset starts in the first cycle after it. At an edge the
  // driver above decides alone, because two processes writing TVALID in one
  // time step would race.
  initial begin : p_offer
    process::self().srandom(lbp_seed_from_name(lbp_seed_name()) ^ SEED_SALT ^ 32'h1);
    forever begin
      @(pushed);
      if (rst_n && !tvalid && beats.size() != 0 &&
          $time % (2 * 64'(HALF_PERIOD)) != 64'(HALF_PERIOD) &&
          $urandom_range(99) >= stall_percent) begin
        {tuser, tlast, tdata} <= beats[0];
        tvalid <= 1'b1;
      end
    end
  end

endmodule
