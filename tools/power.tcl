# LIBRARIES, NETLIST AND CONSTRAINTS
# Arguments come from the environment because sta passes none to a script.
foreach library $::env(POWER_LIBS) {
  read_liberty $library
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

set units {}
foreach unit $::env(POWER_UNITS) {
  lappend units [get_cells $unit]
}

# ONE REPORT PER VCD
# An annotation stays until its pin is read again, so a later file must
# annotate every pin of the one before.
foreach {label vcd_file} $::env(POWER_VCDS) {
  puts "=== $label $vcd_file"
  read_vcd -scope $::env(POWER_SCOPE) $vcd_file
  report_activity_annotation
  report_power -digits 6
  report_power -instances $units -digits 6
}
