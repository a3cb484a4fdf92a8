# formal: SymbiYosys proofs of the blocks below, one job each
# formal-sim: the same properties as concurrent assertions, bound into each block and run in the
# simulator under random stimulus

FORMAL_BUILD := $(abspath $(BUILD_DIR))/formal
FORMAL_BLOCKS := bank_arb store_queue dma_slave intc axi_master imem
SBY ?= sby

.PHONY: formal formal-sim

formal:
	@mkdir -p $(FORMAL_BUILD); passed=0; failed=0; \
	for job in $(FORMAL_BLOCKS); do \
	  start=$$(date +%s); \
	  if (cd formal && $(SBY) -f --prefix $(FORMAL_BUILD)/$$job $$job.sby) > $(FORMAL_BUILD)/$$job.log 2>&1; \
	  then status=PASS; passed=$$((passed + 1)); \
	  else status=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-14s %-5s %4ss  %s\n' "$$job" "$$status" "$$(($$(date +%s) - start))" \
	    "$$(grep -o 'summary: .*\(successful proof\|engine_0 .* returned [a-zA-Z]*\|failed assertion .*\)' \
	        $(FORMAL_BUILD)/$$job.log | tail -n 1 | sed 's/^summary: //')"; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# simulation sources of each block, after the packages
FSIM_PKGS := -Irtl -Iformal rtl/smg_pkg.sv
FSIM_bank_arb := rtl/smg_mem_pkg.sv rtl/smg_bank_arb.sv
FSIM_store_queue := rtl/smg_mem_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_store_queue.sv
FSIM_dma_slave := rtl/smg_mem_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_mem_fifo.sv rtl/smg_dma_slave.sv
FSIM_intc := rtl/smg_sys_pkg.sv rtl/smg_sync.sv rtl/smg_intc.sv
FSIM_axi_master := rtl/smg_axi_master.sv
FSIM_imem := rtl/smg_ram_sp.sv rtl/smg_ptcm.sv rtl/smg_imem.sv
fsim_sources = $(FSIM_PKGS) $(FSIM_$(1)) formal/smg_$(1)_props.sv formal/smg_$(1)_bind.sv \
  formal/tb_$(1).sv

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim; passed=0; failed=0; \
	$(foreach b,$(FORMAL_BLOCKS),\
	  if $(call sim_run,$(call fsim_sources,$(b)),tb_$(b),$(SEED)) \
	    > $(FORMAL_BUILD)/sim/$(b).log 2>&1; \
	  then status=PASS; passed=$$((passed + 1)); \
	  else status=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-14s %-5s %s\n' "$(b)" "$$status" "$$(tail -n 1 $(FORMAL_BUILD)/sim/$(b).log)";) \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
