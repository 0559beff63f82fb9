source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach netlist $::env(SFH_NETLISTS) {
  read_verilog $netlist
}
log_cmd link_design sfh_top
log_cmd read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use $::env(DONT_USE_CELLS)

# the reset tree is only built at placement, so recovery and removal are not checked here
sta::set_recovery_removal_checks_enabled 0

set out [open $::env(SFH_REPORT) w]
set block [ord::get_db_block]

# top-level instance of a flat name, or "." for a cell of sfh_top
proc unit_of {name} {
  set name [string map {"\\" ""} $name]
  set slash [string first / $name]
  if {$slash < 0} {
    return .
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc pin_unit {pin} {
  set name [string map {"\\" ""} [get_full_name $pin]]
  if {[string first / $name] < 0} {
    return port
  }
  return [unit_of [string range $name 0 [string last / $name]-1]]
}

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
  return [list [format %.1f [get_property $path_end slack]] $depth $start $end]
}

# cells, liberty area and macros of each top-level instance
set master_area [dict create]
proc report_cells {out stage block} {
  global master_area
  set cells [dict create]
  set area [dict create]
  set macros [dict create]
  foreach inst [$block getInsts] {
    set unit [unit_of [$inst getName]]
    set master [$inst getMaster]
    set name [$master getName]
    if {![dict exists $master_area $name]} {
      set lib_cells [get_lib_cells -quiet */$name]
      if {[llength $lib_cells] == 0} {
        error "no liberty cell for master $name"
      }
      dict set master_area $name [get_property [lindex $lib_cells 0] area]
    }
    dict incr cells $unit
    dict incr macros $unit [expr {[$master getType] eq "BLOCK"}]
    if {![dict exists $area $unit]} {
      dict set area $unit 0.0
    }
    dict set area $unit [expr {[dict get $area $unit] + [dict get $master_area $name]}]
  }
  dict for {unit count} $cells {
    puts $out "cells $stage $unit $count [format %.1f [dict get $area $unit]] [dict get $macros $unit]"
  }
}

# worst slack and failing endpoints of each top-level instance, returns the endpoints of each
proc report_slack {out stage} {
  set endpoints [sta::endpoints]
  if {[llength $endpoints] == 0} {
    error "no timing endpoints"
  }
  set worst [dict create]
  set failing [dict create]
  set unit_ends [dict create]
  foreach pin $endpoints {
    set slack [get_property $pin slack_max]
    if {![string is double -strict $slack] || $slack > 1e20} {
      continue
    }
    set unit [pin_unit $pin]
    dict lappend unit_ends $unit $pin
    if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
      dict set worst $unit $slack
    }
    dict incr failing $unit [expr {$slack < 0}]
  }
  dict for {unit slack} $worst {
    puts $out "slack $stage $unit [format %.1f $slack] [dict get $failing $unit]"
  }
  puts $out "design $stage [format %.1f [sta::worst_slack -max]] [format %.1f [sta::total_negative_slack -max]]"
  puts $out "violations $stage [sta::max_slew_violation_count] [sta::max_capacitance_violation_count]"
  flush $out
  return $unit_ends
}

# stitched netlist as the unit runs left it
report_cells $out stitched $block
report_slack $out stitched

# nets of sfh_top, grouped by the instance that drives them and each instance they reach
set crossing [dict create]
foreach net [$block getNets] {
  set name [$net getName]
  if {[string first / $name] >= 0 || [$net getSigType] ne "SIGNAL" || $name in {clk rst_n}} {
    continue
  }
  set driver {}
  set loads {}
  foreach iterm [$net getITerms] {
    set unit [unit_of [[$iterm getInst] getName]]
    if {[$iterm isOutputSignal]} {
      set driver $unit
    } elseif {[$iterm isInputSignal]} {
      lappend loads $unit
    }
  }
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      set driver port
    } else {
      lappend loads port
    }
  }
  foreach load [lsort -unique $loads] {
    if {$driver ne "" && $load ne $driver} {
      dict lappend crossing "$driver $load" $name
    }
  }
}

# buffering and sizing of the whole block, with the options of the unit runs
set repair_start [clock seconds]
set repair_args {}
append_env_var repair_args CAP_MARGIN -cap_margin 1
append_env_var repair_args SLEW_MARGIN -slew_margin 1
append_env_var repair_args MATCH_CELL_FOOTPRINT -match_cell_footprint 0
log_cmd repair_design -pre_placement -verbose {*}$repair_args
puts $out "repair_design [format %.1f [sta::worst_slack -max]] [format %.1f [sta::total_negative_slack -max]]"
flush $out
repair_timing_helper -setup -skip_last_gasp -sequence "unbuffer,sizeup,swap,vt_swap"
puts $out "repair_timing [format %.1f [sta::worst_slack -max]] [format %.1f [sta::total_negative_slack -max]]"
puts $out "runtime repair [expr {[clock seconds] - $repair_start}]"

report_cells $out repaired $block
set unit_ends [report_slack $out repaired]

# ten worst paths
set path_ends [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
if {[llength $path_ends] < 10} {
  error "fewer than ten constrained setup paths"
}
set rank 0
foreach path_end [lrange $path_ends 0 9] {
  incr rank
  puts $out "path $rank [join [describe $path_end] { }]"
}
flush $out
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(SFH_PATHS)

# worst path that leaves one instance and ends in another
dict for {pair names} $crossing {
  lassign $pair from to
  if {![dict exists $unit_ends $to]} {
    continue
  }
  set through {}
  foreach name $names {
    lappend through {*}[get_nets -quiet $name]
  }
  if {[llength $through] == 0} {
    error "no net from $from to $to is left after repair"
  }
  set path_ends [find_timing_paths -path_delay max -through $through -to [dict get $unit_ends $to] \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    puts $out "crossing $from $to [llength $names] none"
    continue
  }
  puts $out "crossing $from $to [llength $names] [join [describe [lindex $path_ends 0]] { }]"
  flush $out
}

close $out
