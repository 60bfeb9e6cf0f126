# Merge node order, conservation and progress, unbounded (PDR)
# Environment: each side presents keys whose times rise and holds its head until popped. An
# empty side offers a bound up to 3 below its next key. Times are 6-bit signed values widened
# to 40 bits, so they cross the wrap at zero. Left keys carry stream 0 and right keys stream 1.
# Exactly one key carries the marked slot. The output is popped at least every third cycle.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DTHY_COIN_N_STREAMS=4 -DTHY_COIN_STREAM_DEPTH=8 -DTHY_COIN_MAX_GROUP=4 -DTHY_COIN_OPENER_DEPTH=6 thy_coin_pkg.sv thy_coin_merge_node.sv thy_coin_merge_node_prop.sv --top thy_coin_merge_node_prop
prep -top thy_coin_merge_node_prop

[files]
../rtl/coin/thy_coin_pkg.sv
../rtl/coin/thy_coin_merge_node.sv
thy_coin_merge_node_prop.sv
