# ============================================================================
# lbp_loader.sby : AXI4 read master and load window proofs
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . lbp_crc32.v lbp_loader.v lbp_loader_formal.sv --top lbp_loader_formal
prep -top lbp_loader_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_crc32.v
../../rtl/core/lbp_loader.v
lbp_loader_formal.sv
