[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_axi_master.sv smg_axi_master_props.sv smg_axi_master_bind.sv --top smg_axi_master
prep -top smg_axi_master

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_axi_master.sv
smg_formal.svh
smg_axi_master_props.sv
smg_axi_master_bind.sv
