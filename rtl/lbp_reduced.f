+incdir+rtl/include
+incdir+rtl/include/reduced
rtl/common/lbp_fifo.v
rtl/common/lbp_ram_1p.v
rtl/common/lbp_ram_2p.v
rtl/common/lbp_rst_sync.v
rtl/core/lbp_cnp.v
rtl/core/lbp_cnp_array.v
rtl/core/lbp_commit.v
rtl/core/lbp_commit_obs.v
rtl/core/lbp_crc32.v
rtl/core/lbp_ctx_store.v
rtl/core/lbp_edge_mem.v
rtl/core/lbp_host.v
rtl/core/lbp_host_axil.v
rtl/core/lbp_host_stats.v
rtl/core/lbp_host_status.v
rtl/core/lbp_ingest.v
rtl/core/lbp_ingest_window.v
rtl/core/lbp_leg_ctrl.v
rtl/core/lbp_lfsr_lanes.v
rtl/core/lbp_loader.v
rtl/core/lbp_sched.v
rtl/core/lbp_sol_select.v
rtl/core/lbp_stall.v
rtl/core/lbp_synd_check.v
rtl/core/lbp_vpu.v
rtl/core/lbp_vpu_bank.v
rtl/core/lbp_vpu_out_queue.v
rtl/core/lbp_vpu_plane.v
rtl/core/lbp_vpu_rx_slot.v
rtl/core/lbp_vpu_sweep.v
rtl/core/lbp_vpu_sweep_position.v
rtl/core/lbp_vpu_wx_bank.v
rtl/lbp_top.v
