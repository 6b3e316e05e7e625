# ============================================================================
# lbp_vpu_sweep_position.sby : swept posterior range proof
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . lbp_vpu_sweep_position.v lbp_vpu_sweep_position_formal.sv --top lbp_vpu_sweep_position_formal
prep -top lbp_vpu_sweep_position_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_vpu_sweep_position.v
lbp_vpu_sweep_position_formal.sv
