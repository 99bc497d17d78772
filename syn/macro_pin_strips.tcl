# The register files leave the pin layer open between their pin edge and
# their own obstruction, and their supply strips run into that gap. The via
# layer above the pins is blocked over the gap, before pin access is
# computed, so that the router reaches every pin on the pin layer from
# outside the macro and never drops a via inside it.
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }

  # PIN EDGE OF THE MASTER
  set pin_layer ""
  set pins_low ""
  set pins_high ""
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] in {POWER GROUND} } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [$box getTechLayer]
        if { $pins_low == "" || [$box xMin] < $pins_low } {
          set pins_low [$box xMin]
        }
        if { $pins_high == "" || [$box xMax] > $pins_high } {
          set pins_high [$box xMax]
        }
      }
    }
  }
  if { $pin_layer == "" || [$pin_layer getDirection] != "HORIZONTAL" } {
    continue
  }
  set width [$master getWidth]
  if { $pins_low == 0 } {
    set edge left
  } elseif { $pins_high == $width } {
    set edge right
  } else {
    puts "macro_pin_strips: [$inst getName] has no pins on a side edge, left open"
    continue
  }

  # GAP TO THE OBSTRUCTION
  set gap $width
  foreach box [$master getObstructions] {
    if { [$box getTechLayer] != $pin_layer } {
      continue
    }
    if { $edge == "left" } {
      set gap [expr { min($gap, [$box xMin]) }]
    } else {
      set gap [expr { min($gap, $width - [$box xMax]) }]
    }
  }
  if { $gap <= 0 || $gap >= $width } {
    continue
  }

  # STRIP IN THE BLOCK
  if { [$inst getOrient] ni {R0 MX MY R180} } {
    puts "macro_pin_strips: [$inst getName] is turned, left open"
    continue
  }
  set bbox [$inst getBBox]
  if { ($edge == "left") == ([$inst getOrient] in {R0 MX}) } {
    set x_low [$bbox xMin]
    set x_high [expr { [$bbox xMin] + $gap }]
  } else {
    set x_low [expr { [$bbox xMax] - $gap }]
    set x_high [$bbox xMax]
  }
  set cut_layer [$pin_layer getUpperLayer]
  odb::dbObstruction_create $block $cut_layer $x_low [$bbox yMin] $x_high [$bbox yMax]
  puts "macro_pin_strips: [$inst getName] [$cut_layer getName] blocked\
    from $x_low to $x_high dbu"
}
