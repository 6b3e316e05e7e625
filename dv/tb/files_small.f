-f rtl/lbp_small.f
dv/checkers/lbp_cnp_array_checker.sv
dv/checkers/lbp_cnp_queue_checker.sv
dv/checkers/lbp_commit_checker.sv
dv/checkers/lbp_ctx_store_checker.sv
dv/checkers/lbp_edge_mem_checker.sv
dv/checkers/lbp_fifo_checker.sv
dv/checkers/lbp_host_checker.sv
dv/checkers/lbp_ingest_checker.sv
dv/checkers/lbp_leg_ctrl_checker.sv
dv/checkers/lbp_loader_checker.sv
dv/checkers/lbp_ram_1p_checker.sv
dv/checkers/lbp_ram_2p_checker.sv
dv/checkers/lbp_rst_sync_checker.sv
dv/checkers/lbp_sched_checker.sv
dv/checkers/lbp_sol_select_checker.sv
dv/checkers/lbp_synd_check_checker.sv
dv/checkers/lbp_vpu_bank_checker.sv
dv/checkers/lbp_vpu_checker.sv
dv/checkers/lbp_vpu_out_queue_checker.sv
dv/checkers/lbp_vpu_sweep_checker.sv
dv/checkers/lbp_top_checker.sv
dv/checkers/lbp_osd_checker.sv
dv/checkers/lbp_osd_collect_checker.sv
dv/checkers/lbp_osd_eliminate_checker.sv
dv/checkers/lbp_osd_index_checker.sv
dv/checkers/lbp_osd_metric_checker.sv
dv/checkers/lbp_osd_select_checker.sv
dv/checkers/lbp_osd_solve_checker.sv
dv/checkers/lbp_binds.sv
dv/tb/lbp_perf_monitor.sv
+incdir+dv/tb
dv/tb/lbp_tb_pkg.sv
dv/tb/lbp_port_checker.sv
dv/tb/lbp_axil_master.sv
dv/tb/lbp_axi_mem.sv
dv/tb/lbp_syn_source.sv
dv/tb/lbp_res_sink.sv
dv/tb/lbp_scoreboard.sv
dv/tb/lbp_watchdog.sv
dv/tb/lbp_port_trace.sv
dv/tb/tb_top.sv
