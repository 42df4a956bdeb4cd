# LIBRARIES, NETLIST AND CONSTRAINTS
# Arguments come from the environment because sta passes none to a script.
# The netlist is one unit's module, timed with the unit budgets on its ports.
set started [clock milliseconds]
foreach library $::env(POWER_LIBS) {
  read_liberty $library
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
set ::unit_ports 1
read_sdc $::env(POWER_SDC)

# ACTIVITY
# Register outputs and the unit's ports come from the window. The tool gives
# every pin on a defined clock the clock's own activity and ignores the dump,
# so for a window in which the unit clock is stopped, the clock is defined again
# once the dump has been read, with a period of one second and so no edge in
# the window. Removing the clock or tying it to 0 made report_power crash.
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)
if {$::env(POWER_CLOCK_STOPPED)} {
  create_clock -name clk -period 1e12 [get_ports clk]
}
report_activity_annotation
set loaded [clock milliseconds]

# REPORT
# The design report has the group first and the total as its fourth figure.
with_output_to_variable design_text { report_power -digits 6 }
puts $design_text
set figure ""
foreach line [split $design_text "\n"] {
  set words [regexp -all -inline {\S+} $line]
  if {[lindex $words 0] eq "Total" && [llength $words] >= 5} {
    set figure [lindex $words 4]
    break
  }
}
if {![string is double -strict $figure]} {
  error "no total power in the report"
}
set finished [clock milliseconds]
puts [format "seconds load %.0f report %.0f" [expr {($loaded - $started) / 1000.0}] \
        [expr {($finished - $loaded) / 1000.0}]]
puts [format "power %s %s %.6e" $::env(POWER_WINDOW) $::env(POWER_UNIT) $figure]
