// ============================================================================
// lbp_ram_2p_checker.sv : bound assertions for lbp_ram_2p
// ============================================================================

module lbp_ram_2p_checker #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 128,
    parameter int ADDR_W = 7
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data
);

  a_enables_known : assert property (@(posedge clk) !$isunknown({rd_en, wr_en}));
  a_rd_addr_known : assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));
  a_rd_addr_range : assert property (@(posedge clk) rd_en |-> int'(rd_addr) < DEPTH);
  a_wr_addr_known : assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));
  a_wr_addr_range : assert property (@(posedge clk) wr_en |-> int'(wr_addr) < DEPTH);
  a_wr_data_known : assert property (@(posedge clk) wr_en |-> !$isunknown(wr_data));

endmodule
