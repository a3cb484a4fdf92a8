[tasks]
debug
both

[options]
mode bmc
depth 18
multiclock on

[engines]
smtbmc bitwuzla

[script]
debug: read_slang -DRDC_DEBUG_RESET -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_sys_pkg.sv smg_sync.sv smg_rst_sync.sv smg_apb_port.sv smg_debug.sv smg_rdc_step.sv smg_rdc_top.sv --top smg_rdc_top
both: read_slang -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_sys_pkg.sv smg_sync.sv smg_rst_sync.sv smg_apb_port.sv smg_debug.sv smg_rdc_step.sv smg_rdc_top.sv --top smg_rdc_top
proc
formalff -clk2ff c:$driver$u_step_*
prep -top smg_rdc_top

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_sys_pkg.sv
../rtl/smg_sync.sv
../rtl/smg_rst_sync.sv
../rtl/smg_apb_port.sv
../rtl/smg_debug.sv
smg_formal.svh
smg_rdc.svh
smg_rdc_step.sv
smg_rdc_top.sv
