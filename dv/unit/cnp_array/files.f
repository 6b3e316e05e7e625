+incdir+rtl/include
+incdir+rtl/include/small
+incdir+dv/tb
rtl/common/lbp_fifo.v
rtl/common/lbp_ram_2p.v
rtl/core/lbp_cnp.v
rtl/core/lbp_cnp_array.v
dv/checkers/lbp_fifo_checker.sv
dv/checkers/lbp_cnp_array_checker.sv
dv/checkers/lbp_cnp_queue_checker.sv
dv/unit/cnp_array/tb_cnp_array.sv
