# half-bank arbiter with patrol reads, locked repairs and the INIT sweep against the
# testbench's own cycle model, on several seeds

ARB_LOCK_SOURCES := -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_bank_arb.sv \
  dv/unit/mem/tb_mem_arb_lock.sv
ARB_LOCK_SEEDS := 1 2 3 4

TESTS += test-mem-arb-lock

.PHONY: test-mem-arb-lock
test-mem-arb-lock:
	$(foreach s,$(ARB_LOCK_SEEDS),$(call sim_run,$(ARB_LOCK_SOURCES),tb_mem_arb_lock,$(shell expr $(SEED) + $(s) - 1)) &&) true
