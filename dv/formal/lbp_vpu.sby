# ============================================================================
# lbp_vpu.sby : Q8 range proof
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I . lbp_ram_stub.sv lbp_vpu_stub.sv lbp_stall.v lbp_vpu_rx_slot.v lbp_vpu_wx_bank.v lbp_vpu_out_queue.v lbp_vpu.v lbp_vpu_formal.sv --top lbp_vpu_formal
prep -flatten -top lbp_vpu_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_stall.v
../../rtl/core/lbp_vpu_rx_slot.v
../../rtl/core/lbp_vpu_wx_bank.v
../../rtl/core/lbp_vpu_out_queue.v
../../rtl/core/lbp_vpu.v
lbp_ram_stub.sv
lbp_vpu_stub.sv
lbp_vpu_formal.sv
