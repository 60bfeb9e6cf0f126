rtl/thy_pkg.sv
rtl/thy_beat_if.sv
rtl/thy_verdict_if.sv
rtl/thy_head_if.sv
rtl/thy_query_if.sv
rtl/thy_prep_if.sv
rtl/thy_launch_if.sv
rtl/thy_addr_if.sv
rtl/thy_pat_if.sv
rtl/thy_cand_if.sv
rtl/thy_decision_if.sv
rtl/thy_result_if.sv
rtl/thy_time_if.sv
rtl/thy_table_if.sv
rtl/thy_cfg_if.sv
rtl/thy_count_if.sv
rtl/thy_load_if.sv
rtl/thy_fifo.sv
rtl/thy_ram_sp.sv
rtl/thy_ram_1r1w.sv
rtl/thy_ingest_frame.sv
rtl/thy_ingest_cal.sv
rtl/thy_ingest_queue.sv
rtl/thy_ingest.sv
rtl/thy_norm_seed_rom.sv
rtl/thy_norm_energy.sv
rtl/thy_norm.sv
rtl/thy_coarse_sched.sv
rtl/thy_coarse.sv
rtl/thy_ref_load.sv
rtl/thy_ref.sv
rtl/thy_dist_tree.sv
rtl/thy_dist.sv
rtl/thy_knn_select.sv
rtl/thy_knn_result.sv
rtl/thy_knn.sv
rtl/thy_time_early.sv
rtl/thy_time_mean.sv
rtl/thy_time.sv
rtl/thy_ctrl_count.sv
rtl/thy_ctrl_out.sv
rtl/thy_ctrl.sv
rtl/thy_top.sv
