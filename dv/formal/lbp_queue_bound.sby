# ============================================================================
# lbp_queue_bound.sby : OUT and route queue occupancy bound
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 44
reach: skip 40

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
prove: read_slang -I . -D CHECK_BOUND lbp_sched.v lbp_stall.v lbp_queue_bound_formal.sv --top lbp_queue_bound_formal
reach: read_slang -I . -D CHECK_REACH lbp_sched.v lbp_stall.v lbp_queue_bound_formal.sv --top lbp_queue_bound_formal
prep -top lbp_queue_bound_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_sched.v
../../rtl/core/lbp_stall.v
lbp_queue_bound_formal.sv
