# ============================================================================
# lbp_sched.sby : scheduler read and write order, bounded
# ============================================================================

[tasks]
reads
order
count

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
reads: read_slang -I . -D CHECK_READS lbp_sched.v lbp_sched_formal.sv --top lbp_sched_formal
order: read_slang -I . -D CHECK_ORDER lbp_sched.v lbp_sched_formal.sv --top lbp_sched_formal
count: read_slang -I . -D CHECK_COUNT lbp_sched.v lbp_sched_formal.sv --top lbp_sched_formal
prep -top lbp_sched_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_sched.v
lbp_sched_formal.sv
