# Counts the hold misses at BC by the kind of start and end, after the clock
# tree is built and before the repair pads them. The flow calls its repair
# helper right after the tree, so the helper is wrapped for that one call.
proc lve_point_kind { pin } {
  if { [get_property $pin is_port] } {
    return [expr { [get_property $pin direction] == "input" ? "input" : "output" }]
  }
  set cell [get_property [get_property $pin instance] liberty_cell]
  if { [get_property $cell is_macro] || [get_property $cell is_memory] } {
    return macro
  }
  if { [get_property $cell is_clock_gate] } {
    return clock_gate
  }
  return register
}

proc lve_report_hold_kinds { file scene } {
  set ends [find_timing_paths -path_delay min -scenes $scene -slack_max 0 \
    -group_path_count 10000000 -endpoint_path_count 1]
  set kinds [dict create]
  set worst 0.0
  foreach end $ends {
    set slack [get_property $end slack]
    set kind "[lve_point_kind [get_property $end startpoint]] to\
      [lve_point_kind [get_property $end endpoint]]"
    if { [dict exists $kinds $kind] } {
      lassign [dict get $kinds $kind] count kind_worst
      dict set kinds $kind [list [expr { $count + 1 }] [expr { min($kind_worst, $slack) }]]
    } else {
      dict set kinds $kind [list 1 $slack]
    }
    set worst [expr { min($worst, $slack) }]
  }

  set report [open $file w]
  puts $report [format "hold before repair at %s count %d worst %.2f" $scene [llength $ends] $worst]
  dict for {kind figures} $kinds {
    lassign $figures count kind_worst
    puts $report [format "hold %s count %d worst %.2f" $kind $count $kind_worst]
  }
  close $report
}

rename repair_timing_helper lve_repair_timing_helper
proc repair_timing_helper { args } {
  lve_report_hold_kinds $::env(REPORTS_DIR)/4_hold_kinds.rpt BC
  rename repair_timing_helper {}
  rename lve_repair_timing_helper repair_timing_helper
  repair_timing_helper {*}$args
}
