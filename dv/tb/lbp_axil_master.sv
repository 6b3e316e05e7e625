// ============================================================================
// lbp_axil_master.sv : AXI4-Lite register master
// ============================================================================

module lbp_axil_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  import lbp_tb_pkg::*;

  localparam int         MAX_DELAY   = 3;
  localparam int         DRIVE_DELAY = 1;
  localparam logic [1:0] RESP_OKAY   = 2'b00;

  int writes = 0;
  int reads = 0;
  bit start_at_once = 1'b0;

  // The next access starts every channel without delay, so that after a
  // reset it is offered in the first cycle
  function automatic void next_at_once();
    start_at_once = 1'b1;
  endfunction

  // Idle payloads carry noise so that a slave sampling without VALID shows up
  initial begin
    awvalid = 1'b0;
    awaddr  = 12'($urandom);
    wvalid  = 1'b0;
    wdata   = $urandom;
    wstrb   = 4'($urandom);
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    rready  = 1'b0;
  end

  // Half of the channel starts are immediate, the rest wait 1 to MAX_DELAY cycles
  function automatic int random_delay();
    if (start_at_once || $urandom_range(1) == 0) return 0;
    return int'($urandom_range(MAX_DELAY, 1));
  endfunction

  // --------------------------------------------------------------------------
  // Write
  // --------------------------------------------------------------------------
  // AW and W start independently, so either may be accepted first, and BREADY
  // may be raised before BVALID.
  //
  // Outputs are driven with blocking assignments DRIVE_DELAY after a clock
  // edge and inputs are sampled at the edge. Verilator commits nonblocking
  // assignments from different statements in statement order, not in
  // execution order, so a lowered VALID followed by a raised one in the same
  // time step would otherwise stay low.
  task automatic wait_edges(input int edges);
    if (edges != 0) begin
      repeat (edges) @(posedge clk);
      #(DRIVE_DELAY);
    end
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobe);
    int address_delay = random_delay();
    int data_delay = random_delay();
    int response_delay = random_delay();
    logic [1:0] response = RESP_OKAY;

    #(DRIVE_DELAY);
    fork
      begin
        wait_edges(address_delay);
        awaddr  = address;
        awvalid = 1'b1;
        do @(posedge clk); while (!awready);
        #(DRIVE_DELAY);
        awvalid = 1'b0;
        awaddr  = 12'($urandom);
      end
      begin
        wait_edges(data_delay);
        wdata  = data;
        wstrb  = strobe;
        wvalid = 1'b1;
        do @(posedge clk); while (!wready);
        #(DRIVE_DELAY);
        wvalid = 1'b0;
        wdata  = $urandom;
        wstrb  = 4'($urandom);
      end
      begin
        wait_edges(response_delay);
        bready = 1'b1;
        do @(posedge clk); while (!bvalid);
        response = bresp;
        #(DRIVE_DELAY);
        bready = 1'b0;
      end
    join

    writes++;
    start_at_once = 1'b0;
    if (response != RESP_OKAY) begin
      fail($sformatf("write of %03h answered with BRESP %0d", address, response));
    end
  endtask

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------
  task automatic read(input logic [11:0] address, output logic [31:0] data);
    int address_delay = random_delay();
    int response_delay = random_delay();
    logic [1:0] response = RESP_OKAY;
    logic [31:0] value = '0;

    #(DRIVE_DELAY);
    fork
      begin
        wait_edges(address_delay);
        araddr  = address;
        arvalid = 1'b1;
        do @(posedge clk); while (!arready);
        #(DRIVE_DELAY);
        arvalid = 1'b0;
        araddr  = 12'($urandom);
      end
      begin
        wait_edges(response_delay);
        rready = 1'b1;
        do @(posedge clk); while (!rvalid);
        value    = rdata;
        response = rresp;
        #(DRIVE_DELAY);
        rready = 1'b0;
      end
    join

    reads++;
    start_at_once = 1'b0;
    data = value;
    if (response != RESP_OKAY) begin
      fail($sformatf("read of %03h answered with RRESP %0d", address, response));
    end
  endtask

  // The script never overlaps an access with a reset, so a reset that lands
  // inside one is a testbench fault.
  always @(negedge rst_n) begin
    if (awvalid || wvalid || arvalid || bready || rready) begin
      fail("register access in progress when reset was asserted");
    end
  end

endmodule
