+define+LBP_SYNTH_MACROS
+incdir+rtl/include/small
+incdir+rtl/include
+incdir+dv/tb
rtl/common/macro_models/fakeram7_128x64.v
rtl/common/macro_models/fakeram7_2048x39.v
rtl/common/macro_models/fakeram7_256x256.v
rtl/common/macro_models/fakeram7_256x32.v
rtl/common/macro_models/fakeram7_256x34.v
rtl/common/macro_models/fakeram7_64x21.v
rtl/common/macro_models/fakeram7_64x25.v
rtl/common/macro_models/fakeram7_64x28.v
rtl/common/macro_models/fakeregfile_128x64.v
rtl/common/macro_models/fakeregfile_32x46.v
rtl/common/macro_models/fakeregfile_64x64.v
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
