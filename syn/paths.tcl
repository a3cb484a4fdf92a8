# worst setup path into each unit of the core, and from the data memory macros, at the slow
# corner; sourced after a design is loaded and timed

set unit_patterns {
  fetch          {u_fetch.* u_imem.*}
  decode_issue   {u_decode.* u_dispatch.* u_sequencer.*}
  e1_bypass      {u_cblock_x.e2_* u_cblock_y.e2_* u_cblock_x.u_mac.*e2_* u_cblock_y.u_mac.*e2_* u_agu_j.e2_* u_agu_k.e2_*}
  e1_address     {u_agu_j.* u_agu_k.*}
  e1_arbitration {u_dmem.*}
  cblock         {u_cblock_x.u_regfile.* u_cblock_y.u_regfile.* u_cblock_x.u_alu.* u_cblock_y.u_alu.* u_cblock_x.u_shifter.* u_cblock_y.u_shifter.* u_cblock_x.e3_* u_cblock_y.e3_* u_cblock_x.e4_* u_cblock_y.e4_*}
  mac_fma        {u_cblock_x.u_mac.* u_cblock_y.u_mac.*}
  lsu            {u_lsu.*}
  commit         {u_commit.*}
  system         {u_dma.* u_axi.* u_intc.* u_perf.* u_debug.*}
}

set corner [lindex $::env(CORNERS) 0]

proc report_worst {label paths} {
  if {[llength $paths] == 0} {
    puts [format "path %-14s none" $label]
    return
  }
  set path [lindex $paths 0]
  puts [format "path %-14s %8.1f %s -> %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

foreach {unit patterns} $unit_patterns {
  set cells {}
  foreach pattern $patterns {
    lappend cells {*}[get_cells -quiet $pattern]
  }
  if {[llength $cells] == 0} {
    puts [format "path %-14s no cells" $unit]
    continue
  }
  report_worst $unit [find_timing_paths -to $cells -path_delay max -corner $corner -sort_by_slack]
}

set macros [get_cells -quiet u_dmem.*u_macro]
if {[llength $macros] > 0} {
  report_worst dmem_read [find_timing_paths -from $macros -path_delay max -corner $corner -sort_by_slack]
  report_checks -from $macros -path_delay max -corner $corner -format full_clock_expanded
}
