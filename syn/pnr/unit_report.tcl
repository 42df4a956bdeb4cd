# FIGURES OF THE ROUTED UNIT
# One file a corner with the worst setup and hold paths, and one with the
# cells, area and nets, for the layout summary.
set report_dir $::env(REPORTS_DIR)

foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 \
    -format full -digits 1 > $report_dir/6_unit_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 \
    -format full -digits 1 > $report_dir/6_unit_hold_$corner.rpt
}

# PORT DELAYS
# Every port but the clock must carry a minimum and a maximum delay. The check
# lists the ports that lack either, and the port counts show that it ran.
check_setup -verbose -no_input_delay -no_output_delay > $report_dir/6_unit_ports.rpt

# The port delays as applied, one line a port and bound, for the check of the
# chip ports' budgets.
write_sdc -no_timestamp $report_dir/6_unit_ports.sdc

# NETS AND CELLS
# A signal net with two or more pins must carry a routed wire.
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}

set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]

set channel [open $report_dir/6_unit_figures.txt w]
puts $channel "design $::env(DESIGN_NAME)"
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "area %.1f" [expr {$area / $dbu / $dbu}]]
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted_nets"
puts $channel "input_ports [llength [all_inputs]]"
puts $channel "output_ports [llength [all_outputs]]"
close $channel
