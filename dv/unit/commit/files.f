+incdir+rtl/include
+incdir+rtl/include/small
+incdir+dv/tb
rtl/common/lbp_fifo.v
rtl/core/lbp_commit_obs.v
rtl/core/lbp_commit.v
dv/checkers/lbp_fifo_checker.sv
dv/checkers/lbp_commit_checker.sv
dv/unit/commit/tb_commit.sv
