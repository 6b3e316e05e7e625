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
  wire              stored_any;
  wire              fetch_idle;
  wire              fetch;
  wire [  ADDR_W:0] stored_pushed;
  wire [  ADDR_W:0] stored_pop;
  wire [  ADDR_W:0] stored_idle;

  // Prefetch
  // The RAM output register is the head. A pop refetches in the same cycle,
  // so back-to-back pops see a new head every cycle.
  assign stored_any = stored_q != {(ADDR_W + 1) {1'b0}};
  assign fetch_idle = ~head_valid_q & stored_any;
  assign fetch = pop ? stored_any : fetch_idle;

  // The pointers and counts select on pop late instead of reading the
  // fetch, because the fetch drives the read enable of every RAM tile.
  assign stored_pushed = stored_q + {{ADDR_W{1'b0}}, push};
  assign stored_pop = stored_pushed - {{ADDR_W{1'b0}}, stored_any};
  assign stored_idle = stored_pushed - {{ADDR_W{1'b0}}, fetch_idle};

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
      if (pop) begin
        fetch_ptr_q  <= fetch_ptr_q + {{(ADDR_W - 1) {1'b0}}, stored_any};
        stored_q     <= stored_pop;
        head_valid_q <= stored_any;
      end else begin
        fetch_ptr_q  <= fetch_ptr_q + {{(ADDR_W - 1) {1'b0}}, fetch_idle};
        stored_q     <= stored_idle;
        head_valid_q <= head_valid_q | stored_any;
      end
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
