foreach lib $::env(SFH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SFH_NETLIST)
link_design sfh_top
read_sdc $::env(SFH_SDC)

# reset nets have no buffer tree before placement, so recovery and removal are not checked here
sta::set_recovery_removal_checks_enabled 0

set out [open $::env(SFH_REPORT) w]

# flattened cells keep their unit as a dotted name prefix
proc unit_of {name} {
  set parts [split [string map {"\\" ""} $name] /]
  if {[llength $parts] < 2 && [string first . [lindex $parts 0]] < 0} {
    return top
  }
  return [lindex [split [lindex $parts 0] .] 0]
}

# logic depth counts the cell outputs after the launching pin
proc describe {path_end} {
  set points [get_property $path_end points]
  set depth 0
  set units {}
  set first 1
  foreach point $points {
    set pin [get_property $point pin]
    set unit [unit_of [get_full_name $pin]]
    if {[lsearch -exact $units $unit] < 0} {
      lappend units $unit
    }
    if {!$first && [get_property $pin direction] eq "output"} {
      incr depth
    }
    set first 0
  }
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [format %.1f [get_property $path_end slack]]
  return [list $slack $depth [join $units >] $start $end]
}

# worst setup paths, one per endpoint
set path_ends [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack]
if {[llength $path_ends] == 0} {
  error "no constrained setup path found"
}
puts $out "worst_setup_slack [format %.1f [get_property [lindex $path_ends 0] slack]]"
set rank 0
foreach path_end $path_ends {
  incr rank
  puts $out "path $rank [join [describe $path_end] { }]"
}

# setup endpoints with negative slack
set failing [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0]
puts $out "failing_endpoints [llength $failing]"
set per_unit [dict create]
foreach path_end $failing {
  dict incr per_unit [unit_of [get_full_name [get_property $path_end endpoint]]]
}
dict for {unit count} $per_unit {
  puts $out "failing_unit $unit $count"
}

# worst failing path that ends in each unit
set seen {}
foreach path_end $failing {
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
  if {[lsearch -exact $seen $unit] < 0} {
    lappend seen $unit
    puts $out "unit_worst $unit [join [describe $path_end] { }]"
  }
}

# fair-value update loop, from the previous value to the new one
set loop_pins [get_pins -quiet u_fv/u_loop/fv_prev_s17*]
if {[llength $loop_pins] == 0} {
  error "u_fv/u_loop/fv_prev_s17 not found in the netlist"
}
set loop_ends [find_timing_paths -path_delay max -through $loop_pins -group_path_count 1]
if {[llength $loop_ends] == 0} {
  error "no timed path through u_fv/u_loop/fv_prev_s17"
}
puts $out "loop [join [describe [lindex $loop_ends 0]] { }]"

# hold, for information only before clock tree synthesis
set hold_ends [find_timing_paths -path_delay min -group_path_count 1]
if {[llength $hold_ends] > 0} {
  puts $out "worst_hold_slack [format %.1f [get_property [lindex $hold_ends 0] slack]]"
}

close $out

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
report_checks -path_delay max -through $loop_pins -digits 1
