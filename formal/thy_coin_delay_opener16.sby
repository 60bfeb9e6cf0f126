# Opener queue of the delayed unit never fills at OPENER_DEPTH 16, the least the specification
# allows, unbounded (k-induction)
# Each task holds the largest DELAY that the joint rules accept for its WINDOW.
# Environment: merged singles rise in time and are held until taken, and the bound stays
# below every later single. An opener is pushed only with a take and more than WINDOW after
# the previous opener, which covers every opener choice of the prompt unit. prompt_ready is
# free and there is no reload.
# Times are signed values of 5 bits at WINDOW 0 and 6 bits at WINDOW 1, widened to 40 bits.
# Each range holds at least twice DELAY + WINDOW + 1 values, so a full set of waiting openers
# fits with room on both sides, and the narrow values shorten the induction step.

[tasks]
window0
window1

[options]
mode prove
depth 1

[engines]
smtbmc --syn bitwuzla

[script]
window0: read_slang -DFORMAL -DTHY_COIN_N_STREAMS=4 -DTHY_COIN_STREAM_DEPTH=8 -DTHY_COIN_MAX_GROUP=4 -DTHY_COIN_OPENER_DEPTH=16 thy_coin_pkg.sv thy_coin_cfg_if.sv thy_coin_merged_if.sv thy_coin_opener_if.sv thy_coin_accept_if.sv thy_coin_record_if.sv thy_coin_count_if.sv thy_coin_group_if.sv thy_coin_pairs.sv thy_coin_delay.sv thy_coin_delay_prop.sv -G WINDOW=0 -G DELAY=14 -G VALUE_W=5 --top thy_coin_delay_prop
window1: read_slang -DFORMAL -DTHY_COIN_N_STREAMS=4 -DTHY_COIN_STREAM_DEPTH=8 -DTHY_COIN_MAX_GROUP=4 -DTHY_COIN_OPENER_DEPTH=16 thy_coin_pkg.sv thy_coin_cfg_if.sv thy_coin_merged_if.sv thy_coin_opener_if.sv thy_coin_accept_if.sv thy_coin_record_if.sv thy_coin_count_if.sv thy_coin_group_if.sv thy_coin_pairs.sv thy_coin_delay.sv thy_coin_delay_prop.sv -G WINDOW=1 -G DELAY=28 -G VALUE_W=6 --top thy_coin_delay_prop
hierarchy -top thy_coin_delay_prop
# Let the pair unit take a closed group in any cycle, which covers every stall it can cause
cutpoint w:u_dut.closed.ready
# Free the group size, kept members, owed closes and the stream, payload and first time of each
# waiting opener. They reach the opener queue only through the free ready above, so the cut
# saves state without losing a case.
cutpoint w:u_dut.size_q w:u_dut.kept_q w:u_dut.members_q w:u_dut.owed_q
cutpoint c:$driver$u_dut.line_q*first c:$driver$u_dut.line_q*payload* c:$driver$u_dut.line_q*stream
cutpoint c:$driver$u_dut.queue_q*payload* c:$driver$u_dut.queue_q*stream
prep -top thy_coin_delay_prop

[files]
../rtl/coin/thy_coin_pkg.sv
../rtl/coin/thy_coin_cfg_if.sv
../rtl/coin/thy_coin_merged_if.sv
../rtl/coin/thy_coin_opener_if.sv
../rtl/coin/thy_coin_accept_if.sv
../rtl/coin/thy_coin_record_if.sv
../rtl/coin/thy_coin_count_if.sv
../rtl/coin/thy_coin_group_if.sv
../rtl/coin/thy_coin_pairs.sv
../rtl/coin/thy_coin_delay.sv
thy_coin_delay_prop.sv
thy_coin_small_time.svh
