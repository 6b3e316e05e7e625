# ============================================================================
# lbp_edge_mem.sby : write routing queue order proof
# ============================================================================

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -I . lbp_ram_2p.v lbp_stall.v lbp_edge_mem.v lbp_edge_mem_formal.sv --top lbp_edge_mem_formal
prep -top lbp_edge_mem_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/common/lbp_ram_2p.v
../../rtl/core/lbp_stall.v
../../rtl/core/lbp_edge_mem.v
lbp_edge_mem_formal.sv
