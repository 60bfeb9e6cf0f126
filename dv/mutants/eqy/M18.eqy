# M18 leaf generate in thy_dist_tree, default build

[gold]
read_slang --allow-toplevel-iface-ports -DTHY_CH_SIDE=8 -DTHY_GRID=32 -DTHY_WIN=7 -DTHY_DOI_BINS=4 gold/thy_pkg.sv gold/thy_beat_if.sv gold/thy_verdict_if.sv gold/thy_head_if.sv gold/thy_query_if.sv gold/thy_prep_if.sv gold/thy_launch_if.sv gold/thy_addr_if.sv gold/thy_pat_if.sv gold/thy_cand_if.sv gold/thy_decision_if.sv gold/thy_result_if.sv gold/thy_time_if.sv gold/thy_table_if.sv gold/thy_cfg_if.sv gold/thy_count_if.sv gold/thy_load_if.sv gold/thy_fifo.sv gold/thy_ram_sp.sv gold/thy_ram_1r1w.sv gold/thy_ingest_frame.sv gold/thy_ingest_cal.sv gold/thy_ingest_queue.sv gold/thy_ingest.sv gold/thy_norm_seed_rom.sv gold/thy_norm_energy.sv gold/thy_norm.sv gold/thy_coarse_sched.sv gold/thy_coarse.sv gold/thy_ref_load.sv gold/thy_ref.sv gold/thy_dist_tree.sv gold/thy_dist.sv gold/thy_knn_select.sv gold/thy_knn_result.sv gold/thy_knn.sv gold/thy_time_early.sv gold/thy_time_mean.sv gold/thy_time.sv gold/thy_ctrl_count.sv gold/thy_ctrl_out.sv gold/thy_ctrl.sv macros/fakeram7_2048x39.sv macros/fakeram7_256x256.sv macros/fakeregfile_128x64.sv --top thy_dist_tree
blackbox fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
prep -top thy_dist_tree

[gate]
read_slang --allow-toplevel-iface-ports -DTHY_CH_SIDE=8 -DTHY_GRID=32 -DTHY_WIN=7 -DTHY_DOI_BINS=4 gate/thy_pkg.sv gate/thy_beat_if.sv gate/thy_verdict_if.sv gate/thy_head_if.sv gate/thy_query_if.sv gate/thy_prep_if.sv gate/thy_launch_if.sv gate/thy_addr_if.sv gate/thy_pat_if.sv gate/thy_cand_if.sv gate/thy_decision_if.sv gate/thy_result_if.sv gate/thy_time_if.sv gate/thy_table_if.sv gate/thy_cfg_if.sv gate/thy_count_if.sv gate/thy_load_if.sv gate/thy_fifo.sv gate/thy_ram_sp.sv gate/thy_ram_1r1w.sv gate/thy_ingest_frame.sv gate/thy_ingest_cal.sv gate/thy_ingest_queue.sv gate/thy_ingest.sv gate/thy_norm_seed_rom.sv gate/thy_norm_energy.sv gate/thy_norm.sv gate/thy_coarse_sched.sv gate/thy_coarse.sv gate/thy_ref_load.sv gate/thy_ref.sv gate/thy_dist_tree.sv gate/thy_dist.sv gate/thy_knn_select.sv gate/thy_knn_result.sv gate/thy_knn.sv gate/thy_time_early.sv gate/thy_time_mean.sv gate/thy_time.sv gate/thy_ctrl_count.sv gate/thy_ctrl_out.sv gate/thy_ctrl.sv macros/fakeram7_2048x39.sv macros/fakeram7_256x256.sv macros/fakeregfile_128x64.sv --top thy_dist_tree
blackbox fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
prep -top thy_dist_tree

[strategy sat]
use sat
depth 5
