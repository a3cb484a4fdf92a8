# laypnr, POST_DETAIL_ROUTE_TCL: hold and setup repaired again on the extracted routes. The repairs
# before routing aim at estimated wires, and sign-off on the extracted routes found flops that
# drive output ports directly some 50 ps below the hold slack those repairs had left them, 20.6 ps
# short at BC.
repair_routed_timing -setup_margin 0 -hold_margin 20 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]

source [file join [file dirname [info script]] pnr_port_check.tcl]
