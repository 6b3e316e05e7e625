// ============================================================================
// files_macros.f : common_ram file list, macro mapping
// ============================================================================
+define+LBP_SYNTH_MACROS
+incdir+dv/tb
rtl/common/lbp_ram_2p.v
rtl/common/lbp_ram_1p.v
dv/checkers/lbp_ram_2p_checker.sv
dv/checkers/lbp_ram_1p_checker.sv
dv/unit/common_ram/tb_common_ram.sv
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
