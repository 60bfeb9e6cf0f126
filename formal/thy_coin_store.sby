# Store region 0 slot lifetime, unbounded (k-induction)
# Environment: a write goes only into a region with room. A leaf head is popped in any cycle,
# and the payload reads of a stream follow its leaf pops in order, one read per cycle, as the
# merge tree delivers them. Times, payloads, floor_time and reload are free.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DTHY_COIN_N_STREAMS=4 -DTHY_COIN_STREAM_DEPTH=8 -DTHY_COIN_MAX_GROUP=4 -DTHY_COIN_OPENER_DEPTH=6 thy_coin_pkg.sv thy_coin_cfg_if.sv thy_coin_store_if.sv thy_coin_leaf_if.sv thy_coin_payload_if.sv thy_coin_count_if.sv thy_coin_ram_1r1w.sv thy_coin_arb.sv thy_coin_store.sv thy_coin_store_prop.sv --top thy_coin_store_prop
prep -top thy_coin_store_prop

[files]
../rtl/coin/thy_coin_pkg.sv
../rtl/coin/thy_coin_cfg_if.sv
../rtl/coin/thy_coin_store_if.sv
../rtl/coin/thy_coin_leaf_if.sv
../rtl/coin/thy_coin_payload_if.sv
../rtl/coin/thy_coin_count_if.sv
../rtl/coin/thy_coin_ram_1r1w.sv
../rtl/coin/thy_coin_arb.sv
../rtl/coin/thy_coin_store.sv
thy_coin_store_prop.sv
