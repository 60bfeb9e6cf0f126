rtl/coin/thy_coin_pkg.sv
rtl/coin/thy_coin_cfg_if.sv
rtl/coin/thy_coin_store_if.sv
rtl/coin/thy_coin_leaf_if.sv
rtl/coin/thy_coin_payload_if.sv
rtl/coin/thy_coin_merged_if.sv
rtl/coin/thy_coin_opener_if.sv
rtl/coin/thy_coin_group_if.sv
rtl/coin/thy_coin_accept_if.sv
rtl/coin/thy_coin_record_if.sv
rtl/coin/thy_coin_count_if.sv
rtl/coin/thy_coin_ram_1r1w.sv
rtl/coin/thy_coin_arb.sv
rtl/coin/thy_coin_in.sv
rtl/coin/thy_coin_store.sv
rtl/coin/thy_coin_merge_node.sv
rtl/coin/thy_coin_merge.sv
rtl/coin/thy_coin_pairs.sv
rtl/coin/thy_coin_prompt.sv
rtl/coin/thy_coin_delay.sv
rtl/coin/thy_coin_ctrl_count.sv
rtl/coin/thy_coin_ctrl_out.sv
rtl/coin/thy_coin_ctrl.sv
rtl/coin/thy_coin_top.sv
