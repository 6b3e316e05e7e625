+incdir+rtl/include/small
+incdir+rtl/include
+incdir+dv/tb
rtl/common/lbp_fifo.v
rtl/core/lbp_host_axil.v
rtl/core/lbp_host_status.v
rtl/core/lbp_host_stats.v
rtl/core/lbp_host.v
dv/checkers/lbp_fifo_checker.sv
dv/checkers/lbp_host_checker.sv
dv/unit/host/tb_host.sv
