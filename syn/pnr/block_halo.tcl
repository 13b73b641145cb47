# HALO AROUND EACH BLOCK
# The grid runs up to the block outline, and the straps there close the
# tracks that lead to the pins on every track of the block edges. Shapes that
# reach into the halo are cut back to its edge, and vias in it are removed.
set block [ord::get_db_block]
set halo_x [ord::microns_to_dbu $::env(MACRO_ROWS_HALO_X)]
set halo_y [ord::microns_to_dbu $::env(MACRO_ROWS_HALO_Y)]
set strap_layers {M5 M6} ;# straps of block_pdn.tcl
set zones {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [string match fakeregfile_* [$master getName]]} {
    continue
  }
  set box [$inst getBBox]
  lappend zones [list [expr {[$box xMin] - $halo_x}] [expr {[$box yMin] - $halo_y}] \
    [expr {[$box xMax] + $halo_x}] [expr {[$box yMax] + $halo_y}]]
}

# SHAPES IN A HALO
set removed 0
set trimmed 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach shape [$swire getWires] {
      if {![$shape isVia] && [[$shape getTechLayer] getName] ni $strap_layers} {
        continue
      }
      set pieces [list [list [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]]]
      set touched 0
      foreach zone $zones {
        lassign $zone zx0 zy0 zx1 zy1
        set kept {}
        foreach piece $pieces {
          lassign $piece x0 y0 x1 y1
          if {$x1 <= $zx0 || $x0 >= $zx1 || $y1 <= $zy0 || $y0 >= $zy1} {
            lappend kept $piece
            continue
          }
          if {[$shape isVia]} {
            if {$x0 >= $zx0 && $x1 <= $zx1 && $y0 >= $zy0 && $y1 <= $zy1} {
              set touched 1
              continue
            }
            lappend kept $piece
            continue
          }
          set touched 1
          if {$x1 - $x0 >= $y1 - $y0} {
            if {$x0 < $zx0} { lappend kept [list $x0 $y0 $zx0 $y1] }
            if {$x1 > $zx1} { lappend kept [list $zx1 $y0 $x1 $y1] }
          } else {
            if {$y0 < $zy0} { lappend kept [list $x0 $y0 $x1 $zy0] }
            if {$y1 > $zy1} { lappend kept [list $x0 $zy1 $x1 $y1] }
          }
        }
        set pieces $kept
      }
      if {!$touched} {
        continue
      }
      if {[$shape isVia]} {
        odb::dbSBox_destroy $shape
        incr removed
        continue
      }
      set layer [$shape getTechLayer]
      set type [$shape getWireShapeType]
      odb::dbSBox_destroy $shape
      incr trimmed
      foreach piece $pieces {
        lassign $piece x0 y0 x1 y1
        odb::dbSBox_create $swire $layer $x0 $y0 $x1 $y1 $type
      }
    }
  }
}
# PINS OF THE GRID
# The straps that are pins of the top are cut back in the same way, or the
# router takes the pin shapes in the halo for metal.
set pins_trimmed 0
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach bpin [$bterm getBPins] {
    set boxes {}
    set changed 0
    foreach box [$bpin getBoxes] {
      set x0 [$box xMin]
      set y0 [$box yMin]
      set x1 [$box xMax]
      set y1 [$box yMax]
      foreach zone $zones {
        lassign $zone zx0 zy0 zx1 zy1
        if {$x1 <= $zx0 || $x0 >= $zx1 || $y1 <= $zy0 || $y0 >= $zy1} {
          continue
        }
        set changed 1
        if {$x1 - $x0 >= $y1 - $y0} {
          if {$x0 < $zx0} { set x1 $zx0 } else { set x0 $zx1 }
        } else {
          if {$y0 < $zy0} { set y1 $zy0 } else { set y0 $zy1 }
        }
      }
      if {$x1 > $x0 && $y1 > $y0} {
        lappend boxes [list [$box getTechLayer] $x0 $y0 $x1 $y1]
      }
    }
    if {!$changed} {
      continue
    }
    set status [$bpin getPlacementStatus]
    odb::dbBPin_destroy $bpin
    set new_pin [odb::dbBPin_create $bterm]
    foreach box $boxes {
      lassign $box layer x0 y0 x1 y1
      odb::dbBox_create $new_pin $layer $x0 $y0 $x1 $y1
    }
    $new_pin setPlacementStatus $status
    incr pins_trimmed
  }
}

puts "Block halos: [llength $zones] blocks, $trimmed grid shapes and $pins_trimmed pins cut back, $removed vias removed"
