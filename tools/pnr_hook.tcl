# laypnr: the port delays of syn/smg_core.sdc follow the clock at the registers
align_virtual_clocks -follow
