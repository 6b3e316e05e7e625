// ============================================================================
// files.f : common_reg_slice unit test file list
// ============================================================================
+incdir+dv/tb
rtl/common/lbp_reg_slice.v
dv/checkers/lbp_reg_slice_checker.sv
dv/unit/common_reg_slice/tb_common_reg_slice.sv
