# ============================================================================
# lbp_converged_select.sby : converged flag from selector to record
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 34

[engines]
smtbmc yices

[script]
read_slang -I . lbp_fifo.v lbp_ram_2p.v lbp_commit_obs.v lbp_commit.v lbp_sol_select.v lbp_converged_select_formal.sv --top lbp_converged_select_formal
prep -top lbp_converged_select_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/common/lbp_fifo.v
../../rtl/common/lbp_ram_2p.v
../../rtl/core/lbp_commit_obs.v
../../rtl/core/lbp_commit.v
../../rtl/core/lbp_sol_select.v
lbp_sol_select_harness.svh
lbp_commit_harness.svh
lbp_converged_record.svh
lbp_converged_select_formal.sv
