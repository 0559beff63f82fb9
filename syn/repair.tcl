source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set_dont_use $::env(DONT_USE_CELLS)

# the reset tree is only built at placement, so recovery and removal are not checked here
sta::set_recovery_removal_checks_enabled 0

set out [open $::env(SFH_REPORT) w]
set block [ord::get_db_block]

# hierarchy path of an instance, or "." for a cell of sfh_top
proc parent_of {name} {
  set name [string map {"\\" ""} $name]
  set slash [string last / $name]
  if {$slash < 0} {
    return .
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc pin_parent {pin} {
  set name [string map {"\\" ""} [get_full_name $pin]]
  set slash [string last / $name]
  if {$slash < 0} {
    return .
  }
  return [parent_of [string range $name 0 [expr {$slash - 1}]]]
}

# liberty area of each master
set master_area [dict create]
proc area_of {master} {
  global master_area
  set name [$master getName]
  if {![dict exists $master_area $name]} {
    set cells [get_lib_cells -quiet */$name]
    if {[llength $cells] == 0} {
      error "no liberty cell for master $name"
    }
    dict set master_area $name [get_property [lindex $cells 0] area]
  }
  return [dict get $master_area $name]
}

proc count_cells {block} {
  set cells 0
  set area 0.0
  foreach inst [$block getInsts] {
    incr cells
    set area [expr {$area + [area_of [$inst getMaster]]}]
  }
  return [list $cells $area]
}

proc signal_iterms {inst direction} {
  set found {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL" || [$iterm getNet] eq "NULL"} {
      continue
    }
    if {($direction eq "in" && [$iterm isInputSignal]) ||
        ($direction eq "out" && [$iterm isOutputSignal])} {
      lappend found $iterm
    }
  }
  return $found
}

# cells added by the resizer take the unit of the net they buffer, found through the driver
# or, behind an input port or a tie cell, through the loads
proc added_parent {inst direction} {
  global original added_parents
  set name [$inst getName]
  if {[dict exists $original $name]} {
    return [parent_of $name]
  }
  set key "$direction $name"
  if {[dict exists $added_parents $key]} {
    return [dict get $added_parents $key]
  }
  dict set added_parents $key .
  set parent .
  foreach iterm [signal_iterms $inst $direction] {
    foreach other [[$iterm getNet] getITerms] {
      set other_inst [$other getInst]
      if {$other_inst eq $inst} {
        continue
      }
      if {($direction eq "in" && [$other isOutputSignal]) ||
          ($direction eq "out" && [$other isInputSignal])} {
        set parent [added_parent $other_inst $direction]
        if {$parent ne "."} {
          break
        }
      }
    }
    if {$parent ne "."} {
      break
    }
  }
  dict set added_parents $key $parent
  return $parent
}

proc parent_cells {block} {
  global original
  set cells [dict create]
  set area [dict create]
  set macros [dict create]
  foreach inst [$block getInsts] {
    set name [$inst getName]
    if {[dict exists $original $name]} {
      set parent [parent_of $name]
    } else {
      set parent [added_parent $inst in]
      if {$parent eq "."} {
        set parent [added_parent $inst out]
      }
    }
    set master [$inst getMaster]
    dict incr cells $parent
    dict incr macros $parent [expr {[$master getType] eq "BLOCK"}]
    if {![dict exists $area $parent]} {
      dict set area $parent 0.0
    }
    dict set area $parent [expr {[dict get $area $parent] + [area_of $master]}]
  }
  return [list $cells $area $macros]
}

# logic depth counts the cell outputs after the launching pin
proc describe {path_end} {
  set depth 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {!$first && [get_property $pin direction] eq "output"} {
      incr depth
    }
    set first 0
  }
  set start [string map {"\\" ""} [get_full_name [get_property $path_end startpoint]]]
  set end [string map {"\\" ""} [get_full_name [get_property $path_end endpoint]]]
  set slack [format %.1f [get_property $path_end slack]]
  return [list $slack $depth $start $end]
}

# worst slack and failing endpoints below each hierarchy path, then the ten worst paths
proc report_timing_stage {out stage} {
  set endpoints [sta::endpoints]
  if {[llength $endpoints] == 0} {
    error "no timing endpoints"
  }
  set worst [dict create]
  set failing [dict create]
  foreach pin $endpoints {
    set slack [get_property $pin slack_max]
    if {![string is double -strict $slack] || $slack > 1e20} {
      continue
    }
    set parent [pin_parent $pin]
    if {![dict exists $worst $parent] || $slack < [dict get $worst $parent]} {
      dict set worst $parent $slack
    }
    dict incr failing $parent [expr {$slack < 0}]
  }
  dict for {parent slack} $worst {
    puts $out "slack $stage $parent [format %.1f $slack] [dict get $failing $parent]"
  }

  set path_ends [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -sort_by_slack]
  if {[llength $path_ends] < 10} {
    error "fewer than ten constrained setup paths after $stage"
  }
  set rank 0
  foreach path_end [lrange $path_ends 0 9] {
    incr rank
    puts $out "path $stage $rank [join [describe $path_end] { }]"
  }

  # fair-value update loop, from the previous value to the new one
  global loop_patterns
  if {$loop_patterns eq ""} {
    flush $out
    return
  }
  set loop_nets [get_nets -quiet $loop_patterns]
  if {[llength $loop_nets] == 0} {
    error "no net of $loop_patterns in the netlist"
  }
  set loop_ends [find_timing_paths -path_delay max -through $loop_nets -group_path_count 1]
  if {[llength $loop_ends] == 0} {
    error "no timed path through $loop_patterns"
  }
  puts $out "loop $stage [join [describe [lindex $loop_ends 0]] { }]"
  flush $out
}

# a unit without the fair-value loop sets SFH_LOOP_NETS empty
if {[info exists ::env(SFH_LOOP_NETS)]} {
  set loop_patterns $::env(SFH_LOOP_NETS)
} else {
  set loop_patterns {u_fv/fv_prev_s17* u_fv/u_loop/fv_prev_s17*}
}

# synthesized netlist
set original [dict create]
foreach inst [$block getInsts] {
  dict set original [$inst getName] 1
}
set added_parents [dict create]
lassign [count_cells $block] cells area
puts $out "synthesized $cells [format %.1f $area] [format %.1f [sta::worst_slack -max]]"

# buffering and sizing before placement
eliminate_dead_logic
set repair_args {}
append_env_var repair_args CAP_MARGIN -cap_margin 1
append_env_var repair_args SLEW_MARGIN -slew_margin 1
append_env_var repair_args MATCH_CELL_FOOTPRINT -match_cell_footprint 0
log_cmd repair_design -pre_placement -verbose {*}$repair_args
puts $out "repair_design [format %.1f [sta::worst_slack -max]] [format %.1f [sta::total_negative_slack -max]]"
report_timing_stage $out repair_design

# the same setup repair as the flow's floorplan step
repair_timing_helper -setup -skip_last_gasp -sequence "unbuffer,sizeup,swap,vt_swap"
puts $out "repair_timing [format %.1f [sta::worst_slack -max]] [format %.1f [sta::total_negative_slack -max]]"
report_timing_stage $out repair_timing

lassign [count_cells $block] cells area
puts $out "repaired $cells [format %.1f $area]"
lassign [parent_cells $block] cells area macros
dict for {parent count} $cells {
  puts $out "cells $parent $count [format %.1f [dict get $area $parent]] [dict get $macros $parent]"
}
close $out

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(SFH_PATHS)

# buffered netlist, stitched under sfh_top by syn/top.tcl
if {[info exists ::env(SFH_NETLIST)]} {
  write_verilog $::env(SFH_NETLIST)
}

