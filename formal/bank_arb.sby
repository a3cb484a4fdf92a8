[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_mem_pkg.sv smg_bank_arb.sv smg_bank_arb_props.sv smg_bank_arb_bind.sv --top smg_bank_arb
prep -top smg_bank_arb

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_mem_pkg.sv
../rtl/smg_bank_arb.sv
smg_formal.svh
smg_bank_arb_props.sv
smg_bank_arb_bind.sv
