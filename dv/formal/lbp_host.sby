# ============================================================================
# lbp_host.sby : AXI4-Lite port and job queue proofs
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . lbp_fifo.v lbp_ram_2p.v lbp_host_axil.v lbp_host_stats.v lbp_host_status.v lbp_host.v lbp_host_formal.sv --top lbp_host_formal
prep -top lbp_host_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/common/lbp_fifo.v
../../rtl/common/lbp_ram_2p.v
../../rtl/core/lbp_host_axil.v
../../rtl/core/lbp_host_stats.v
../../rtl/core/lbp_host_status.v
../../rtl/core/lbp_host.v
lbp_host_formal.sv
