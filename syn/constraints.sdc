# Thyone-PET clock and I/O constraints

# Leave out current_design, so the file constrains whichever design is linked,
# the top or a unit wrapper.

# Keep the name clk_period, because the flow reads the period for abc from it.
set clk_period 2604
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

# Clock insertion delay assumed at the unit's ports, in ps. A unit's ports
# meet flops of its neighbours, which the same clock tree reaches at about the
# unit's own insertion delay. The port delays are therefore given against a
# virtual clock io_clk that arrives that much after the clock port. The core
# clock gets the same figure as its ideal latency, so paths through the ports
# are timed alike before clock-tree synthesis; once the clock is propagated its
# real insertion delay replaces it. syn/config.mk sets the figure per design
# (0, the port referenced to the bare clock edge, unless a reason is given
# there).
if {[info exists ::env(THY_IO_LATENCY)] && $::env(THY_IO_LATENCY) ne ""} {
  set io_latency $::env(THY_IO_LATENCY)
} else {
  set io_latency 0
}

# Ports of a unit that are the block's own ports keep the block's contract
# whatever the unit's figure. syn/config.mk lists them per design as port name
# patterns, and they are timed against block_clk, a virtual clock at the bare
# clock edge, as in a run of the whole block.
if {[info exists ::env(THY_BLOCK_PORTS)]} {
  set block_patterns $::env(THY_BLOCK_PORTS)
} else {
  set block_patterns {}
}

# Core clock and the virtual clock of the ports
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name io_clk -period $clk_period
set_clock_latency $io_latency [get_clocks clk]
set_clock_latency -source $io_latency [get_clocks io_clk]
set_clock_uncertainty 50 [get_clocks {clk io_clk}]

# Port drive and load
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 $data_outputs

# Give ports their delays against one virtual clock
proc thy_port_delays {clock inputs outputs} {
  upvar input_max input_max input_min input_min output_max output_max output_min output_min
  set_input_delay -max $input_max -clock $clock $inputs
  set_input_delay -min $input_min -clock $clock $inputs
  set_output_delay -max $output_max -clock $clock $outputs
  set_output_delay -min $output_min -clock $clock $outputs
}

# Split off the block's own ports
if {[llength $block_patterns] > 0} {
  set block_inputs [get_ports -filter "direction == input" $block_patterns]
  set block_outputs [get_ports -filter "direction == output" $block_patterns]
  set data_inputs [delete_from_list $data_inputs $block_inputs]
  set data_outputs [delete_from_list $data_outputs $block_outputs]
  create_clock -name block_clk -period $clk_period
  set_clock_uncertainty 50 [get_clocks block_clk]
  thy_port_delays block_clk $block_inputs $block_outputs
}

# Input and output delays
thy_port_delays io_clk $data_inputs $data_outputs
