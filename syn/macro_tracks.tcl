# Each macro moves by less than one track, so that no track of the layer
# above its pins runs through its pin column. Where one does, the router drops
# a via straight onto the pin, and the via's landing reaches the macro's own
# supply strips, which end 48 nm inside the edge beside every fourth pin of the
# register files.
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # PIN COLUMN
  set low ""
  set high ""
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] in {POWER GROUND} || [$iterm getNet] == "NULL" } {
      continue
    }
    set box [$iterm getBBox]
    if { $low == "" || [$box xMin] < $low } {
      set low [$box xMin]
    }
    if { $high == "" || [$box xMax] > $high } {
      set high [$box xMax]
    }
    if { $pin_layer == "" } {
      set mpin [lindex [[$iterm getMTerm] getMPins] 0]
      set pin_layer [[lindex [$mpin getGeometry] 0] getTechLayer]
    }
  }
  if { $low == "" || [$pin_layer getDirection] != "HORIZONTAL" } {
    continue
  }

  # A macro with pins on more than one edge is left as placed.
  set width [expr { $high - $low }]
  set access_layer [[$pin_layer getUpperLayer] getUpperLayer]
  set tracks [$block findTrackGrid $access_layer]
  set grid [$tracks getGridX]
  set pitch [expr { [lindex $grid 1] - [lindex $grid 0] }]
  if { $width >= $pitch } {
    puts "macro_tracks: [$inst getName] has pins over $width dbu, left as placed"
    continue
  }

  # Centre the column between two tracks.
  set offset [expr { ($low - [lindex $grid 0]) % $pitch }]
  set shift [expr { ($pitch - $width) / 2 - $offset }]
  if { $shift > $pitch / 2 } {
    set shift [expr { $shift - $pitch }]
  } elseif { $shift <= -$pitch / 2 } {
    set shift [expr { $shift + $pitch }]
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr { $x + $shift }] $y
  $inst setPlacementStatus $status
  puts "macro_tracks: [$inst getName] moved by $shift dbu"
}
