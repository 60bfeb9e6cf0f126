# Post-route figures at both corners

suppress_message STA 1212
suppress_message STA 1140
set out_dir $::env(PNR_OUT)
file mkdir $out_dir

# Read the libraries the flow read
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(PNR_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}

# Load the routed block and its parasitics
puts "corners: reading [file tail $::env(PNR_ODB)]"
read_db $::env(PNR_ODB)
read_sdc $::env(PNR_SDC)
read_spef $::env(PNR_SPEF)
set_propagated_clock [all_clocks]

# Count cells by kind
set std_cells 0
set physical_cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isFiller] || [$master isEndCap] || [string match *TAP* [$master getName]]} {
    incr physical_cells
  } else {
    incr std_cells
  }
}
puts "corners: std_cells $std_cells"
puts "corners: physical_cells $physical_cells"
puts "corners: macros $macros"

# Count signal nets with and without wires
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts "corners: nets $nets"
puts "corners: routed_nets $routed"

# Slack per corner, in picoseconds
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts [format "corners: %s_%s_wns %.1f" $corner $check $worst]
    puts [format "corners: %s_%s_tns %.1f" $corner $check $total]
    report_checks -scenes $corner -path_delay $min_max -group_path_count 5 \
      -fields {fanout} -digits 1 > [file join $out_dir [string tolower $corner]_$check.rpt]
  }
}
puts "corners: done"
