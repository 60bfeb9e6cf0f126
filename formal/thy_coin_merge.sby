# Merge tree at four streams, root order and conservation, unbounded (k-induction)
# Environment: each leaf presents keys whose times rise, holds its head until popped and
# offers a bound up to 1 below its next key. Times are 6-bit signed values widened to 40 bits.
# Each leaf numbers its keys in the slot field. Payload data and both ready inputs are free.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DTHY_COIN_N_STREAMS=4 -DTHY_COIN_STREAM_DEPTH=8 -DTHY_COIN_MAX_GROUP=4 -DTHY_COIN_OPENER_DEPTH=6 thy_coin_pkg.sv thy_coin_leaf_if.sv thy_coin_payload_if.sv thy_coin_merged_if.sv thy_coin_count_if.sv thy_coin_merge_node.sv thy_coin_merge.sv thy_coin_merge_prop.sv --top thy_coin_merge_prop
prep -top thy_coin_merge_prop

[files]
../rtl/coin/thy_coin_pkg.sv
../rtl/coin/thy_coin_leaf_if.sv
../rtl/coin/thy_coin_payload_if.sv
../rtl/coin/thy_coin_merged_if.sv
../rtl/coin/thy_coin_count_if.sv
../rtl/coin/thy_coin_merge_node.sv
../rtl/coin/thy_coin_merge.sv
thy_coin_merge_prop.sv
thy_coin_small_time.svh
