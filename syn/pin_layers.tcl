# Port pin layers

# Give each edge a second pin layer when the ports outnumber the tracks of the
# default layers along the die edge. A unit laid out alone brings every bus of
# its parent to its edge, and a small core can have more ports than its edge
# has tracks. Units whose ports fit keep the default layers.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set die [$block getDieArea]

proc ats_edge_tracks {block tech layer_name axis low high} {
  set layer [$tech findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "no track grid on $layer_name"
  }
  if {$axis eq "x"} {
    lassign [$grid getGridPatternX 0] origin count step
  } else {
    lassign [$grid getGridPatternY 0] origin count step
  }
  return [expr {max(0, ($high - max($low, $origin)) / $step)}]
}

# Count the positions of the default layers
set horizontal [lindex $::env(IO_PLACER_H) 0]
set vertical [lindex $::env(IO_PLACER_V) 0]
set positions [expr {
  2 * [ats_edge_tracks $block $tech $horizontal y [$die yMin] [$die yMax]] +
  2 * [ats_edge_tracks $block $tech $vertical x [$die xMin] [$die xMax]]
}]
set pins [llength [$block getBTerms]]

# Add the next layer of each direction where they run short
if {$pins > $positions} {
  set next_horizontal [[$tech findRoutingLayer [expr {[[$tech findLayer $horizontal] getRoutingLevel] + 2}]] getName]
  set next_vertical [[$tech findRoutingLayer [expr {[[$tech findLayer $vertical] getRoutingLevel] + 2}]] getName]
  set ::env(IO_PLACER_H) [list $horizontal $next_horizontal]
  set ::env(IO_PLACER_V) [list $vertical $next_vertical]
}
puts "pin_layers: $pins ports, $positions edge tracks on $horizontal and $vertical, pins on $::env(IO_PLACER_H) and $::env(IO_PLACER_V)"
