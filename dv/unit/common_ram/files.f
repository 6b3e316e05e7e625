// ============================================================================
// files.f : common_ram unit test file list
// ============================================================================
+incdir+dv/tb
rtl/common/lbp_ram_2p.v
rtl/common/lbp_ram_1p.v
dv/checkers/lbp_ram_2p_checker.sv
dv/checkers/lbp_ram_1p_checker.sv
dv/unit/common_ram/tb_common_ram.sv
