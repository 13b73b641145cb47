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

# SUPPLY PINS OF MACROS
# A supply pin of a macro counts as connected where a grid wire of its net
# overlaps one of its shapes on the same layer, or a grid via lands on one.
set supply_pins 0
set connected_pins 0
foreach inst $instances {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set transform [$inst getTransform]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {POWER GROUND}} {
      continue
    }
    incr supply_pins
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      continue
    }
    set pin_shapes {}
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq "NULL"} {
          continue
        }
        set rect [$box getBox]
        $transform apply $rect
        lappend pin_shapes [list [[$box getTechLayer] getName] [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]]
      }
    }
    set outline [$inst getBBox]
    set found 0
    foreach swire [$net getSWires] {
      foreach shape [$swire getWires] {
        if {[$shape xMax] < [$outline xMin] || [$shape xMin] > [$outline xMax]
            || [$shape yMax] < [$outline yMin] || [$shape yMin] > [$outline yMax]} {
          continue
        }
        if {[$shape isVia]} {
          set via [$shape getTechVia]
          if {$via eq "NULL"} {
            set via [$shape getBlockVia]
          }
          set layers [list [[$via getBottomLayer] getName] [[$via getTopLayer] getName]]
        } else {
          set layers [list [[$shape getTechLayer] getName]]
        }
        foreach pin_shape $pin_shapes {
          lassign $pin_shape layer x0 y0 x1 y1
          if {$layer in $layers && [$shape xMin] <= $x1 && [$shape xMax] >= $x0
              && [$shape yMin] <= $y1 && [$shape yMax] >= $y0} {
            set found 1
            break
          }
        }
        if {$found} {
          break
        }
      }
      if {$found} {
        break
      }
    }
    incr connected_pins $found
  }
}
puts $report "supply pins of macros all $supply_pins connected $connected_pins"
close $report
