// Unrolled loops and optimized C++ only lengthen the build of this test
// The marks variant adds MARK passes, which need MARK write-back routing
+define+LBP_TB_MARK_PASSES
+incdir+dv/tb
+incdir+rtl/include
+incdir+rtl/include/small
--unroll-count 4
-j 4
-MAKEFLAGS OPT_FAST=-O0
-MAKEFLAGS OPT_SLOW=-O0
-MAKEFLAGS OPT_GLOBAL=-O0
rtl/common/lbp_ram_2p.v
rtl/core/lbp_edge_mem.v
rtl/core/lbp_stall.v
rtl/core/lbp_vpu_bank.v
rtl/core/lbp_vpu_out_queue.v
rtl/core/lbp_vpu_plane.v
rtl/core/lbp_vpu_rx_slot.v
rtl/core/lbp_vpu_sweep.v
rtl/core/lbp_vpu_sweep_position.v
rtl/core/lbp_vpu_wx_bank.v
rtl/core/lbp_vpu.v
dv/checkers/lbp_ram_2p_checker.sv
dv/checkers/lbp_edge_mem_checker.sv
dv/checkers/lbp_vpu_bank_checker.sv
dv/checkers/lbp_vpu_checker.sv
dv/checkers/lbp_vpu_out_queue_checker.sv
dv/checkers/lbp_vpu_sweep_checker.sv
dv/unit/emem_vpu/tb_emem_vpu.sv
