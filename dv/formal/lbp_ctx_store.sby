# ============================================================================
# lbp_ctx_store.sby : context ownership and swap proofs
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . lbp_ram_stub.sv lbp_stall.v lbp_ctx_store.v lbp_ctx_store_formal.sv --top lbp_ctx_store_formal
prep -top lbp_ctx_store_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_stall.v
../../rtl/core/lbp_ctx_store.v
lbp_ram_stub.sv
lbp_ctx_store_formal.sv
