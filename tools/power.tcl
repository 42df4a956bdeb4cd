# LIBRARIES, NETLIST AND CONSTRAINTS
# Arguments come from the environment because sta passes none to a script.
foreach library $::env(POWER_LIBS) {
  read_liberty $library
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

set units $::env(POWER_UNITS)
set unit_cells {}
foreach unit $units {
  set cell [get_cells -quiet $unit]
  if {[llength $cell] != 1} {
    error "no instance $unit in the netlist"
  }
  lappend unit_cells $cell
}

# JOB CYCLES
# The standard job's own log gives the cycles from doorbell to completion and
# the first-to-last beat cycles of each pass. The rest of the job is counted
# at the power of the idle window.
set channel [open $::env(POWER_JOB_LOG) r]
set job_log [read $channel]
close $channel
if {![regexp {doorbell to completion (\d+) cycles} $job_log -> job_cycles]
    || ![regexp {pass-1 read beats on [0-9.]+% of (\d+) cycles} $job_log -> pass1_cycles]
    || ![regexp {pass-2 read beats on [0-9.]+% of (\d+) cycles} $job_log -> pass2_cycles]} {
  error "no cycle counts in $::env(POWER_JOB_LOG)"
}
set rest_cycles [expr {$job_cycles - $pass1_cycles - $pass2_cycles}]
if {$rest_cycles < 0} {
  error "passes longer than the job"
}
puts "cycles job $job_cycles pass1 $pass1_cycles pass2 $pass2_cycles rest $rest_cycles"

# ONE REPORT PER WINDOW
# An annotation stays until its pin is read again, and every window annotates
# the same register pins, so no activity carries over from the one before.
# The design report has the group first and the instance report has the
# instance last, with the total as the fourth figure in both.
proc total_of {text name column} {
  foreach line [split $text "\n"] {
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] < 5 || [lindex $words $column] ne $name} continue
    set figure [lindex $words [expr {$column == 0 ? 4 : 3}]]
    if {[string is double -strict $figure]} {
      return $figure
    }
  }
  error "no power figure for $name"
}

array set power {}
foreach {label vcd_file} $::env(POWER_VCDS) {
  puts "=== $label $vcd_file"
  read_vcd -scope $::env(POWER_SCOPE) $vcd_file
  report_activity_annotation
  with_output_to_variable design_text { report_power -digits 6 }
  puts $design_text
  with_output_to_variable unit_text { report_power -instances $unit_cells -digits 6 }
  puts $unit_text
  set power($label,total) [total_of $design_text Total 0]
  foreach unit $units {
    set power($label,$unit) [total_of $unit_text $unit end]
  }
}

# SUMMARY
# Watts, one line a window and group, then the job's weighted average.
foreach label {pass1 pass2 idle} {
  if {![info exists power($label,total)]} {
    error "no window $label"
  }
}
foreach group [concat total $units] {
  foreach {label vcd_file} $::env(POWER_VCDS) {
    puts [format "power %s %s %.6e" $label $group $power($label,$group)]
  }
  set energy [expr {$power(pass1,$group) * $pass1_cycles + $power(pass2,$group) * $pass2_cycles
                    + $power(idle,$group) * $rest_cycles}]
  puts [format "power job %s %.6e" $group [expr {$energy / $job_cycles}]]
}
