# ARGUMENTS
# top, files, sdc, libs, out and stages are needed. The settings follow
# synth.tcl for a unit, so that the stages written here describe the same
# build as the netlist that goes to layout.
source [file join [file dirname [info script]] synth_inputs.tcl]
read_options $argv {boxes {} dont_use {} figures {} parameters {} threads 1 unit_ports 1} \
  {top files sdc libs out stages}
set sources [read_file_lists $option(files)]

# LIBRARIES AND DESIGN
foreach library $option(libs) {
  read_liberty $library
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use $option(dont_use)
}
set read_options {}
foreach parameter $option(parameters) {
  lappend read_options -parameter $parameter
}
# A box with parameters is named by their values, as the reference names it.
foreach box $option(boxes) {
  lappend read_options -blackbox $box
}
if {[llength $option(boxes)] > 0} {
  lappend read_options -boxes_by_parameters
}
read_rtl -top $option(top) {*}$read_options {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity
set_thread_count $option(threads)

set unit_ports $option(unit_ports)
read_sdc $option(sdc)

# BUILD
if {[llength $option(figures)] > 0} {
  set_layout_estimate -figures $option(figures)
}
file mkdir $option(out)
synthesize -stages $option(stages)
write_netlist $option(out)/$option(top).v
