# runs after the flow's final report, or on its own after placement with placement parasitics
if {[[ord::get_db] getChip] eq "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
  set stage place
} else {
  set stage route
}
source [file join [file dirname [info script]] sta.tcl]

set out [open $::env(REPORTS_DIR)/sfh_$stage.txt w]
set block [ord::get_db_block]
puts $out "stage $stage"

# setup at the slow corner, hold at the fast one, and the other two for reference
foreach {corner delay} {WC max BC min WC min BC max} {
  set wns [sta::worst_slack -corner $corner -$delay]
  set tns [sta::total_negative_slack -corner $corner -$delay]
  set failing [llength [find_timing_paths -corner $corner -path_delay $delay -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]]
  puts $out "slack $corner $delay [format %.1f $wns] [format %.1f $tns] $failing"
}
worst_paths $out "WC max" 10 -corner WC -path_delay max
worst_paths $out "BC min" 10 -corner BC -path_delay min

# cells, macros and area, without fill and tap cells
set cells 0
set macros 0
set area 0.0
set physical [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {![dict exists $physical $name]} {
    dict set physical $name [expr {[llength [get_lib_cells -quiet */$name]] == 0}]
  }
  if {[dict get $physical $name]} {
    continue
  }
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [area_of $master]}]
}
puts $out "design $cells $macros [format %.1f $area] [format %.1f [expr {100.0 * [rsz::utilization]}]]"

# a signal net with two or more pins and no wire
if {$stage eq "route"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND} || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $out "unrouted $unrouted"
}
close $out
