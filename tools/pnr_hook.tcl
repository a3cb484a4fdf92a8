# laypnr: the port delays of syn/smg_core.sdc follow the clock at the registers
align_virtual_clocks -follow

source [file join [file dirname [info script]] pnr_port_check.tcl]
