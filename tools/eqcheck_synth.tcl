# ARGUMENTS
# top, files, sdc, libs, out and stages are needed. The settings follow
# synth.tcl for a unit, so that the stages written here describe the same
# build as the netlist that goes to layout.
source [file join [file dirname [info script]] synth_inputs.tcl]
read_options $argv {dont_use {} threads 1 unit_ports 1} {top files sdc libs out stages}
set sources [read_file_lists $option(files)]

# LIBRARIES AND DESIGN
foreach library $option(libs) {
  read_liberty $library
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use $option(dont_use)
}
read_rtl -top $option(top) {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity
set_thread_count $option(threads)

set unit_ports $option(unit_ports)
read_sdc $option(sdc)

# BUILD
file mkdir $option(out)
synthesize -stages $option(stages)
write_netlist $option(out)/$option(top).v
