# ============================================================================
# lbp_converged_sched.sby : converged decision of a layered run
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . lbp_sched.v lbp_stall.v lbp_converged_sched_formal.sv --top lbp_converged_sched_formal
cover: read_slang -I . -D SHORT_SECTIONS lbp_sched.v lbp_stall.v lbp_converged_sched_formal.sv --top lbp_converged_sched_formal
prep -top lbp_converged_sched_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_sched.v
../../rtl/core/lbp_stall.v
lbp_sched_harness.svh
lbp_sched_reference.svh
lbp_converged_sched_formal.sv
