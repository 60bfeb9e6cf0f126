[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DTHY_CH_SIDE=6 -DTHY_GRID=16 -DTHY_WIN=5 -DTHY_DOI_BINS=1 thy_pkg.sv thy_cfg_if.sv thy_count_if.sv thy_verdict_if.sv thy_launch_if.sv thy_decision_if.sv thy_result_if.sv thy_time_if.sv thy_load_if.sv thy_fifo.sv thy_ctrl_count.sv thy_ctrl_out.sv thy_ctrl.sv thy_ctrl_prop.sv --top thy_ctrl_prop
prep -top thy_ctrl_prop

[files]
../rtl/thy_pkg.sv
../rtl/thy_cfg_if.sv
../rtl/thy_count_if.sv
../rtl/thy_verdict_if.sv
../rtl/thy_launch_if.sv
../rtl/thy_decision_if.sv
../rtl/thy_result_if.sv
../rtl/thy_time_if.sv
../rtl/thy_load_if.sv
../rtl/thy_fifo.sv
../rtl/thy_ctrl_count.sv
../rtl/thy_ctrl_out.sv
../rtl/thy_ctrl.sv
thy_ctrl_prop.sv
