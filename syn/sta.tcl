# Pre-layout timing of the synthesized netlist

set corner [expr {[info exists ::env(STA_CORNER)] ? $::env(STA_CORNER) : "WC"}]
set design [expr {[info exists ::env(STA_DESIGN)] ? $::env(STA_DESIGN) : "thy_top"}]
if {[info exists ::env(STA_UNITS)]} {
  set units $::env(STA_UNITS)
} else {
  set units {u_ingest u_norm u_coarse u_ref u_dist u_knn u_time u_ctrl}
}
set netlist $::env(STA_NETLIST)
set out_dir $::env(STA_OUT)
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set process [dict get {WC SS BC FF TC TT} $corner]
file mkdir $out_dir

# Read the libraries of the corner
puts "sta: corner $corner ($process)"
# Name each library file, because the FF corner ships a second SIMPLE library
# (250407) that the flow does not read and that redefines cells
set libs {}
foreach {group stamp} {AO 211120.lib.gz INVBUF 220122.lib.gz OA 211120.lib.gz SEQ 220123.lib SIMPLE 211120.lib.gz} {
  lappend libs [file join $lib_dir asap7sc7p5t_${group}_RVT_${process}_nldm_${stamp}]
}
foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64} {
  lappend libs [file join $lib_dir $macro.lib]
}
foreach lib $libs {
  puts "sta: reading [file tail $lib]"
  read_liberty $lib
}

# Link and constrain
puts "sta: reading [file tail $netlist]"
read_verilog $netlist
link_design $design
read_sdc $::env(STA_SDC)

# Report reset fan-out on its own
set prefix [file join $out_dir [string tolower $corner]]
puts "sta: reset paths"
report_checks -path_delay max -from [get_ports rst_n] -format full -digits 1 > $prefix\_reset.rpt

# Exclude the synchronous reset from the data-path figures. Its fan-out tree is
# rebuilt by repair_design at floorplan, so its slack is kept in its own report.
set_false_path -from [get_ports rst_n]

# Setup paths
puts "sta: setup paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end > $prefix\_setup_end.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1 > $prefix\_setup_paths.rpt

# Hold paths
puts "sta: hold paths"
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -format end > $prefix\_hold_end.rpt

# Worst path per unit
puts "sta: worst path per unit"
file delete $prefix\_units.rpt
foreach unit $units {
  report_checks -path_delay max -to [get_cells "$unit.*"] -fields {fanout} -digits 1 >> $prefix\_units.rpt
}

# Totals
puts "sta: totals"
report_worst_slack -max -digits 1 > $prefix\_summary.rpt
report_tns -max -digits 1 >> $prefix\_summary.rpt
report_worst_slack -min -digits 1 >> $prefix\_summary.rpt
report_tns -min -digits 1 >> $prefix\_summary.rpt
set failing [sta::endpoint_violation_count max]
set summary [open $prefix\_summary.rpt a]
puts $summary "failing setup endpoints $failing"
close $summary
puts "sta: $failing failing setup endpoints"
puts "sta: done, reports in $out_dir"
