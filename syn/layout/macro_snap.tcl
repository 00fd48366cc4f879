# Macro pin column alignment

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

# Return the origin and step of the tracks across a routing layer
proc track_pattern { block layer } {
  set grid [$block findTrackGrid $layer]
  if { $grid eq "NULL" } {
    error "no tracks on [$layer getName]"
  }
  if { [$layer getDirection] eq "HORIZONTAL" } {
    lassign [$grid getGridPatternY 0] origin count step
  } else {
    lassign [$grid getGridPatternX 0] origin count step
  }
  return [list $origin $step]
}

# Return the tracks of a layer that cross the span from low to high
proc tracks_crossing { pattern low high } {
  lassign $pattern origin step
  set first [expr { $origin + $step * int(ceil(double($low - $origin) / $step)) }]
  set crossing {}
  for { set track $first } { $track <= $high } { incr track $step } {
    lappend crossing $track
  }
  return $crossing
}

# Shift every macro so that its pin column sits midway between two tracks of
# the layer above its pins, where no via can land in a pin, then block that
# layer on the inside of the column
# The macros obstruct M4 only from 100 nm inside their pin edge, and nothing
# above it. The router then dropped vias on the first track inside the edge,
# whose landing pad bridged the 24 nm gap between a pin and the macro's own
# M4 power pin. Two tracks of blockage inside the column leave every pin to be
# entered on its own layer from outside the macro.
set moved 0
set blocked 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  incr macros

  # Find the span of the signal pins and their layer
  set low {}
  set high {}
  set pin_layer {}
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] in {POWER GROUND} } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [$box getTechLayer]
      }
    }
    set pin [$iterm getBBox]
    if { [$pin_layer getDirection] eq "HORIZONTAL" } {
      set pin_low [$pin xMin]
      set pin_high [$pin xMax]
    } else {
      set pin_low [$pin yMin]
      set pin_high [$pin yMax]
    }
    if { $low eq {} || $pin_low < $low } {
      set low $pin_low
    }
    if { $high eq {} || $pin_high > $high } {
      set high $pin_high
    }
  }
  if { $pin_layer eq {} } {
    continue
  }

  # Only a column of pins along one edge is aligned
  set above [$tech findRoutingLayer [expr { [$pin_layer getRoutingLevel] + 1 }]]
  lassign [track_pattern $block $above] origin step
  if { $high - $low > $step / 2 } {
    continue
  }

  # Move the pin centre to the midpoint between two tracks
  set centre [expr { ($low + $high) / 2 }]
  set offset [expr { ($centre - $origin) % $step }]
  set shift [expr { $step / 2 - $offset }]
  if { $shift != 0 } {
    set status [$inst getPlacementStatus]
    set location [$inst getLocation]
    $inst setPlacementStatus PLACED
    if { [$pin_layer getDirection] eq "HORIZONTAL" } {
      $inst setLocation [expr { [lindex $location 0] + $shift }] [lindex $location 1]
    } else {
      $inst setLocation [lindex $location 0] [expr { [lindex $location 1] + $shift }]
    }
    $inst setPlacementStatus $status
    incr moved
  }
  set low [expr { $low + $shift }]
  set high [expr { $high + $shift }]

  # Check that no track of the layer above crosses the pins any more
  if { [llength [tracks_crossing [list $origin $step] $low $high]] > 0 } {
    error "macro [$inst getName]: a [$above getName] track still crosses its pins"
  }

  # Find the inside of the column from the macro's extent
  set box [$inst getBBox]
  if { [$pin_layer getDirection] eq "HORIZONTAL" } {
    set edge_low [$box xMin]
    set edge_high [$box xMax]
  } else {
    set edge_low [$box yMin]
    set edge_high [$box yMax]
  }
  if { $low - $edge_low <= $edge_high - $high } {
    set band_low $high
    set band_high [expr { $high + 2 * $step }]
  } else {
    set band_low [expr { $low - 2 * $step }]
    set band_high $low
  }
  if { [llength [tracks_crossing [list $origin $step] $band_low $band_high]] == 0 } {
    error "macro [$inst getName]: no [$above getName] track inside its pin column"
  }
  if { [$pin_layer getDirection] eq "HORIZONTAL" } {
    odb::dbObstruction_create $block $above $band_low [$box yMin] $band_high [$box yMax]
  } else {
    odb::dbObstruction_create $block $above [$box xMin] $band_low [$box xMax] $band_high
  }
  incr blocked
}
puts "Macro pin columns aligned between tracks: $moved of $macros macros moved"
puts "Macro pin columns blocked on the inside: $blocked of $macros macros"
