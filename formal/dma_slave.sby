[tasks]
traffic
limit
progress

[options]
mode bmc
traffic: depth 10
limit: depth 13
progress: depth 12

[engines]
smtbmc bitwuzla

[script]
traffic: read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_mem_fifo.sv smg_skid_buf.sv smg_dma_slave.sv smg_dma_slave_props.sv smg_dma_slave_bind.sv --top smg_dma_slave
limit: read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -DFV_DMA_LIMIT -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_mem_fifo.sv smg_skid_buf.sv smg_dma_slave.sv smg_dma_slave_props.sv smg_dma_slave_bind.sv --top smg_dma_slave
progress: read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -DFV_DMA_PROGRESS -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_mem_fifo.sv smg_skid_buf.sv smg_dma_slave.sv smg_dma_slave_props.sv smg_dma_slave_bind.sv --top smg_dma_slave
prep -top smg_dma_slave

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_mem_pkg.sv
../rtl/smg_ecc_enc.sv
../rtl/smg_mem_fifo.sv
../rtl/smg_skid_buf.sv
../rtl/smg_dma_slave.sv
smg_formal.svh
smg_dma_slave_props.sv
smg_dma_slave_bind.sv
