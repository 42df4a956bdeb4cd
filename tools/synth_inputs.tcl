# ARGUMENTS
# Words of the form key=value into the array option, over the defaults given,
# with the keys that must be set.
proc read_options {words defaults needed} {
  upvar option option
  array set option $defaults
  foreach word $words {
    if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
      error "argument not of the form key=value: $word"
    }
    set option($key) $value
  }
  foreach key $needed {
    if {![info exists option($key)] || $option($key) eq ""} {
      error "missing argument $key="
    }
  }
}

# SOURCES
# File lists hold one path a line, comments and nested -f lists, with paths
# counted from the folder the run starts in.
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

proc read_file_lists {list_files} {
  set sources {}
  foreach list_file $list_files {
    lappend sources {*}[read_file_list $list_file]
  }
  return $sources
}
