# ============================================================================
# lbp_vpu_interlock.sby : layered interlock order proof
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . lbp_stall.v lbp_vpu_bank.v lbp_vpu_interlock_formal.sv --top lbp_vpu_interlock_formal
prep -flatten -top lbp_vpu_interlock_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_stall.v
../../rtl/core/lbp_vpu_bank.v
lbp_vpu_interlock_formal.sv
