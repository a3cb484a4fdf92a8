[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_store_queue.sv smg_store_queue_props.sv smg_store_queue_bind.sv --top smg_store_queue
prep -top smg_store_queue

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_mem_pkg.sv
../rtl/smg_ecc_enc.sv
../rtl/smg_store_queue.sv
smg_formal.svh
smg_store_queue_props.sv
smg_store_queue_bind.sv
