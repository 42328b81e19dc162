# Macro pin access

# Move each macro by less than one track so that its pins meet the tracks of
# their own layer, and keep the layer above off the pin edge. The ASAP7 SRAM
# macros have 24 nm square pins on their edge, and the power stripes of
# fakeregfile_128x64 on the same layer start 24 nm behind them.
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
set blocked 0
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

  # Block the layer above along the pin edge
  # A via dropped from the layer above onto the middle of a pin has a pad
  # that comes within the wide-metal spacing (72 nm) of the macro's power
  # stripes. With the tracks on the edge and on either side blocked, every
  # pin is entered on its own layer from outside the macro.
  set inst_box [$inst getBBox]
  set pin_box [$pin_iterm getBBox]
  set reach [expr {[$upper_layer getPitch] + [$upper_layer getWidth] / 2}]
  if {[$pin_layer getDirection] eq "HORIZONTAL"} {
    set edges [list [$inst_box xMin] [$pin_box xMin] [$inst_box xMax] [$pin_box xMax]]
  } else {
    set edges [list [$inst_box yMin] [$pin_box yMin] [$inst_box yMax] [$pin_box yMax]]
  }
  lassign $edges low pin_low high pin_high
  if {$pin_low == $low} {
    set edge $low
  } elseif {$pin_high == $high} {
    set edge $high
  } else {
    continue
  }
  if {[$pin_layer getDirection] eq "HORIZONTAL"} {
    odb::dbObstruction_create $block $upper_layer [expr {$edge - $reach}] [$inst_box yMin] \
      [expr {$edge + $reach}] [$inst_box yMax]
  } else {
    odb::dbObstruction_create $block $upper_layer [$inst_box xMin] [expr {$edge - $reach}] \
      [$inst_box xMax] [expr {$edge + $reach}]
  }
  incr blocked
}
puts "macro_snap: moved $moved macros onto the tracks and blocked the layer above along $blocked pin edges"
