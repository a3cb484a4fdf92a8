# formal: SymbiYosys proofs of the blocks below, one job each
# formal-sim: the same properties as concurrent assertions, bound into each block and run in the
# simulator under random stimulus

FORMAL_BUILD := $(abspath $(BUILD_DIR))/formal
# the two long jobs first, so that they do not wait for a free job
FORMAL_BLOCKS := store_queue dma_slave bank_arb intc axi_master imem
SBY ?= sby

FORMAL_JOBS ?= $(shell nproc)

.PHONY: formal formal-sim formal-force
formal-force:

# the reset crossings between the debug unit and the core, with the resets free between clock
# edges; proof only, since a simulator samples only the clock edges that the check is about
FORMAL_BLOCKS += rdc

# the AXI port units between the raw reset, the port reset and the core reset, with the reset
# and the AXI peers free between clock edges; proof only, for the same reason
FORMAL_BLOCKS += rdc_ports

# the data cache at four sets: no set holds one line in two valid ways
FORMAL_BLOCKS += dcache
FSIM_dcache = rtl/smg_mem_pkg.sv rtl/smg_ram_sp.sv rtl/smg_ram_2p.sv rtl/smg_dcache.sv

# each job writes its line of the table into a result file, and the table is printed in order; a
# job of several tasks shows the first summary line that is not a pass
FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_BLOCKS)))
FSIM_RESULTS := $(addprefix $(FORMAL_BUILD)/sim/,$(addsuffix .result,$(filter-out rdc rdc_ports,$(FORMAL_BLOCKS))))

# the lines of a list of result files and the count; a missing file is a failure
formal_summary = passed=0; failed=0; \
  for result in $(1); do \
    if [ -f $$result ]; then cat $$result; else echo "$$result missing"; fi; \
    if [ "$$(awk '{ print $$2 }' $$result 2>/dev/null)" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
  done; \
  echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

formal:
	@mkdir -p $(FORMAL_BUILD); rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) $(FORMAL_RESULTS)
	@$(call formal_summary,$(FORMAL_RESULTS))

$(FORMAL_RESULTS): $(FORMAL_BUILD)/%.result: formal-force
	@start=$$(date +%s); \
	if (cd formal && $(SBY) -f --prefix $(FORMAL_BUILD)/$* $*.sby) > $(FORMAL_BUILD)/$*.log 2>&1; \
	then status=PASS; else status=FAIL; fi; \
	summary=$$(grep -o 'summary: .*\(successful proof\|engine_0 .* returned [a-zA-Z]*\|failed assertion .*\)' \
	  $(FORMAL_BUILD)/$*.log | sed 's/^summary: //'); \
	detail=$$(echo "$$summary" | grep -v 'successful proof\|returned pass$$' | head -n 1); \
	printf '%-14s %-5s %4ss  %s\n' "$*" "$$status" "$$(($$(date +%s) - start))" \
	  "$${detail:-$$(echo "$$summary" | tail -n 1)}" > $@

# simulation sources of each block, after the packages
FSIM_PKGS := -Irtl -Iformal rtl/smg_pkg.sv
FSIM_bank_arb := rtl/smg_mem_pkg.sv rtl/smg_bank_arb.sv
FSIM_store_queue := rtl/smg_mem_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_store_queue.sv
FSIM_dma_slave := rtl/smg_mem_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_mem_fifo.sv rtl/smg_skid_buf.sv \
  rtl/smg_dma_slave.sv rtl/smg_sync.sv rtl/smg_rst_sync.sv
FSIM_intc := rtl/smg_sys_pkg.sv rtl/smg_sync.sv rtl/smg_intc.sv
FSIM_axi_master := rtl/smg_axi_master.sv
FSIM_imem := rtl/smg_ram_sp.sv rtl/smg_ptcm.sv rtl/smg_imem.sv
fsim_sources = $(FSIM_PKGS) $(FSIM_$(1)) formal/smg_$(1)_props.sv formal/smg_$(1)_bind.sv \
  formal/tb_$(1).sv

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim; rm -f $(FSIM_RESULTS)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) $(FSIM_RESULTS)
	@$(call formal_summary,$(FSIM_RESULTS))

$(FSIM_RESULTS): $(FORMAL_BUILD)/sim/%.result: formal-force
	@if $(call sim_run,$(call fsim_sources,$*),tb_$*,$(SEED)) > $(FORMAL_BUILD)/sim/$*.log 2>&1; \
	then status=PASS; else status=FAIL; fi; \
	printf '%-14s %-5s %s\n' "$*" "$$status" "$$(tail -n 1 $(FORMAL_BUILD)/sim/$*.log)" > $@
