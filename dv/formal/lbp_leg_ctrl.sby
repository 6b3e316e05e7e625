# ============================================================================
# lbp_leg_ctrl.sby : legs, caps, target, reports, progress, strengths
# ============================================================================

[tasks]
window
progress
converged
draws
gamma_0 gamma
gamma_16 gamma
gamma_32 gamma
gamma_48 gamma
cover

[options]
window: mode prove
window: depth 3
progress: mode prove
converged: mode prove
draws: mode prove
draws: depth 2
gamma: mode prove
gamma: depth 2
cover: mode cover
cover: depth 60

[engines]
window: smtbmc yices
progress: abc pdr
converged: abc pdr
draws: smtbmc yices
gamma: smtbmc bitwuzla
cover: smtbmc yices

[script]
window: read_slang -I . -D WINDOW lbp_lfsr_lanes_stub.sv lbp_leg_ctrl.v lbp_leg_ctrl_formal.sv --top lbp_leg_ctrl_formal
progress: read_slang -I . -D PROGRESS lbp_lfsr_lanes_stub.sv lbp_leg_ctrl.v lbp_leg_ctrl_formal.sv --top lbp_leg_ctrl_formal
converged: read_slang -I . -D CONVERGED lbp_lfsr_lanes_stub.sv lbp_leg_ctrl.v lbp_leg_ctrl_formal.sv --top lbp_leg_ctrl_formal
cover: read_slang -I . -D COVER lbp_lfsr_lanes_stub.sv lbp_leg_ctrl.v lbp_leg_ctrl_formal.sv --top lbp_leg_ctrl_formal
draws: read_slang -I . -D DRAWS lbp_lfsr_lanes.v lbp_lfsr_lanes_formal.sv --top lbp_lfsr_lanes_formal
gamma_0: read_slang -I . -D LANE_FIRST=0 lbp_lfsr_lanes.v lbp_lfsr_lanes_formal.sv --top lbp_lfsr_lanes_formal
gamma_16: read_slang -I . -D LANE_FIRST=16 lbp_lfsr_lanes.v lbp_lfsr_lanes_formal.sv --top lbp_lfsr_lanes_formal
gamma_32: read_slang -I . -D LANE_FIRST=32 lbp_lfsr_lanes.v lbp_lfsr_lanes_formal.sv --top lbp_lfsr_lanes_formal
gamma_48: read_slang -I . -D LANE_FIRST=48 lbp_lfsr_lanes.v lbp_lfsr_lanes_formal.sv --top lbp_lfsr_lanes_formal
window: prep -flatten -top lbp_leg_ctrl_formal
progress: prep -flatten -top lbp_leg_ctrl_formal
converged: prep -flatten -top lbp_leg_ctrl_formal
cover: prep -flatten -top lbp_leg_ctrl_formal
draws: prep -flatten -top lbp_lfsr_lanes_formal
gamma: prep -flatten -top lbp_lfsr_lanes_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/core/lbp_leg_ctrl.v
../../rtl/core/lbp_lfsr_lanes.v
lbp_lfsr_lanes_stub.sv
lbp_leg_ctrl_formal.sv
lbp_lfsr_lanes_formal.sv
