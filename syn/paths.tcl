# worst setup path into each unit of the core, by the unit instance that holds the endpoint, and
# from the data memory macros, at the slow corner; sourced after a design is loaded and timed

set corner [lindex $::env(CORNERS) 0]

proc report_worst {label path} {
  puts [format "path %-14s %8.1f %s -> %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# the netlist may be flat (u_lsu.x) or keep its hierarchy (u_lsu/x)
set worst [dict create]
set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 20000 \
  -endpoint_path_count 1 -sort_by_slack]
foreach path $paths {
  # a unit instance, or a port without its bit index
  set unit [lindex [split [get_full_name [get_property $path endpoint]] "/.\["] 0]
  if {![dict exists $worst $unit]} {
    dict set worst $unit $path
  }
}
foreach unit [lsort [dict keys $worst]] {
  report_worst $unit [dict get $worst $unit]
}

set macros {}
foreach cell [get_cells -hierarchical -quiet *u_macro] {
  if {[string match u_dmem* [get_full_name $cell]]} {
    lappend macros $cell
  }
}
if {[llength $macros] > 0} {
  set paths [find_timing_paths -from $macros -path_delay max -corner $corner -sort_by_slack]
  if {[llength $paths] > 0} {
    report_worst dmem_read [lindex $paths 0]
  }
}

# every input port bit whose worst setup path has less than 250 ps of slack, since such a bit
# leaves the hold repair little to spend
set close_ports 0
foreach port [all_inputs -no_clocks] {
  set paths [find_timing_paths -from $port -path_delay max -corner $corner]
  if {[llength $paths] > 0 && [get_property [lindex $paths 0] slack] < 250} {
    report_worst input [lindex $paths 0]
    incr close_ports
  }
}
puts "input ports under 250 ps $close_ports"

# the worst hold endpoints at each corner
foreach hold_corner $::env(CORNERS) {
  set paths [find_timing_paths -path_delay min -corner $hold_corner -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    report_worst "hold_$hold_corner" $path
  }
}
