// ============================================================================
// lbp_axi_mem.sv : AXI4 read-only memory for table images
// ============================================================================

`include "lbp_seed.svh"

module lbp_axi_mem (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle,
    input  logic        arvalid,
    output logic        arready,
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic [ 2:0] arsize,
    input  logic [ 1:0] arburst,
    input  logic [ 3:0] arid,
    output logic        rvalid,
    input  logic        rready,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast,
    output logic [ 3:0] rid
);

  import lbp_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  // The queue is deeper than the master may use, so that an excess burst is
  // accepted and flagged by the port checker instead of being throttled here.
  localparam int          QUEUE_DEPTH      = 8;
  localparam int          MIN_LATENCY      = 1;
  localparam int          MAX_LATENCY      = 24;
  localparam int          GAP_PERCENT      = 20;
  localparam int          AR_STALL_PERCENT = 20;
  localparam int unsigned SEED_SALT        = 32'h6d65_6d00;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic [63:0] words[longint];
  bit          error_words[longint];

  longint      burst_address[$];
  int          burst_beats[$];
  logic [63:0] burst_start[$];
  int          beat_index = 0;

  int          stray_beats[$];
  int          stray_index = 0;
  bit          offer_stray = 1'b0;

  longint      hold_at = -1;
  bit          hold_released = 1'b0;
  longint      bursts_served = 0;
  longint      beats_served = 0;
  longint      unplaced_reads = 0;
  longint      stray_bursts_served = 0;
  int          bursts_dropped = 0;

  function automatic void place(input logic [31:0] address, input logic [63:0] data);
    if (address[2:0] != 3'd0) fail($sformatf("memory: image address %08h not aligned", address));
    words[longint'(address[31:3])] = data;
  endfunction

  // The beat of the given index (counted over every beat served) waits
  // until release_hold, and is then offered at the next edge without a gap
  function automatic void hold_at_beat(input longint beat);
    hold_at = beat;
  endfunction

  function automatic void release_hold();
    hold_at       = -1;
    hold_released = 1'b1;
  endfunction

  function automatic bit on_hold();
    return hold_at >= 0 && beats_served >= hold_at;
  endfunction

  // A burst that no AR requested, offered one beat a cycle ahead of any
  // requested beat, with RRESP OKAY and RLAST on its last beat
  function automatic void stray_burst(input int beats);
    if (beats < 1 || beats > 256) fail($sformatf("memory: stray burst of %0d beats", beats));
    stray_beats.push_back(beats);
  endfunction

  function automatic void mark_error(input logic [31:0] address);
    if (address[2:0] != 3'd0) fail($sformatf("memory: error address %08h not aligned", address));
    error_words[longint'(address[31:3])] = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  initial begin : p_serve
    bit          holding;
    logic [31:0] address;
    longint      word;

    process::self().srandom(lbp_seed_from_name(lbp_seed_name()) ^ SEED_SALT);
    arready = 1'b0;
    rvalid  = 1'b0;
    rdata   = {$urandom, $urandom};
    rresp   = 2'($urandom);
    rlast   = 1'b0;
    rid     = 4'd0;

    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        if (burst_beats.size() != 0) begin
          bursts_dropped += burst_beats.size();
          $display("[%0d] memory: reset drops %0d bursts", cycle, burst_beats.size());
        end
        burst_address.delete();
        burst_beats.delete();
        burst_start.delete();
        beat_index = 0;
        stray_beats.delete();
        stray_index = 0;
        offer_stray = 1'b0;
        hold_at = -1;
        hold_released = 1'b0;
        arready <= 1'b0;
        rvalid  <= 1'b0;
      end else begin

        // Address accepted
        if (arvalid && arready) begin
          burst_address.push_back(longint'(araddr));
          burst_beats.push_back(int'(arlen) + 1);
          burst_start.push_back(cycle + 64'($urandom_range(MAX_LATENCY, MIN_LATENCY)));
        end

        // Beat accepted
        if (rvalid && rready) begin
          beats_served++;
          if (offer_stray) begin
            stray_index++;
            if (stray_index == stray_beats[0]) begin
              void'(stray_beats.pop_front());
              stray_index = 0;
              stray_bursts_served++;
              $display("[%0d] memory: stray burst taken", cycle);
            end
          end else begin
            beat_index++;
            if (beat_index == burst_beats[0]) begin
              void'(burst_address.pop_front());
              void'(burst_beats.pop_front());
              void'(burst_start.pop_front());
              beat_index = 0;
              bursts_served++;
            end
          end
        end

        // Next beat: a stray beat without a gap, or else in burst order,
        // after the burst latency and a random gap
        holding = rvalid && !rready;
        if (!holding) begin
          offer_stray = stray_beats.size() != 0;
          if (offer_stray) begin
            rdata  <= {$urandom, $urandom};
            rresp  <= RESP_OKAY;
            rlast  <= stray_index == stray_beats[0] - 1;
            rvalid <= 1'b1;
          end else if (burst_beats.size() != 0 && cycle >= burst_start[0] && !on_hold() &&
              (hold_released || $urandom_range(99) >= GAP_PERCENT)) begin
            hold_released = 1'b0;
            address = 32'(burst_address[0] + 8 * longint'(beat_index));
            word = longint'(address[31:3]);
            if (words.exists(word)) begin
              rdata <= words[word];
            end else begin
              rdata <= '0;
              if (unplaced_reads == 0) begin
                $display("[%0d] memory: note, read of unplaced address %08h returns zero", cycle,
                         address);
              end
              unplaced_reads++;
            end
            rresp  <= error_words.exists(word) ? RESP_SLVERR : RESP_OKAY;
            rlast  <= beat_index == burst_beats[0] - 1;
            rvalid <= 1'b1;
          end else begin
            rvalid <= 1'b0;
            rdata  <= {$urandom, $urandom};
            rresp  <= 2'($urandom);
            rlast  <= 1'($urandom);
          end
        end

        arready <= burst_beats.size() < QUEUE_DEPTH && $urandom_range(99) >= AR_STALL_PERCENT;
      end
    end
  end

  // ARSIZE, ARBURST and ARID are checked by the port checker
  wire unused_ok = &{1'b0, arsize, arburst, arid};

endmodule
