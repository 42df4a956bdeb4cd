# ARGUMENTS
# Words of the form key=value: top, files, sdc, libs, out and stages are
# needed. The settings follow synth.tcl for a unit, so that the stages written
# here describe the same build as the netlist that goes to layout.
array set option {dont_use {} threads 1 unit_ports 1}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "argument not of the form key=value: $word"
  }
  set option($key) $value
}
foreach key {top files sdc libs out stages} {
  if {![info exists option($key)] || $option($key) eq ""} {
    error "missing argument $key="
  }
}

# SOURCES
proc read_file_list {list_file} {
  set sources {}
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0} continue
    if {[lindex $words 0] eq "-f"} {
      lappend sources {*}[read_file_list [lindex $words 1]]
    } elseif {[llength $words] == 1 && ![string match -* [lindex $words 0]]} {
      lappend sources [lindex $words 0]
    } else {
      error "$list_file: cannot read the line '$line'"
    }
  }
  return $sources
}

set sources {}
foreach list_file $option(files) {
  lappend sources {*}[read_file_list $list_file]
}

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
