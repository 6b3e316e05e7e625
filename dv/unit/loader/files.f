+incdir+rtl/include/small
+incdir+rtl/include
+incdir+dv/tb
rtl/common/lbp_ram_1p.v
rtl/common/lbp_ram_2p.v
rtl/core/lbp_crc32.v
rtl/core/lbp_loader.v
rtl/core/lbp_stall.v
rtl/core/lbp_ctx_store.v
dv/checkers/lbp_ram_1p_checker.sv
dv/checkers/lbp_ram_2p_checker.sv
dv/checkers/lbp_loader_checker.sv
dv/checkers/lbp_ctx_store_checker.sv
dv/unit/loader/tb_loader.sv
