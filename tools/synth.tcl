# settings come from the SYNTH_* variables of tools/synth.mk

proc read_file_list {path} {
  set dir [file dirname $path]
  set files {}
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      lappend ::include_dirs [file join $dir [string range $line 8 end]]
    } elseif {[string match "-F *" $line] || [string match "-f *" $line]} {
      lappend files {*}[read_file_list [file join $dir [string trim [string range $line 3 end]]]]
    } elseif {[string match "-G*" $line]} {
      lappend ::top_parameters [string range $line 2 end]
    } else {
      lappend files [file join $dir $line]
    }
  }
  return $files
}

set out $env(SYNTH_OUT)
set top $env(SYNTH_TOP)

# libraries and cells
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
set_tie_cells -high $env(SYNTH_TIE_HIGH) -low $env(SYNTH_TIE_LOW)
set_thread_count $env(SYNTH_THREADS)
if {[info exists env(SYNTH_MEM_BITS)] && $env(SYNTH_MEM_BITS) ne ""} {
  set_memory_limit $env(SYNTH_MEM_BITS)
}

# sources
set ::top_parameters {}
set ::include_dirs {}
set sources [read_file_list $env(SYNTH_FLIST)]
set options [list -top $top]
foreach dir [lsort -unique $::include_dirs] {
  lappend options -include $dir
}
foreach define $env(SYNTH_DEFINES) {
  lappend options -define $define
}
foreach parameter $::top_parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options $sources
read_sdc $env(SYNTH_SDC)

synthesize -stages $out/stages

# whole design
report_results > $out/results.rpt
report_estimate > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_checks -path_count 50 -format end > $out/endpoints.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt

# worst path into each unit
set units {
  fetch          {u_fetch.* u_imem.*}
  decode_issue   {u_decode.* u_dispatch.* u_sequencer.*}
  e1_bypass      {u_cblock_x.e2_* u_cblock_y.e2_* u_cblock_x.u_mac.*e2_* u_cblock_y.u_mac.*e2_* u_agu_j.e2_* u_agu_k.e2_*
                  g_pair1.*.u_cblock.e2_* g_pair1.*.u_cblock.u_mac.*e2_*}
  e1_address     {u_agu_j.* u_agu_k.*}
  e1_arbitration {u_dmem.*}
  cblock         {u_cblock_x.u_regfile.* u_cblock_y.u_regfile.* u_cblock_x.u_alu.* u_cblock_y.u_alu.* u_cblock_x.u_shifter.* u_cblock_y.u_shifter.* u_cblock_x.e3_* u_cblock_y.e3_* u_cblock_x.e4_* u_cblock_y.e4_*}
  mac_fma        {u_cblock_x.u_mac.* u_cblock_y.u_mac.*}
  cblock_zw      {g_pair1.*.u_cblock.u_regfile.* g_pair1.*.u_cblock.u_alu.* g_pair1.*.u_cblock.u_shifter.* g_pair1.*.u_cblock.e3_* g_pair1.*.u_cblock.e4_*}
  mac_fma_zw     {g_pair1.*.u_cblock.u_mac.*}
  lsu            {u_lsu.*}
  commit         {u_commit.*}
  system         {u_dma.* u_axi.* u_intc.* u_perf.* u_debug.*}
}
set summary [open $out/units.rpt w]
foreach {unit patterns} $units {
  set cells {}
  foreach pattern $patterns {
    lappend cells {*}[get_cells -quiet $pattern]
  }
  if {[llength $cells] == 0} {
    puts $summary [format "%-12s no cells" $unit]
    continue
  }
  report_checks -to $cells -path_count 1 > $out/unit_$unit.rpt
  report_checks -to $cells -path_count 10 -format end >> $out/unit_$unit.rpt
  puts $summary [format "%-12s %8d cells  see unit_%s.rpt" $unit [llength $cells] $unit]
}
close $summary

# chosen paths, then the worst between registers
proc pick {patterns} {
  set objects {}
  foreach pattern $patterns {
    lappend objects {*}[get_cells -quiet $pattern] {*}[get_ports -quiet $pattern]
  }
  return $objects
}
set ends {}
if {[info exists env(SYNTH_FROM)] && [llength $env(SYNTH_FROM)] > 0} {
  lappend ends -from [pick $env(SYNTH_FROM)]
}
if {[info exists env(SYNTH_TO)] && [llength $env(SYNTH_TO)] > 0} {
  lappend ends -to [pick $env(SYNTH_TO)]
}
if {[llength $ends] > 0} {
  report_checks {*}$ends -path_count 10 -format end > $out/paths.rpt
  report_checks {*}$ends -path_count 1 >> $out/paths.rpt
  report_checks -from [all_registers] -to [all_registers] -path_count 20 -format end >> $out/paths.rpt
} else {
  report_checks -from [all_registers] -to [all_registers] -path_count 20 -format end > $out/paths.rpt
}

# data memory read paths: from the macros to anywhere, and the E3 load path into the load registers
set macros [get_cells -quiet u_dmem.*u_macro]
if {[llength $macros] > 0} {
  report_checks -from $macros -path_count 1 > $out/dmem_read.rpt
  report_checks -from $macros -path_count 10 -format end >> $out/dmem_read.rpt
  set loads [get_cells -quiet u_lsu.e4_data_q*]
  if {[llength $loads] > 0} {
    report_checks -from $macros -to $loads -path_count 1 > $out/e3_load.rpt
    report_checks -from $macros -to $loads -path_count 10 -format end >> $out/e3_load.rpt
  }
}

write_netlist $out/$top.v
