+incdir+rtl/include
+incdir+rtl/include/small
+incdir+dv/tb
rtl/common/lbp_ram_2p.v
rtl/core/lbp_ingest_window.v
rtl/core/lbp_ingest.v
dv/checkers/lbp_ingest_checker.sv
dv/unit/ingest/tb_ingest.sv
