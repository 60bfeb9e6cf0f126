`verilator_config
// Package constants are shared by every unit, and each unit uses only a subset of them
lint_off -rule UNUSEDPARAM -file "*/thy_hist_pkg.sv"
// The update FIFO cannot fill under the input credits, so its full flag and level feed only the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_addr.sv" -match "*fifo_full*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_addr.sv" -match "*fifo_level*"
// The read queue's ready keeps two slots free, and the W order FIFO's full flag gates the grants, so the read queue's full flag and the order level feed only the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_axi.sv" -match "*'read_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_axi.sv" -match "*'order_level'*"
