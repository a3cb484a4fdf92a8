`verilator_config
// the package serves all four builds, and a reduced build leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*/smg_pkg.sv"
// the assertion macros disable on the asynchronous reset, which is not a data path
lint_off -rule SYNCASYNCNET
