proc plain_name {object} {
  return [string map {"\\" ""} [get_full_name $object]]
}

# logic depth counts the cell outputs after the launching pin
proc describe {path_end} {
  set depth 0
  set first 1
  foreach point [get_property $path_end points] {
    if {!$first && [get_property [get_property $point pin] direction] eq "output"} {
      incr depth
    }
    set first 0
  }
  set slack [format %.1f [get_property $path_end slack]]
  set start [plain_name [get_property $path_end startpoint]]
  set end [plain_name [get_property $path_end endpoint]]
  return [list $slack $depth $start $end]
}

# liberty area of a master, looked up once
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

proc worst_paths {out label count args} {
  set path_ends [find_timing_paths {*}$args -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
  if {[llength $path_ends] < $count} {
    error "fewer than $count constrained paths for $label"
  }
  set rank 0
  foreach path_end [lrange $path_ends 0 [expr {$count - 1}]] {
    incr rank
    puts $out "path $label $rank [join [describe $path_end] { }]"
  }
  flush $out
}
