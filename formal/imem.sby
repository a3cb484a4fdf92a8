[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I. -G ICACHE_EN=0 smg_pkg.sv smg_ram_sp.sv smg_ptcm.sv smg_imem.sv smg_imem_props.sv smg_imem_bind.sv --top smg_imem
prep -top smg_imem

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_ram_sp.sv
../rtl/smg_ptcm.sv
../rtl/smg_imem.sv
smg_formal.svh
smg_imem_props.sv
smg_imem_bind.sv
