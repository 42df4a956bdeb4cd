# ARGUMENTS
# top, files, sdc, out and libs are needed, and libs lists the macros'
# libraries last because the first sets the units.
source [file join [file dirname [info script]] synth_inputs.tcl]
read_options $argv {dont_use {} figures {} groups {} keep {} parameters {} threads 1 unit_ports 0} \
  {top files sdc out libs}
set sources [read_file_lists $option(files)]
file mkdir $option(out)

# LIBRARIES AND DESIGN
foreach library $option(libs) {
  read_liberty $library
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use $option(dont_use)
}

set parameter_options {}
foreach parameter $option(parameters) {
  lappend parameter_options -parameter $parameter
}
read_rtl -top $option(top) {*}$parameter_options {*}$sources
if {[llength $option(keep)] > 0} {
  set_keep_hierarchy {*}$option(keep)
}
set_reset_inputs rst_n
set_design_rules -same_polarity
set_thread_count $option(threads)

# The constraints read unit_ports as a global variable.
set unit_ports $option(unit_ports)
read_sdc $option(sdc)

if {[llength $option(figures)] > 0} {
  set_layout_estimate -figures $option(figures)
}
synthesize

# TOOL REPORTS
set out $option(out)
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types > $out/check_types.rpt
report_checks -path_count 20 -format end > $out/endpoints.rpt
report_checks -path_count 5 > $out/paths.rpt
report_checks -from [all_registers] -to [all_registers -data_pins] -path_count 5 > $out/internal.rpt
write_netlist $out/$option(top).v

# SUMMARY
# One line a figure, for the timing gate and the tables of the README.
proc is_register {cell_name} {
  return [regexp {^(DFF|DHL|DLL|ICG|SDF)} $cell_name]
}

proc worst_path {report_file} {
  set channel [open $report_file r]
  set text [read $channel]
  close $channel
  set slack none
  set start none
  set end none
  regexp -line {^Endpoint (\S+), slack (\S+)} $text -> end slack
  regexp -line {^Startpoint ([^,\s]+)} $text -> start
  return [list $slack $start $end]
}

set summary [open $out/summary.txt w]
set all_cells [get_cells *]
set register_count 0
set total_area 0.0
array set macro_count {}

# A kept unit's cells are named after its instance, with a slash or a dot.
foreach group $option(groups) {
  set group_cells($group) 0
  set group_area($group) 0.0
  set group_registers($group) {}
}

foreach cell $all_cells {
  set cell_name [get_property $cell ref_name]
  set area [get_property $cell area]
  set register [is_register $cell_name]
  set total_area [expr {$total_area + $area}]
  if {$register} {
    incr register_count
  }
  if {[get_property $cell is_macro]} {
    if {![info exists macro_count($cell_name)]} {
      set macro_count($cell_name) 0
    }
    incr macro_count($cell_name)
  }
  if {[regexp {^([^./]+)[./]} [get_full_name $cell] -> prefix] && [info exists group_cells($prefix)]} {
    incr group_cells($prefix)
    set group_area($prefix) [expr {$group_area($prefix) + $area}]
    if {$register} {
      lappend group_registers($prefix) $cell
    }
  }
}
set worst [worst_path $out/paths.rpt]
set internal [worst_path $out/internal.rpt]

# The estimate adds the clock tree and port buffers that report_checks leaves
# out. Its slacks count against the aimed share of the period, so the unused
# rest of each module's period is added back to give the slack at the clock.
set estimate_slack none
set aim_unused none
set channel [open $out/estimate.rpt r]
foreach line [split [read $channel] "\n"] {
  regexp {^Module .*, of which the aim leaves (\S+) unused} $line -> aim_unused
  if {[regexp {^Path from .*, slack (\S+)$} $line -> slack]} {
    if {![string is double -strict $aim_unused]} {
      error "no aim before the paths of estimate.rpt"
    }
    set slack [expr {$slack + $aim_unused}]
    if {$estimate_slack eq "none" || $slack < $estimate_slack} {
      set estimate_slack [format %.1f $slack]
    }
  }
}
close $channel

puts $summary "design $option(top)"
puts $summary "cells [llength $all_cells]"
puts $summary "registers $register_count"
puts $summary "area [format %.1f $total_area]"
foreach cell_name [lsort [array names macro_count]] {
  puts $summary "macro $cell_name $macro_count($cell_name)"
}
puts $summary "worst_slack [format %.1f [worst_slack]]"
puts $summary "total_negative_slack [format %.1f [total_negative_slack]]"
puts $summary "path_slack [lindex $worst 0]"
puts $summary "estimate_slack $estimate_slack"
puts $summary "worst_start [lindex $worst 1]"
puts $summary "worst_end [lindex $worst 2]"
puts $summary "internal_slack [lindex $internal 0]"
puts $summary "internal_start [lindex $internal 1]"
puts $summary "internal_end [lindex $internal 2]"

# UNITS
# Paths are grouped by the unit of their end point.
foreach group $option(groups) {
  set report_file $out/unit_$group.rpt
  if {[llength $group_registers($group)] > 0} {
    report_checks -to $group_registers($group) -path_count 3 > $report_file
  } else {
    set channel [open $report_file w]
    puts $channel "no registers in $group"
    close $channel
  }
  set path [worst_path $report_file]
  puts $summary [format "unit %s cells %d registers %d area %.1f slack %s start %s end %s" \
      $group $group_cells($group) [llength $group_registers($group)] $group_area($group) {*}$path]
}
close $summary
