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
