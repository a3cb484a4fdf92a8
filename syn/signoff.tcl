source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# worst slack at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts [format "slack %s %s %.1f" $corner $delay [worst_slack -$delay -corner $corner]]
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets $unrouted"
puts "instances [llength [[ord::get_db_block] getInsts]]"

# design rules over the whole final layout, every violation kept and listed
set drc_report $::env(REPORTS_DIR)/6_drc.rpt
file delete -force $drc_report
drt::check_drc -output_file $drc_report
set markers [[ord::get_db_block] findMarkerCategory DRC]
if {$markers eq "NULL"} {
  puts "drc violations missing"
} else {
  puts "drc violations [$markers getMarkerCount]"
}

# worst path into each unit and from the data memory
if {[catch {source [file join [file dirname [info script]] paths.tcl]} message]} {
  puts "path report failed: $message"
}
