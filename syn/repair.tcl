source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set_dont_use $::env(DONT_USE_CELLS)
source [file join [file dirname [info script]] data_pins.tcl]
source [file join [file dirname [info script]] sta.tcl]

set out [open $::env(SFH_REPORT) w]
set block [ord::get_db_block]

proc count_cells {block} {
  set cells 0
  set macros 0
  set area 0.0
  foreach inst [$block getInsts] {
    incr cells
    incr macros [expr {[[$inst getMaster] getType] eq "BLOCK"}]
    set area [expr {$area + [area_of [$inst getMaster]]}]
  }
  return "$cells $macros [format %.1f $area]"
}

proc report_stage {out stage} {
  set wns [format %.1f [sta::worst_slack -max]]
  set tns [format %.1f [sta::total_negative_slack -max]]
  set failing [llength [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1]]
  puts $out "slack $stage $wns $tns $failing"
  worst_paths $out $stage 10 -path_delay max

  # fair-value update loop, from the previous value to the new one
  if {$::env(SFH_LOOP_NETS) ne ""} {
    set nets [get_nets -quiet $::env(SFH_LOOP_NETS)]
    if {[llength $nets] == 0} {
      error "no net of $::env(SFH_LOOP_NETS) in the netlist"
    }
    set path_ends [find_timing_paths -path_delay max -through $nets -group_path_count 1]
    if {[llength $path_ends] == 0} {
      error "no timed path through $::env(SFH_LOOP_NETS)"
    }
    puts $out "loop $stage [join [describe [lindex $path_ends 0]] { }]"
  }
  flush $out
}

puts $out "cells synthesized [count_cells $block]"
report_stage $out synthesized

# buffering and sizing before placement
eliminate_dead_logic
set repair_args {}
append_env_var repair_args CAP_MARGIN -cap_margin 1
append_env_var repair_args SLEW_MARGIN -slew_margin 1
append_env_var repair_args MATCH_CELL_FOOTPRINT -match_cell_footprint 0
log_cmd repair_design -pre_placement -verbose {*}$repair_args
sta::set_recovery_removal_checks_enabled 1
report_stage $out repair_design

# the setup repair of the flow's floorplan step
repair_timing_helper -setup -skip_last_gasp -sequence "unbuffer,sizeup,swap,vt_swap"
report_stage $out repair_timing
puts $out "cells repaired [count_cells $block]"
close $out

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(SFH_PATHS)
write_verilog $::env(SFH_NETLIST)
