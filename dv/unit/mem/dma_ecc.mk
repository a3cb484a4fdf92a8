# the DMA slave alone against a memory model that reports uncorrectable words on chosen beats

DMA_ECC_SOURCES := -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_mem_fifo.sv rtl/smg_ecc_enc.sv \
  rtl/smg_skid_buf.sv rtl/smg_dma_slave.sv dv/unit/mem/tb_dma_ecc.sv

TESTS += test-mem-dma-ecc

.PHONY: test-mem-dma-ecc

test-mem-dma-ecc:
	$(call sim_run,$(DMA_ECC_SOURCES) +seed=$(SEED),tb_dma_ecc,$(SEED))
