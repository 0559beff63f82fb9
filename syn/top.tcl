source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
source [file join [file dirname [info script]] data_pins.tcl]
source [file join [file dirname [info script]] sta.tcl]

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

set out [open $::env(SFH_REPORT) w]
set block [ord::get_db_block]

# top-level instance of a flat name, "." for a cell of sfh_top
proc unit_of {name} {
  set name [string map {"\\" ""} $name]
  set slash [string first / $name]
  return [expr {$slash < 0 ? "." : [string range $name 0 [expr {$slash - 1}]]}]
}

# cells, macros and area of each top-level instance, then its worst setup slack and failing endpoints
proc report_stage {out stage block} {
  set cells [dict create]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    dict update cells [unit_of [$inst getName]] entry {
      if {![info exists entry]} {
        set entry {0 0 0.0}
      }
      lassign $entry count macros area
      set entry [list [incr count] [expr {$macros + ([$master getType] eq "BLOCK")}] \
        [expr {$area + [area_of $master]}]]
    }
  }
  dict for {unit entry} $cells {
    puts $out "cells $stage $unit [lindex $entry 0] [lindex $entry 1] [format %.1f [lindex $entry 2]]"
  }

  set worst [dict create]
  set failing [dict create]
  set ends [dict create]
  foreach pin [sta::endpoints] {
    set slack [get_property $pin slack_max]
    if {![string is double -strict $slack] || $slack > 1e20} {
      continue
    }
    set name [plain_name $pin]
    set slash [string last / $name]
    set unit [expr {$slash < 0 ? "port" : [unit_of [string range $name 0 [expr {$slash - 1}]]]}]
    dict lappend ends $unit $pin
    if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
      dict set worst $unit $slack
    }
    dict incr failing $unit [expr {$slack < 0}]
  }
  dict for {unit slack} $worst {
    puts $out "slack $stage $unit [format %.1f $slack] [dict get $failing $unit]"
  }
  puts $out "design $stage [format %.1f [sta::worst_slack -max]] [format %.1f [sta::total_negative_slack -max]]\
    [sta::max_slew_violation_count] [sta::max_capacitance_violation_count]"
  flush $out
  return $ends
}

# worst and total negative slack of each check at its corner, with the ideal clock
proc report_checks_of {out stage checks} {
  foreach {check group corner delay} $checks {
    set path_ends [find_timing_paths -path_group $group -corner $corner -path_delay $delay \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    set total 0.0
    foreach path_end $path_ends {
      set total [expr {$total + [get_property $path_end slack]}]
    }
    set worst [lindex [find_timing_paths -path_group $group -corner $corner -path_delay $delay \
      -group_path_count 1 -endpoint_path_count 1] 0]
    if {$worst eq ""} {
      error "no $check path in the block"
    }
    set arrival [expr {[$worst data_arrival_time] * 1e12}]
    puts $out "check $stage $check $corner [format %.1f [get_property $worst slack]] [format %.1f $total]\
      [llength $path_ends] [format %.1f $arrival]"
    worst_paths $out "$stage-$check" 10 -path_group $group -corner $corner -path_delay $delay
  }
}

report_stage $out stitched $block

# data pins only, as the reset nets are not buffered yet
report_checks_of $out stitched {setup clk WC max hold clk BC min}

# nets of sfh_top between two instances, or between an instance and a port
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
sta::set_recovery_removal_checks_enabled 1
repair_timing_helper -setup -skip_last_gasp -sequence "unbuffer,sizeup,swap,vt_swap"
puts $out "runtime repair [expr {[clock seconds] - $repair_start}]"
set ends [report_stage $out repaired $block]
worst_paths $out repaired 10 -path_delay max

# setup and recovery at the slow corner, hold and removal at the fast one
report_checks_of $out repaired {setup clk WC max hold clk BC min recovery asynchronous WC max \
  removal asynchronous BC min}

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(SFH_PATHS)

# worst path through a net between two instances that ends in the receiving one
dict for {pair names} $crossing {
  lassign $pair from to
  set through {}
  foreach name $names {
    lappend through {*}[get_nets -quiet $name]
  }
  if {[llength $through] == 0} {
    error "no net from $from to $to is left after repair"
  }
  if {![dict exists $ends $to]} {
    continue
  }
  foreach {label corner delay} {crossing WC max crossing_hold BC min} {
    set path_ends [find_timing_paths -corner $corner -path_delay $delay -through $through \
      -to [dict get $ends $to] -group_path_count 1 -endpoint_path_count 1]
    set found [expr {[llength $path_ends] ? [join [describe [lindex $path_ends 0]] { }] : "none"}]
    puts $out "$label $from $to [llength $names] $found"
  }
  flush $out
}
close $out
