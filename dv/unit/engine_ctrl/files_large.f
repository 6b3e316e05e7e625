+incdir+rtl/include
+incdir+rtl/include/large
+incdir+dv/tb
rtl/core/lbp_sched.v
rtl/core/lbp_stall.v
rtl/core/lbp_synd_check.v
rtl/core/lbp_lfsr_lanes.v
rtl/core/lbp_leg_ctrl.v
rtl/core/lbp_sol_select.v
dv/checkers/lbp_sched_checker.sv
dv/checkers/lbp_synd_check_checker.sv
dv/checkers/lbp_leg_ctrl_checker.sv
dv/checkers/lbp_sol_select_checker.sv
dv/unit/engine_ctrl/tb_engine_ctrl.sv
