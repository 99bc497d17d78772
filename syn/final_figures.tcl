# Writes the figures that the layout check reads: slack per corner, routing
# and counts. The flow's own reports give slack over all corners together.
set figures [open $::env(REPORTS_DIR)/6_figures.rpt w]
set block [ord::get_db_block]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $figures [format "slack %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $figures "nets unrouted $unrouted"

# CELLS AND AREA
set physical [find_physical_only_masters]
# The hold repair names its buffers hold1, hold2 and so on.
set cells 0
set hold_buffers 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [lsearch -exact $physical [$master getName]] < 0 } {
    incr cells
    if { [regexp {^hold[0-9]+$} [$inst getName]] } {
      incr hold_buffers
    }
  }
}
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $micron / $micron }]
puts $figures "cells $cells"
puts $figures "hold buffers $hold_buffers"
puts $figures "macros $macros"
puts $figures [format "core area %.1f" $core_area]

close $figures
