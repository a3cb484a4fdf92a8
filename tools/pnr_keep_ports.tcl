# laypnr, PRE_FLOORPLAN_TCL: with the hierarchy kept, no step gives a module new ports or moves
# logic across one, so each module of the routed netlist has the ports of its RTL
set_opt_config -keep_module_ports 1

# The floorplan's eliminate_dead_logic does not heed -keep_module_ports: it removes the logic
# behind a port bit of a kept module that nothing reads on the other side, and repairs may drive
# such a bit from other logic. Every net with a driver and no load is marked don't-touch, which
# keeps that logic through the floorplan but not through every later step, so the proofs still
# handle such bits.
set dangling 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND CLOCK} || [llength [$net getBTerms]] > 0} {
    continue
  }
  set drivers 0
  set loads 0
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      incr drivers
    } else {
      incr loads
    }
  }
  if {$drivers > 0 && $loads == 0} {
    set_dont_touch [$net getName]
    incr dangling
  }
}
puts "nets without a load kept as they are: $dangling"

# pins of every kept instance before the first step, for the check after each repair
set file [open [file join $::env(OBJECTS_DIR) module_pins.txt] w]
foreach inst [[ord::get_db_block] getModInsts] {
  puts $file [list [$inst getHierarchicalName] {*}[lmap pin [$inst getModITerms] {$pin getName}]]
}
close $file
