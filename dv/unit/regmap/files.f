+incdir+rtl/include/small
+incdir+rtl/include
+incdir+dv/tb
rtl/common/lbp_fifo.v
rtl/core/lbp_host_axil.v
rtl/core/lbp_host_status.v
rtl/core/lbp_host_stats.v
rtl/core/lbp_host.v
dv/unit/regmap/tb_regmap.sv
dv/unit/regmap/lbp_regs_dpi.c
