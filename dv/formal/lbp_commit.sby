# ============================================================================
# lbp_commit.sby : result stream and record FIFO proofs
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . lbp_fifo.v lbp_ram_2p.v lbp_commit_obs.v lbp_commit.v lbp_commit_formal.sv --top lbp_commit_formal
prep -top lbp_commit_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/common/lbp_fifo.v
../../rtl/common/lbp_ram_2p.v
../../rtl/core/lbp_commit_obs.v
../../rtl/core/lbp_commit.v
lbp_commit_harness.svh
lbp_commit_formal.sv
