[options]
mode bmc
depth 44

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DTHY_CH_SIDE=6 -DTHY_GRID=16 -DTHY_WIN=5 -DTHY_DOI_BINS=1 thy_pkg.sv thy_prep_if.sv thy_launch_if.sv thy_addr_if.sv thy_decision_if.sv thy_table_if.sv thy_ram_sp.sv fakeram7_2048x39.sv thy_coarse_sched.sv thy_coarse.sv thy_coarse_prop.sv --top thy_coarse_prop
hierarchy -top thy_coarse_prop
# Replace the correction table by a free read word, because its content is arbitrary anyway
cutpoint w:u_dut.ram_rdata
prep -top thy_coarse_prop

[files]
../rtl/thy_pkg.sv
../rtl/thy_prep_if.sv
../rtl/thy_launch_if.sv
../rtl/thy_addr_if.sv
../rtl/thy_decision_if.sv
../rtl/thy_table_if.sv
../rtl/thy_ram_sp.sv
../dv/macros/fakeram7_2048x39.sv
../rtl/thy_coarse_sched.sv
../rtl/thy_coarse.sv
thy_coarse_prop.sv
