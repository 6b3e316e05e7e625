# ============================================================================
# lbp_sched_emem.sby : message store order, hold and pass length
# ============================================================================

[tasks]
store
hold
pass
cover_store
cover_progress

[options]
store: mode prove
store: depth 2
hold: mode prove
hold: depth 10
pass: mode prove
pass: depth 2
cover_store: mode cover
cover_store: depth 15
cover_store: vcd off
cover_progress: mode cover
cover_progress: depth 18

[engines]
smtbmc --nopresat bitwuzla

[script]
store: read_slang -I . lbp_ram_stub.sv lbp_sched.v lbp_stall.v lbp_edge_mem.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
cover_store: read_slang -I . lbp_ram_stub.sv lbp_sched.v lbp_stall.v lbp_edge_mem.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
hold: read_slang -I . -D CHECK_HOLD -D NO_EDGE_MEM lbp_sched.v lbp_stall.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
pass: read_slang -I . -D CHECK_PASS -D NO_EDGE_MEM lbp_sched.v lbp_stall.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
cover_progress: read_slang -I . -D CHECK_HOLD -D CHECK_PASS -D NO_EDGE_MEM lbp_sched.v lbp_stall.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
prep -top lbp_sched_emem_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_sched.v
../../rtl/core/lbp_stall.v
../../rtl/core/lbp_edge_mem.v
lbp_ram_stub.sv
lbp_sched_reference.svh
lbp_sched_emem_formal.sv
