# SLACK BY CORNER
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# ROUTING
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets signal $signal_nets unrouted $unrouted"

# CELLS
set instances [[ord::get_db_block] getInsts]
set physical 0
foreach inst $instances {
  if {[[$inst getMaster] isFiller] || [[$inst getMaster] getType] in {CORE_WELLTAP CORE_SPACER}} {
    incr physical
  }
}
puts $report "cells all [llength $instances] logic [expr {[llength $instances] - $physical}]"

# MACROS
# A macro without a Liberty cell would drop out of the slacks above unseen.
set macros 0
set timed 0
foreach inst $instances {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    if {[llength [get_lib_cells -quiet */[$master getName]]] > 0} {
      incr timed
    }
  }
}
puts $report "macros all $macros timed $timed"
close $report
