// ============================================================================
// lbp_fifo.v : synchronous FIFO in flops or RAM, full throughput
// ============================================================================

module lbp_fifo #(
    parameter WIDTH   = 64,
    parameter DEPTH   = 4,
    parameter USE_RAM = 0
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
  generate
    if (USE_RAM) begin : g_ram
      // Every entry is written to the RAM, and the head is kept beside it.
      // The RAM reads the next entry in the cycle that pops the head, so the
      // new head is its read data one cycle later. An entry that becomes the
      // head as it is pushed skips the RAM, whose write lands too late.
      reg              head_from_ram_q;
      reg  [WIDTH-1:0] head_q;
      wire [WIDTH-1:0] ram_rd_data;
      wire             ram_rd_en;
      wire [PTR_W-1:0] ram_rd_addr;
      wire             head_load;

      assign ram_rd_en   = fifo_pop & (fifo_count_q > COUNT_ONE);
      assign ram_rd_addr = fifo_rd_ptr_q + PTR_ONE;
      assign head_load   = fifo_push & (fifo_count_q == (fifo_pop ? COUNT_ONE : {COUNT_W{1'b0}}));

      lbp_ram_2p #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_store (
          .clk    (clk),
          .rd_en  (ram_rd_en),
          .rd_addr(ram_rd_addr),
          .rd_data(ram_rd_data),
          .wr_en  (fifo_push),
          .wr_addr(fifo_wr_ptr_q),
          .wr_data(in_data)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_from_ram_q <= 1'b0;
        end else begin
          head_from_ram_q <= ram_rd_en;
        end
      end

      always @(posedge clk) begin
        if (head_load) begin
          head_q <= in_data;
        end else if (head_from_ram_q) begin
          head_q <= ram_rd_data;
        end
      end

      assign out_data = head_from_ram_q ? ram_rd_data : head_q;
    end else begin : g_flops
      reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (fifo_push) begin
          fifo_mem[fifo_wr_ptr_q] <= in_data;
        end
      end

      assign out_data = fifo_mem[fifo_rd_ptr_q];
    end
  endgenerate

  assign out_valid = fifo_valid_q;
  assign count     = fifo_count_q;

endmodule
