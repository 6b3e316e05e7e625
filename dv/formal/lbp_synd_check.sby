# ============================================================================
# lbp_synd_check.sby : syndrome checker count, fold and iteration result
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
# Yices did not finish the induction within the 600 s limit
smtbmc bitwuzla

[script]
read_slang -I . lbp_synd_check.v lbp_stall.v lbp_synd_check_formal.sv --top lbp_synd_check_formal
prep -top lbp_synd_check_formal

[files]
lbp_build.vh lbp_build_synd.vh
../../rtl/include/lbp_defs.vh
../../rtl/core/lbp_synd_check.v
../../rtl/core/lbp_stall.v
lbp_synd_check_formal.sv
