// ============================================================================
// lbp_ram_stub.sv : RAM wrappers with free read data for proofs
// ============================================================================

module lbp_ram_1p #(
    parameter int WIDTH     = 64,
    parameter int DEPTH     = 128,
    parameter int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
endmodule

module lbp_ram_2p #(
    parameter int WIDTH       = 64,
    parameter int DEPTH       = 128,
    parameter int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int SAME_BYPASS = 1,
    parameter int READ_HOLD   = 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);
endmodule
