[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL thy_fifo.sv thy_fifo_prop.sv --top thy_fifo_prop
prep -top thy_fifo_prop

[files]
../rtl/thy_fifo.sv
thy_fifo_prop.sv
