// ============================================================================
// lbp_ram_1p_checker.sv : bound assertions for lbp_ram_1p
// ============================================================================

module lbp_ram_1p_checker #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata
);

  a_enable_known : assert property (@(posedge clk) !$isunknown(en));
  a_write_known : assert property (@(posedge clk) en |-> !$isunknown(we));
  a_addr_known : assert property (@(posedge clk) en |-> !$isunknown(addr));
  a_addr_range : assert property (@(posedge clk) en |-> int'(addr) < DEPTH);
  a_wdata_known : assert property (@(posedge clk) en && we |-> !$isunknown(wdata));

endmodule
