# Macro pins on the routing tracks

# Move each macro by less than one track so that its pins meet the tracks.
# The ASAP7 SRAM macros have 24 nm square pins on their edge, 24 nm from the
# ends of their own power stripes. A via from the layer above lands on a track,
# and its pad reaches the stripe unless that track lies on the macro edge, so
# the outer edge of the pins is put on a track of the layer above and their
# middle on a track of their own layer.
set block [ord::get_db_block]
set tech [ord::get_db_tech]

proc ats_track_pattern {block layer axis} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "no track grid on [$layer getName]"
  }
  if {$axis eq "x"} {
    return [$grid getGridPatternX 0]
  }
  return [$grid getGridPatternY 0]
}

proc ats_snap {value origin step} {
  return [expr {$origin + round(double($value - $origin) / $step) * $step}]
}

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Find the first signal pin
  set pin_iterm ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {POWER GROUND} && [llength [[$iterm getMTerm] getMPins]] > 0} {
      set pin_iterm $iterm
      break
    }
  }
  if {$pin_iterm eq ""} {
    continue
  }
  set pin_layer [[lindex [[lindex [[$pin_iterm getMTerm] getMPins] 0] getGeometry] 0] getTechLayer]
  set pin_box [$pin_iterm getBBox]
  set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set inst_box [$inst getBBox]
  if {[$pin_box xMin] == [$inst_box xMin]} {
    set pin_x [$pin_box xMin]
  } elseif {[$pin_box xMax] == [$inst_box xMax]} {
    set pin_x [$pin_box xMax]
  }
  if {[$pin_box yMin] == [$inst_box yMin]} {
    set pin_y [$pin_box yMin]
  } elseif {[$pin_box yMax] == [$inst_box yMax]} {
    set pin_y [$pin_box yMax]
  }

  # Find the tracks of the pin layer and the layer above
  set upper_layer [$pin_layer getUpperLayer]
  while {$upper_layer ne "NULL" && [$upper_layer getType] ne "ROUTING"} {
    set upper_layer [$upper_layer getUpperLayer]
  }
  if {[$pin_layer getDirection] eq "HORIZONTAL"} {
    set y_pattern [ats_track_pattern $block $pin_layer y]
    set x_pattern [ats_track_pattern $block $upper_layer x]
  } else {
    set x_pattern [ats_track_pattern $block $pin_layer x]
    set y_pattern [ats_track_pattern $block $upper_layer y]
  }

  # Shift the macro so that the pin middle meets both
  lassign [$inst getLocation] x y
  lassign $x_pattern x_origin x_count x_step
  lassign $y_pattern y_origin y_count y_step
  set dx [expr {[ats_snap $pin_x $x_origin $x_step] - $pin_x}]
  set dy [expr {[ats_snap $pin_y $y_origin $y_step] - $pin_y}]
  if {$dx != 0 || $dy != 0} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "macro_snap: moved $moved macros onto the tracks"
