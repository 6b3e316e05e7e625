# ============================================================================
# lbp_sol_select.sby : selector weight, rank order and found count
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . lbp_sol_select.v lbp_sol_select_formal.sv --top lbp_sol_select_formal
prep -top lbp_sol_select_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_sol_select.v
lbp_sol_select_harness.svh
lbp_sol_select_formal.sv
