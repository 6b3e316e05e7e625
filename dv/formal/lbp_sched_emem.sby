# ============================================================================
# lbp_sched_emem.sby : message store order, holds and pass length
# ============================================================================

[tasks]
rdwr
hold
cover_rdwr
cover_hold

[options]
rdwr: mode prove
rdwr: depth 2
hold: mode prove
hold: depth 10
cover_rdwr: mode cover
cover_rdwr: depth 15
cover_rdwr: vcd off
cover_hold: mode cover
cover_hold: depth 18

[engines]
smtbmc bitwuzla

[script]
rdwr: read_slang -I . lbp_ram_stub.sv lbp_sched.v lbp_edge_mem.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
hold: read_slang -I . -D CHECK_HOLD -D NO_EDGE_MEM lbp_sched.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
cover_rdwr: read_slang -I . lbp_ram_stub.sv lbp_sched.v lbp_edge_mem.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
cover_hold: read_slang -I . -D NO_EDGE_MEM lbp_sched.v lbp_sched_emem_formal.sv --top lbp_sched_emem_formal
prep -top lbp_sched_emem_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_sched.v
../../rtl/core/lbp_edge_mem.v
lbp_ram_stub.sv
lbp_sched_reference.svh
lbp_sched_emem_formal.sv
