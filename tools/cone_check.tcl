lassign $argv report_file netlist top suite
set libraries [lrange $argv 4 end]
set shares 4

# RULES
# Each rule pairs a pattern of share registers with the patterns of the
# registers that their cones read, and lists the registers that it expects.
# The first bracketed index of a name is its bit, and the bit divided by the
# width of the pattern is its share.
#
# A rule of kind apart holds for a layer of the masked S-box. The cone of
# output share s must reach no source register of share s, and must reach
# every other share, because a cone that reaches none of them means that the
# pattern found the wrong registers. A rule of kind only holds for the
# recombination. Every start of its cone must be a source register, and all
# four shares must be reached.
#
# Layer 1 reads the registers in front of the round (in_state_q and in_key_q
# of the round unit, in_share_q of the S-box unit). Their share s is taken
# whole, which holds the byte of each S-box. Layer 2 reads layer_q inside
# lve_mask_sbox and ends in the stage B share registers state_b_q and key_b_q
# of lve_mask_round (out_share_q in the S-box unit). The recombination is the
# first output register of lve_mask_pipe, which must read round 9's state_b_q
# alone.
#
# The entry rule holds for the masked pipeline and core, whose key and block
# inputs are split into shares apart. No endpoint may have both a key input bit
# and a block input bit among the starts of its cone, and every key and every
# block bit must start some cone.
#
# name kind target_pattern target_width expected {source_pattern width ..}
# entry: key_pattern key_width block_pattern block_width
set sbox_layer {u_round\.g_sbox\[\d+\]\.u_sbox\.layer_q\[(\d+)\]}
set rules {}
set entry {}
switch -- $suite {
  sbox {
    lappend rules [list layer1 apart {^u_sbox\.layer_q\[(\d+)\]} 8 32 \
      [list {^in_share_q\[(\d+)\]} 8]]
    lappend rules [list layer2 apart {^out_share_q\[(\d+)\]} 8 32 \
      [list {^u_sbox\.layer_q\[(\d+)\]} 8]]
  }
  round {
    lappend rules [list layer1 apart "^$sbox_layer" 8 640 \
      [list {^in_state_q\[(\d+)\]} 128 {^in_key_q\[(\d+)\]} 128]]
    lappend rules [list layer2_state apart {^u_round\.state_b_q\[(\d+)\]} 128 512 \
      [list "^$sbox_layer" 8]]
    lappend rules [list layer2_key apart {^u_round\.key_b_q\[(\d+)\]} 128 512 \
      [list "^$sbox_layer" 8]]
  }
  pipe {
    set prefix {u_mask_pipe\.g_round\[9\]\.u_round}
    lappend rules [list recombine only {^u_mask_pipe\.output_block\[1\]\[(\d+)\]} 128 128 \
      [list "^$prefix\\.state_b_q\\\[(\\d+)\\\]" 128]]
    set entry [list {^in_key_i\[(\d+)\]$} 128 {^in_block_i\[(\d+)\]$} 128]
  }
  core {
    set entry [list {^key_i\[(\d+)\]$} 128 {^block_i\[(\d+)\]$} 128]
  }
  default {
    error "unknown suite $suite"
  }
}

# DESIGN
foreach library $libraries {
  read_liberty $library
}
read_rtl -top $top $netlist
link_design -as_written

# Register cells are named by their source bit with a cell kind after a $.
proc register_name {name} {
  return [lindex [split $name {$}] 0]
}

proc bit_of {pattern name} {
  if {[regexp -- $pattern $name -> bit]} {
    return $bit
  }
  return -1
}

# CHECKS
set report [open $report_file w]
puts $report "suite $suite top $top netlist $netlist"
set failed 0

foreach rule $rules {
  lassign $rule name kind target_pattern target_width expected sources
  set targets {}
  foreach cell [all_registers -cells] {
    set register [register_name [get_full_name $cell]]
    set bit [bit_of $target_pattern $register]
    if {$bit >= 0} {
      lappend targets [list $cell $register [expr {$bit / $target_width}]]
    }
  }
  set violations 0

  foreach target $targets {
    lassign $target cell register share
    set data_pin [get_pins -quiet "[get_full_name $cell]/D"]
    if {[llength $data_pin] != 1} {
      puts $report "nodata $name $register"
      incr violations
      continue
    }
    set starts [get_fanin -to $data_pin -startpoints_only]
    set seen {}
    set bad {}
    foreach start $starts {
      set start_name [get_full_name $start]
      set slash [string last / $start_name]
      if {$slash < 0} {
        set source "port:$start_name"
      } else {
        set source [register_name [string range $start_name 0 [expr {$slash - 1}]]]
      }
      set source_share -1
      foreach {source_pattern source_width} $sources {
        set bit [bit_of $source_pattern $source]
        if {$bit >= 0} {
          set source_share [expr {$bit / $source_width}]
          break
        }
      }
      if {$source_share >= 0} {
        if {[lsearch -exact $seen $source_share] < 0} {
          lappend seen $source_share
        }
        if {$kind eq "apart" && $source_share == $share} {
          lappend bad $source
        }
      } elseif {$kind eq "only"} {
        lappend bad $source
      }
    }

    # Shares that the cone must reach
    set missing {}
    for {set other 0} {$other < $shares} {incr other} {
      if {$kind eq "apart" && $other == $share} {
        continue
      }
      if {[lsearch -exact $seen $other] < 0} {
        lappend missing $other
      }
    }
    set seen_list [expr {[llength $seen] ? [join [lsort -integer $seen] ,] : "none"}]
    set missing_list [expr {[llength $missing] ? [join $missing ,] : "none"}]
    puts $report "check $name $register share $share starts [llength $starts]\
      seen $seen_list missing $missing_list forbidden [llength $bad]"
    foreach source $bad {
      puts $report "forbidden $name $register $source"
    }
    if {[llength $bad] || [llength $missing] || ![llength $starts]} {
      incr violations
    }
  }

  puts $report "rule $name kind $kind registers [llength $targets] expected $expected\
    violations $violations"
  if {$violations || [llength $targets] != $expected} {
    set failed 1
  }
}

# FIRST ADDROUNDKEY
# Every net of the netlist reaches a register or an output port, so the starts
# of all data, asynchronous and output endpoints together cover every net.
if {[llength $entry]} {
  lassign $entry key_pattern key_width block_pattern block_width
  set endpoints [concat [all_registers -data_pins] [all_registers -async_pins] [all_outputs]]
  set key_ends 0
  set block_ends 0
  set mixed 0
  array set key_bits {}
  array set block_bits {}

  foreach endpoint $endpoints {
    set key_count 0
    set block_count 0
    foreach start [get_fanin -to $endpoint -startpoints_only] {
      set start_name [get_full_name $start]
      if {[string first / $start_name] >= 0} {
        continue
      }
      if {[regexp -- $key_pattern $start_name -> bit]} {
        set key_bits($bit) 1
        incr key_count
      } elseif {[regexp -- $block_pattern $start_name -> bit]} {
        set block_bits($bit) 1
        incr block_count
      }
    }
    if {$key_count} {
      incr key_ends
    }
    if {$block_count} {
      incr block_ends
    }
    if {$key_count && $block_count} {
      incr mixed
      set endpoint_name [get_full_name $endpoint]
      if {[string first / $endpoint_name] < 0} {
        set endpoint_name "port:$endpoint_name"
      } else {
        regsub {\$[^/]*/} $endpoint_name / endpoint_name
      }
      puts $report "mixed entry $endpoint_name key $key_count block $block_count"
    }
  }

  puts $report "inputs entry endpoints [llength $endpoints] key_ends $key_ends block_ends $block_ends\
    key_bits [array size key_bits] of $key_width block_bits [array size block_bits] of $block_width\
    violations $mixed"
  if {$mixed || !$key_ends || !$block_ends || [array size key_bits] != $key_width
      || [array size block_bits] != $block_width} {
    set failed 1
  }
}

puts $report [expr {$failed ? "end fail" : "end pass"}]
close $report
exit $failed
