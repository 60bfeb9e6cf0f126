// Monitor binds

// Gate-level builds leave out this monitor and the bound checkers, which need the RTL hierarchy
`ifndef THY_GLS

// Connect the monitor signal by signal. Verilator refuses an interface port
// whose modport differs from the one thy_knn declares for result.
bind thy_knn thy_tb_knn_monitor u_knn_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (result.valid),
    .kcode      (result.kcode),
    .entry_dist (result.entry_dist),
    .entry_index(result.entry_index)
);

`endif
