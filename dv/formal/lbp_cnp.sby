# ============================================================================
# lbp_cnp.sby : check-node message range proofs
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . lbp_cnp.v lbp_cnp_formal.sv --top lbp_cnp_formal
prep -top lbp_cnp_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_cnp.v
lbp_cnp_formal.sv
