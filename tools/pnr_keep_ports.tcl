# laypnr, PRE_FLOORPLAN_TCL: with the hierarchy kept, no step gives a module new ports or moves
# logic across one, so each module of the routed netlist has the ports of its RTL
set_opt_config -keep_module_ports 1
