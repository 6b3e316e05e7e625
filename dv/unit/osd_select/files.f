+incdir+rtl/include
+incdir+rtl/include/small
+incdir+dv/tb
rtl/core/lbp_osd_select.v
rtl/core/lbp_osd_index.v
dv/checkers/lbp_osd_select_checker.sv
dv/checkers/lbp_osd_index_checker.sv
dv/unit/osd_select/tb_osd_select.sv
