# One clock at 400 MHz, times in picoseconds.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# A hold check compares one edge with itself, so jitter does not count, and
# layout times the built clock tree with its own skew. The hold uncertainty is
# a margin for extraction and library error alone. At 50 ps a flop that feeds
# itself through its enable multiplexer (about 50 ps at the fast corner) would
# need hold buffers.
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT GROUPS
set reset_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] $reset_port]
set data_outputs [all_outputs]

# PORT BUDGETS
# At the top the AXI and APB neighbours take 1,000 ps of the cycle on each
# side. A unit run sets unit_ports, because a unit's inputs come from another
# unit's flops and its outputs must leave a flop of its own. Inputs then arrive
# after about a clock-to-output delay, and an output keeps 1,000 ps, enough for
# a flop and port buffers but not for logic.
# Layout reads this file inside the flow's own scripts, where the mode comes
# from the environment.
if {![info exists ::unit_ports] && [info exists ::env(SHR_UNIT_PORTS)]} {
  set ::unit_ports $::env(SHR_UNIT_PORTS)
}
set unit_mode [expr {[info exists ::unit_ports] && $::unit_ports}]
set reset_timed [expr {[info exists ::reset_tree_built] && $::reset_tree_built}]

if {$unit_mode} {
  set input_max 250
  set output_max 1500
} else {
  set input_max 1000
  set output_max 1000
}
set input_min 20
set output_min 20

# A unit's neighbours hang on the same clock tree, so its port delays count
# from the clock's arrival at one of its own registers. Once layout has built
# the tree this follows the tree at each corner. Against the ideal clock every
# input would need up to 160 ps of hold buffers at the fast corner, which the
# whole design does not have. Before the tree the arrival is zero.
if {$unit_mode} {
  set port_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
} else {
  set port_reference {}
}

set_input_delay -clock clk {*}$port_reference -max $input_max $data_inputs
set_input_delay -clock clk {*}$port_reference -min $input_min $data_inputs
set_output_delay -clock clk {*}$port_reference -max $output_max $data_outputs
set_output_delay -clock clk {*}$port_reference -min $output_min $data_outputs

# The reset port gets the same budget. At the top its only readers are the
# asynchronous pins of the synchronizer, so no path from it is timed. A unit's
# reset port is the synchronizer's output, and once layout has built its tree
# recovery and removal from it are timed like any input.
set_input_delay -clock clk {*}$port_reference -max $input_max $reset_port
set_input_delay -clock clk {*}$port_reference -min $input_min $reset_port
if {!$unit_mode || !$reset_timed} {
  set_false_path -from $reset_port
}

# Recovery and removal into the asynchronous resets are left to layout, because
# before placement the synchronized reset is one unbuffered net to every flop.
# Layout sets reset_tree_built and reads this file again once the tree exists.
if {!$reset_timed} {
  set_false_path -to [all_registers -async_pins]
}

set_load 2 $data_outputs
