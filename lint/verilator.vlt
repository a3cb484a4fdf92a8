`verilator_config
// the package serves all four builds, and a reduced build leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*/smg_pkg.sv"
// the assertion macros disable on the asynchronous reset, which is not a data path
lint_off -rule SYNCASYNCNET

// the core leaves these two unread in simulation: the testbench reads the record through its
// monitor in the commit unit, and the load-store unit testbench reads the store queue state
lint_off -rule UNUSEDSIGNAL -file "*/smg_core.sv" -match "*'rec'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_core.sv" -match "*'sq_empty'*"
