// ============================================================================
// lbp_vpu_out_queue.v : show-ahead segment queue over a two-port RAM
// ============================================================================

module lbp_vpu_out_queue #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data
);

  localparam [ADDR_W-1:0] PTR_ONE = 1;

  reg  [ADDR_W-1:0] wr_ptr_q;
  reg  [ADDR_W-1:0] fetch_ptr_q;
  reg  [  ADDR_W:0] stored_q;
  reg               head_valid_q;
  wire              fetch;

  // Prefetch
  // The RAM output register is the head. A pop refetches in the same cycle,
  // so back-to-back pops see a new head every cycle.
  assign fetch = (~head_valid_q | pop) & (stored_q != {(ADDR_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {ADDR_W{1'b0}};
      fetch_ptr_q  <= {ADDR_W{1'b0}};
      stored_q     <= {(ADDR_W + 1) {1'b0}};
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + PTR_ONE;
      end
      if (fetch) begin
        fetch_ptr_q <= fetch_ptr_q + PTR_ONE;
      end
      case ({
        push, fetch
      })
        2'b10:   stored_q <= stored_q + {{ADDR_W{1'b0}}, 1'b1};
        2'b01:   stored_q <= stored_q - {{ADDR_W{1'b0}}, 1'b1};
        default: stored_q <= stored_q;
      endcase
      head_valid_q <= fetch | (head_valid_q & ~pop);
    end
  end

  assign head_valid = head_valid_q;

  // Storage
  lbp_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(fetch_ptr_q),
      .rd_data(head_data),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data)
  );

endmodule
