# ============================================================================
# lbp_reg_slice.sby : register slice order and handshake proofs
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang lbp_reg_slice.v lbp_reg_slice_formal.sv --top lbp_reg_slice_formal
prep -top lbp_reg_slice_formal

[files]
../../rtl/common/lbp_reg_slice.v
lbp_reg_slice_formal.sv
