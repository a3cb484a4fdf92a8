# load-store path and data memory: half-bank arbiter and store queue against their own
# models, the load-store unit with data memory and DMA slave against byte-level memory
# models, and the DMA slave with the program TCM port, streaming rate and resets in
# mid-traffic, also on the tiled RAM macros

MEM_UNIT_DIR := dv/unit/mem
MEM_BUILD := $(BUILD_DIR)/mem
MEM_PKGS := -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_ecc_dec.sv
MEM_RTL := $(MEM_PKGS) rtl/smg_ram_sp.sv rtl/smg_mem_fifo.sv rtl/smg_ram_2p.sv \
  rtl/smg_bank_arb.sv rtl/smg_scrub.sv rtl/smg_dmem.sv \
  rtl/smg_store_queue.sv rtl/smg_dab.sv rtl/smg_dcache.sv rtl/smg_lsu_port.sv rtl/smg_lsu.sv \
  rtl/smg_skid_buf.sv rtl/smg_dma_slave.sv
MEM_ARB_SOURCES := $(MEM_PKGS) rtl/smg_bank_arb.sv $(MEM_UNIT_DIR)/tb_mem_arb.sv
MEM_SQ_SOURCES := $(MEM_PKGS) rtl/smg_store_queue.sv $(MEM_UNIT_DIR)/tb_mem_sq.sv
MEM_LSU_SOURCES := $(MEM_RTL) $(MEM_UNIT_DIR)/tb_mem_lsu.sv
MEM_DMA_SOURCES := $(MEM_RTL) $(MEM_UNIT_DIR)/tb_mem_dma.sv
MEM_SCRUB_SOURCES := $(MEM_RTL) $(MEM_UNIT_DIR)/tb_mem_scrub.sv
MEM_LSU_DCACHE_SOURCES := $(MEM_RTL) $(MEM_UNIT_DIR)/tb_mem_lsu_dcache.sv
MEM_LSU_STALE_SOURCES := $(MEM_RTL) $(MEM_UNIT_DIR)/tb_mem_lsu_stale.sv
MEM_DCACHE_SOURCES := $(MEM_PKGS) rtl/smg_ram_sp.sv rtl/smg_ram_2p.sv rtl/smg_dcache.sv \
  $(MEM_UNIT_DIR)/tb_mem_dcache.sv
MEM_DCACHE_MACRO_SOURCES := +define+SMG_ASAP7_MACROS $(MEM_DCACHE_SOURCES) \
  $(MEM_UNIT_DIR)/fakeram7_256x32.sv dv/gate/fakeregfile_128x64.sv
MEM_MACRO_SOURCES := +define+SMG_ASAP7_MACROS $(MEM_DMA_SOURCES) \
  $(MEM_UNIT_DIR)/fakeram7_256x32.sv $(MEM_UNIT_DIR)/fakeram7_256x256.sv \
  dv/gate/fakeregfile_128x64.sv

VERILATOR ?= verilator
MEM_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
  --x-assign unique --x-initial unique

TESTS += test-mem-arb test-mem-sq test-mem-lsu test-mem-dma test-mem-macros test-mem-scrub \
  test-mem-dcache test-mem-dcache-macros test-mem-lsu-dcache test-mem-lsu-stale test-mem-lsu-stale-one-set

.PHONY: test-mem test-mem-arb test-mem-sq test-mem-lsu test-mem-dma test-mem-macros test-mem-scrub \
  test-mem-dcache test-mem-dcache-macros test-mem-lsu-dcache test-mem-lsu-stale test-mem-lsu-stale-one-set test-mem-verilator
test-mem: test-mem-arb test-mem-sq test-mem-lsu test-mem-dma test-mem-macros test-mem-scrub \
  test-mem-dcache test-mem-dcache-macros test-mem-lsu-dcache test-mem-lsu-stale test-mem-lsu-stale-one-set test-mem-verilator

test-mem-arb:
	$(call sim_run,$(MEM_ARB_SOURCES),tb_mem_arb,$(SEED))

test-mem-sq:
	$(call sim_run,$(MEM_SQ_SOURCES),tb_mem_sq,$(SEED))

test-mem-lsu:
	$(call sim_run,$(MEM_LSU_SOURCES),tb_mem_lsu,$(SEED))

test-mem-dma:
	$(call sim_run,$(MEM_DMA_SOURCES),tb_mem_dma,$(SEED))

# the scrub unit, repairs and the INIT sweep, with the memory around them and its arrays reached
# by backdoor
test-mem-scrub:
	$(call sim_run,$(MEM_SCRUB_SOURCES),tb_mem_scrub,$(SEED))

# the data cache against a model of its sets: lookups held in E2 and E3, stale marks, second
# reads, fills, updates, invalidation and reset
test-mem-dcache:
	$(call sim_run,$(MEM_DCACHE_SOURCES),tb_mem_dcache,$(SEED))

# the same on the tiled macros at full depth, with the testbench's models of them
test-mem-dcache-macros:
	$(call sim_run,$(MEM_DCACHE_MACRO_SOURCES),tb_mem_dcache,$(SEED))

# the load-store unit with the cache on external memory: hits, refills and the bus accesses of
# each line against a model of the cache, stores, errors, EN and INV, debug accesses and a reset
# in mid-refill
test-mem-lsu-dcache:
	$(call sim_run,$(MEM_LSU_DCACHE_SOURCES),tb_mem_lsu_dcache,$(SEED))

# every mix of fresh and stale lookups of a line right behind a refill, with the freeze of each
# against the miss goal at AR-to-R latencies of 1, 2, 3 and 9 cycles
test-mem-lsu-stale:
	$(call sim_run,$(MEM_LSU_STALE_SOURCES),tb_mem_lsu_stale,$(SEED))

# the same without the mixes in two sets, so that the rest is checked while those miss
test-mem-lsu-stale-one-set:
	$(call sim_run,$(MEM_LSU_STALE_SOURCES) +one_set,tb_mem_lsu_stale,$(SEED))

# the DMA testbench on the tiled macros, with the testbench's own models of them
test-mem-macros:
	$(call sim_run,$(MEM_MACRO_SOURCES),tb_mem_dma,$(SEED))

# the same testbenches built by Verilator, unreset state random
mem_vl_run = mkdir -p $(MEM_BUILD)/vl && \
  $(VERILATOR) $(MEM_VL_FLAGS) $(1) --top-module $(2) -Mdir $(MEM_BUILD)/vl/$(2) -o sim \
    > $(MEM_BUILD)/vl/$(2).build.log && \
  $(MEM_BUILD)/vl/$(2)/sim +verilator+seed+$(SEED) +verilator+rand+reset+2

test-mem-verilator:
	$(call mem_vl_run,$(MEM_ARB_SOURCES),tb_mem_arb)
	$(call mem_vl_run,$(MEM_SQ_SOURCES),tb_mem_sq)
	$(call mem_vl_run,$(MEM_LSU_SOURCES),tb_mem_lsu)
	$(call mem_vl_run,$(MEM_DMA_SOURCES),tb_mem_dma)
	$(call mem_vl_run,$(MEM_SCRUB_SOURCES),tb_mem_scrub)
	$(call mem_vl_run,$(MEM_DCACHE_SOURCES),tb_mem_dcache)
	$(call mem_vl_run,$(MEM_LSU_DCACHE_SOURCES),tb_mem_lsu_dcache)
