# laypnr, PRE_CTS_TCL: from the clock tree on, no step swaps pins, rebuilds logic or drops the
# netlist's inverters. With these moves the setup repair after the clock tree gave an FP lane an
# input pin carrying the inverse of a bit that the lane does not read, in spite of
# -keep_module_ports, and the lane could then be proved only inside its MAC unit.
set_opt_config -keep_logic 1
