# Paths from an input port to an output port of one unit, after synth.tcl.
# Words beyond those of synth.tcl: allowed, the outputs that such a path may
# reach, and due, the outputs of a budgeted pair with the time they are due.
source tools/synth.tcl
foreach name {allowed due} {
  if {![dict exists $settings $name]} {
    puts stderr "boundary.tcl: missing word '$name'"
    exit 2
  }
}

proc port_name {pin} {
  regsub {\[[0-9]+\]$} $pin {} name
  return $name
}

set starts [delete_from_list [all_inputs] [get_ports clk_i]]
report_checks -from $starts -to [all_outputs] -path_count 100000 -format end > $out/through.txt

set failures {}
set count 0
foreach line [split [file_text $out/through.txt] "\n"] {
  if {[string trim $line] eq "" || $line eq "no path is found"} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line match endpoint slack startpoint]} {
    lappend failures "unparsed line: $line"
    continue
  }
  incr count
  set name [port_name $endpoint]
  if {[lsearch -exact [dict get $settings allowed] $name] < 0} {
    lappend failures "$startpoint -> $endpoint: no path may cross the unit to this output"
  } elseif {$slack < 0} {
    lappend failures "$startpoint -> $endpoint: slack $slack ps"
  }
}

# A budgeted output must be due at its share of the period, else the pair is
# not in force and the unit run times it against the default budget.
foreach {name due} [dict get $settings due] {
  report_checks -from $starts -to [get_ports $name*] -path_count 1 > $out/through_$name.txt
  set text [file_text $out/through_$name.txt]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+required$} $text match required]} {
    lappend failures "$name: no timed path from an input"
  } elseif {abs($required - $due) > 0.5} {
    lappend failures "$name: due at $required ps, its pair gives $due ps"
  }
}

set result [open $out/boundary.txt w]
puts $result "unit              [dict get $settings top] [dict get $settings param]"
puts $result "through paths     $count endpoints"
foreach failure $failures {
  puts $result "fail              $failure"
}
puts $result [expr {[llength $failures] ? "result            fail" : "result            pass"}]
close $result
exit [expr {[llength $failures] ? 1 : 0}]
