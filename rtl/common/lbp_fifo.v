// ============================================================================
// lbp_fifo.v : synchronous flop FIFO, full throughput
// ============================================================================

module lbp_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  reg  [  WIDTH-1:0] fifo_mem        [0:DEPTH-1];
  reg  [  PTR_W-1:0] fifo_wr_ptr_q;
  reg  [  PTR_W-1:0] fifo_rd_ptr_q;
  reg  [COUNT_W-1:0] fifo_count_q;
  reg  [COUNT_W-1:0] fifo_count_next;
  reg                fifo_full_q;
  reg                fifo_valid_q;
  reg                fifo_open_q;
  wire               fifo_push;
  wire               fifo_pop;

  // Handshake
  // A full FIFO takes a push only in a cycle that also pops, so in_ready
  // follows out_ready combinationally while full. fifo_open_q keeps in_ready
  // low in reset and until the first clock edge that samples rst_n high.
  assign in_ready  = fifo_open_q & (~fifo_full_q | out_ready);
  assign fifo_push = in_valid & in_ready;
  assign fifo_pop  = fifo_valid_q & out_ready;

  // Occupancy
  always @(*) begin
    case ({
      fifo_push, fifo_pop
    })
      2'b10:   fifo_count_next = fifo_count_q + COUNT_ONE;
      2'b01:   fifo_count_next = fifo_count_q - COUNT_ONE;
      default: fifo_count_next = fifo_count_q;
    endcase
  end

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_open_q   <= 1'b0;
      fifo_wr_ptr_q <= {PTR_W{1'b0}};
      fifo_rd_ptr_q <= {PTR_W{1'b0}};
      fifo_count_q  <= {COUNT_W{1'b0}};
      fifo_full_q   <= 1'b0;
      fifo_valid_q  <= 1'b0;
    end else begin
      fifo_open_q  <= 1'b1;
      fifo_count_q <= fifo_count_next;
      fifo_full_q  <= fifo_count_next == COUNT_FULL;
      fifo_valid_q <= fifo_count_next != {COUNT_W{1'b0}};
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + PTR_ONE;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + PTR_ONE;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr_q] <= in_data;
    end
  end

  assign out_valid = fifo_valid_q;
  assign out_data  = fifo_mem[fifo_rd_ptr_q];
  assign count     = fifo_count_q;

endmodule
