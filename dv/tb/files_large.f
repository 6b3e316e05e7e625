-f rtl/lbp_large.f
+incdir+dv/tb
dv/tb/lbp_tb_pkg.sv
dv/tb/lbp_port_checker.sv
dv/tb/lbp_axil_master.sv
dv/tb/lbp_axi_mem.sv
dv/tb/lbp_syn_source.sv
dv/tb/lbp_res_sink.sv
dv/tb/lbp_scoreboard.sv
dv/tb/lbp_watchdog.sv
dv/tb/tb_top.sv
