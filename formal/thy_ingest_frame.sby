[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DTHY_CH_SIDE=6 -DTHY_GRID=16 -DTHY_WIN=5 -DTHY_DOI_BINS=1 thy_pkg.sv thy_ingest_frame.sv thy_ingest_frame_prop.sv --top thy_ingest_frame_prop
prep -top thy_ingest_frame_prop

[files]
../rtl/thy_pkg.sv
../rtl/thy_ingest_frame.sv
thy_ingest_frame_prop.sv
