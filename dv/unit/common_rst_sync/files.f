// ============================================================================
// files.f : common_rst_sync unit test file list
// ============================================================================
+incdir+dv/tb
rtl/common/lbp_rst_sync.v
dv/checkers/lbp_rst_sync_checker.sv
dv/unit/common_rst_sync/tb_common_rst_sync.sv
