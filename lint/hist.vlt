`verilator_config
// Package constants are shared by every unit, and each unit uses only a subset of them
lint_off -rule UNUSEDPARAM -file "*/thy_hist_pkg.sv"
// The update FIFO cannot fill under the input credits, so its full flag and level feed only the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_addr.sv" -match "*fifo_full*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_addr.sv" -match "*fifo_level*"
// The read queue's ready keeps two slots free, and the W order FIFO's full flag gates the grants, so the read queue's full flag and the order level feed only the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_axi.sv" -match "*'read_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_axi.sv" -match "*'order_level'*"
// The record and bin interfaces name their payload after the link, and so do the unit ports and instances
lint_off -rule VARHIDDEN -file "*/thy_hist_record_if.sv" -match "*'record'*"
lint_off -rule VARHIDDEN -file "*/thy_hist_bin_if.sv" -match "*'bin'*"
lint_off -rule VARHIDDEN -file "*/thy_hist_update_if.sv" -match "*'update'*"
// Every beat is one record and every read one beat, so the last flags carry nothing
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_top.sv" -match "*'s_axis_tlast'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_top.sv" -match "*'m_axi_rlast'*"
// The held counts exist for the counter identities, which only the bound checkers evaluate
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_count_if.sv" -match "*'in_held'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_count_if.sv" -match "*'geom_held'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_count_if.sv" -match "*'lor_held'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_count_if.sv" -match "*'addr_held'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_count_if.sv" -match "*'table_held'*"
// The ALIGN rule makes a bank size a multiple of 4 KB, so the clear counts bursts from size bits 39:8, and the bank number only labels the clear for the checker
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_bank_if.sv" -match "*'size'*"
lint_off -rule UNUSEDSIGNAL -file "*/thy_hist_bank_if.sv" -match "*'bank'*"
