[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I. -G SETS=4 smg_pkg.sv smg_mem_pkg.sv smg_ram_sp.sv smg_ram_2p.sv smg_dcache.sv smg_dcache_props.sv smg_dcache_bind.sv --top smg_dcache
prep -top smg_dcache

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_mem_pkg.sv
../rtl/smg_ram_sp.sv
../rtl/smg_ram_2p.sv
../rtl/smg_dcache.sv
smg_formal.svh
smg_dcache_props.sv
smg_dcache_bind.sv
