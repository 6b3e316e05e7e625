# ============================================================================
# lbp_lfsr_lanes.sby : Booth-coded strengths after a seed load
# ============================================================================

[tasks]
gamma_after_load

[options]
mode bmc
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -D LANE_FIRST=63 -D LANE_GROUP=1 lbp_lfsr_lanes.v lbp_lfsr_lanes_formal.sv --top lbp_lfsr_lanes_formal
prep -flatten -top lbp_lfsr_lanes_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_lfsr_lanes.v
lbp_lfsr_lanes_formal.sv
