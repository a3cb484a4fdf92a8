[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_sys_pkg.sv smg_sync.sv smg_intc.sv smg_intc_props.sv smg_intc_bind.sv --top smg_intc
prep -top smg_intc

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_sys_pkg.sv
../rtl/smg_sync.sv
../rtl/smg_intc.sv
smg_formal.svh
smg_intc_props.sv
smg_intc_bind.sv
