# DIE EDGE FROM THE PORTS
# The die is normally sized by CORE_UTILIZATION. A block whose ports need more
# pin positions than the edge of that die holds gets a lower utilization, so
# that its die edge is the one the ports need. Every other block keeps the
# shared utilization.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$tech getDbUnitsPerMicron]

set ports 0
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] ni {POWER GROUND}} {
    incr ports
  }
}

set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Pin positions per micron of die edge, two edges on each pin layer
lassign $::env(PNR_PIN_LAYERS) layer_h layer_v
set pitch_h [expr {double([[$tech findLayer $layer_h] getPitch]) / $dbu}]
set pitch_v [expr {double([[$tech findLayer $layer_v] getPitch]) / $dbu}]
set per_micron [expr {2.0 / $pitch_h + 2.0 / $pitch_v}]

# The pin placer leaves the tracks near each corner free (about 0.7 um on each
# side of a corner), so the rule keeps 1 um there and 2% of spare positions.
set corner 1.0
set spare 1.02
set edge_ports [expr {$ports * $spare / $per_micron + 2 * $corner}]

set utilization $::env(CORE_UTILIZATION)
set margin $::env(CORE_MARGIN)
set edge_cells [expr {sqrt($cell_area / ($utilization / 100.0)) + 2 * $margin}]

puts [format "pin floorplan: %d ports, %.1f um2 of cells, die edge %.2f um from the cells, %.2f um from the ports" \
  $ports $cell_area $edge_cells $edge_ports]
if {$edge_ports > $edge_cells} {
  set core [expr {$edge_ports - 2 * $margin}]
  set ::env(CORE_UTILIZATION) [expr {floor(10000.0 * $cell_area / ($core * $core)) / 100.0}]
  puts "pin floorplan: pin-limited, core utilization $::env(CORE_UTILIZATION)%"
}
