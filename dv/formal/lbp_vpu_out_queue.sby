# ============================================================================
# lbp_vpu_out_queue.sby : OUT queue order proofs
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang lbp_ram_2p.v lbp_vpu_out_queue.v lbp_vpu_out_queue_formal.sv --top lbp_vpu_out_queue_formal
prep -top lbp_vpu_out_queue_formal

[files]
../../rtl/common/lbp_ram_2p.v
../../rtl/core/lbp_vpu_out_queue.v
lbp_vpu_out_queue_formal.sv
