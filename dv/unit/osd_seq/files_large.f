+incdir+rtl/include
+incdir+rtl/include/large
+incdir+dv/tb
rtl/core/lbp_stall.v
rtl/core/lbp_osd_select.v
rtl/core/lbp_osd_index.v
rtl/core/lbp_osd_collect.v
rtl/core/lbp_osd_eliminate.v
rtl/core/lbp_osd_solve.v
rtl/core/lbp_osd_metric.v
rtl/core/lbp_osd.v
dv/checkers/lbp_osd_select_checker.sv
dv/checkers/lbp_osd_index_checker.sv
dv/checkers/lbp_osd_collect_checker.sv
dv/checkers/lbp_osd_eliminate_checker.sv
dv/checkers/lbp_osd_solve_checker.sv
dv/checkers/lbp_osd_metric_checker.sv
dv/checkers/lbp_osd_checker.sv
dv/checkers/lbp_binds.sv
dv/unit/osd_seq/tb_osd_seq.sv
