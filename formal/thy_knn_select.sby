[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DTHY_CH_SIDE=6 -DTHY_GRID=16 -DTHY_WIN=5 -DTHY_DOI_BINS=1 thy_pkg.sv thy_knn_select.sv thy_knn_select_prop.sv --top thy_knn_select_prop
prep -top thy_knn_select_prop

[files]
../rtl/thy_pkg.sv
../rtl/thy_knn_select.sv
thy_knn_select_prop.sv
