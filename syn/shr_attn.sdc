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
# A unit port that is also a port of the block (the APB, the AXI manager and
# the interrupt) is a chip port.
set reset_port [get_ports rst_n]
set inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set chip_port_patterns {apb_* m_axi_* irq}

# The ports of a list whose names match a pattern (chip 1) or match none (chip 0).
proc select_ports {ports patterns chip} {
  set selected {}
  foreach port $ports {
    set name [get_full_name $port]
    set matched 0
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set matched 1
        break
      }
    }
    if {$matched == $chip} {
      lappend selected $port
    }
  }
  return $selected
}

# PORT BUDGETS
# The AXI and APB neighbours take 1,000 ps of the cycle on each side, counted
# from the clock port. A unit run sets unit_ports. Its chip ports then keep
# these budgets, and every other port faces another unit: its inputs come
# from another unit's flops and arrive after about a clock-to-output delay,
# and its outputs keep 1,000 ps, enough for a flop and port buffers but not
# for logic.
# Layout reads this file inside the flow's own scripts, where the mode comes
# from the environment.
if {![info exists ::unit_ports] && [info exists ::env(SHR_UNIT_PORTS)]} {
  set ::unit_ports $::env(SHR_UNIT_PORTS)
}
set unit_mode [expr {[info exists ::unit_ports] && $::unit_ports}]
set reset_timed [expr {[info exists ::reset_tree_built] && $::reset_tree_built}]

set chip_max 1000
set chip_min 20
set unit_input_max 250
set unit_output_max 1500
set unit_min 20

if {$unit_mode} {
  set chip_inputs [select_ports $inputs $chip_port_patterns 1]
  set chip_outputs [select_ports $data_outputs $chip_port_patterns 1]
  set unit_inputs [select_ports $inputs $chip_port_patterns 0]
  set unit_outputs [select_ports $data_outputs $chip_port_patterns 0]
} else {
  set chip_inputs $inputs
  set chip_outputs $data_outputs
  set unit_inputs {}
  set unit_outputs {}
}

# A unit's neighbours hang on the same clock tree, so the delays of its other
# ports count from the clock's arrival at one of its own registers. Once
# layout has built the tree this follows the tree at each corner. Against the
# ideal clock every such input would need up to 160 ps of hold buffers at the
# fast corner. Before the tree the arrival is zero. Chip ports face neighbours
# clocked from the clock port, so they count from the ideal clock.
set port_reference {}
if {$unit_mode} {
  set port_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

if {[llength $chip_inputs] > 0} {
  set_input_delay -clock clk -max $chip_max $chip_inputs
  set_input_delay -clock clk -min $chip_min $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -clock clk -max $chip_max $chip_outputs
  set_output_delay -clock clk -min $chip_min $chip_outputs
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk {*}$port_reference -max $unit_input_max $unit_inputs
  set_input_delay -clock clk {*}$port_reference -min $unit_min $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk {*}$port_reference -max $unit_output_max $unit_outputs
  set_output_delay -clock clk {*}$port_reference -min $unit_min $unit_outputs
}

# The reset port is among the inputs above, with the budget of the other
# inputs. At the top its only readers are the asynchronous pins of the
# synchronizer, so no path from it is timed. A unit's reset port is the
# synchronizer's output, and once layout has built its tree recovery and
# removal from it are timed like any input.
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
