// ============================================================================
// files.f : common_fifo unit test file list
// ============================================================================
+incdir+dv/tb
rtl/common/lbp_fifo.v
dv/checkers/lbp_fifo_checker.sv
dv/unit/common_fifo/tb_common_fifo.sv
