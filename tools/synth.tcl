# WORDS
set settings [dict create param {} blackbox {} macros {} dont_use {} threads 4 stages {} same_polarity 0 \
  period {}]
foreach {name value} $argv {
  dict set settings $name $value
}
foreach name {top filelist sdc out libs} {
  if {![dict exists $settings $name]} {
    puts stderr "synth.tcl: missing word '$name'"
    exit 2
  }
}
set out [dict get $settings out]

# LIBRARIES
read_liberty {*}[dict get $settings libs]
set_dont_use [dict get $settings dont_use]

# Netlists for layout keep every register in its written polarity and leave
# their inner stages beside them, for the equivalence check.
if {[dict get $settings same_polarity]} {
  set_design_rules -same_polarity
}
# DESIGN
set rtl_options [list -top [dict get $settings top] -ignore_assertions]
foreach param [dict get $settings param] {
  lappend rtl_options -parameter $param
}
foreach box [dict get $settings blackbox] {
  lappend rtl_options -blackbox $box
}

# The file list is expanded here because read_rtl takes files, not -f lists.
set sources {}
proc list_file_words {path} {
  set words {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  return $words
}

proc expand_list {words} {
  global sources rtl_options
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      expand_list [list_file_words [lindex $words $index]]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          lappend rtl_options -include $dir
        }
      }
    } else {
      lappend sources $word
    }
    incr index
  }
}
expand_list [list -f [dict get $settings filelist]]
read_rtl {*}$rtl_options {*}$sources

set_thread_count [dict get $settings threads]
read_sdc [dict get $settings sdc]

# SYNTHESIS
set synth_options {}
if {[dict get $settings stages] ne ""} {
  lappend synth_options -stages [dict get $settings stages]
}
# A shorter build period leaves the netlist room for the wires that the
# report charges by fan-out. The reports still time against the SDC clock.
if {[dict get $settings period] ne ""} {
  lappend synth_options -period [dict get $settings period]
}
synthesize {*}$synth_options

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 1 > $out/path.txt
report_checks -path_count 20 -format end > $out/ends.txt
report_estimate > $out/estimate.txt
write_netlist $out/netlist.v

# SUMMARY
proc file_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

set estimate_slack none
foreach {match slack} [regexp -all -inline {Path from [^\n]*, slack (-?[0-9.]+)} [file_text $out/estimate.txt]] {
  if {$estimate_slack eq "none" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
set path_text [file_text $out/path.txt]
set endpoint none
set startpoint none
regexp -line {^Endpoint (\S+),} $path_text match endpoint
regexp -line {^Startpoint (\S+),} $path_text match startpoint
set results [file_text $out/results.txt]
regexp -line {^cells (\S+)} $results match cells
regexp -line {^registers (\S+)} $results match registers
regexp -line {^area (\S+)} $results match area
regexp -line {^peak memory (\S+ \S+)} $results match memory
regexp -line {^cpu (\S+ \S+)} $results match cpu

set macros 0
foreach {match count name} [regexp -all -inline -line {^\s*(\d+)\s+\S+\s+(\S+)\s*$} [file_text $out/cells.txt]] {
  if {[lsearch -exact [dict get $settings macros] $name] >= 0} {
    incr macros $count
  }
}

set summary [open $out/summary.txt w]
puts $summary "module            [dict get $settings top]"
puts $summary "parameters        [dict get $settings param]"
puts $summary "cells             $cells ($registers registers)"
puts $summary "slack, estimate   $estimate_slack ps (layout estimate with clock tree)"
puts $summary "slack, report     [format %.1f [worst_slack -max]] ps (ideal clock, fan-out wires)"
if {[dict get $settings period] ne ""} {
  puts $summary "built for         [dict get $settings period] ps"
}
puts $summary "worst path        $startpoint -> $endpoint"
close $summary

# The same figures as one line of fields for the table of the bottom-up build.
set record [open $out/summary.tsv w]
puts $record [join [list [dict get $settings top] [dict get $settings param] $cells $registers $macros \
  $area [format %.1f [worst_slack -max]] $estimate_slack $startpoint $endpoint $cpu $memory] "\t"]
close $record
