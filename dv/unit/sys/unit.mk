# Unit tests of the interrupt controller, the debug port, the AXI master, the counters and the
# error-correction registers.

SYS_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
SYS_UNIT_TESTS := intc axi_master debug perf_counters ecc_ctrl
SYS_UNIT_SEEDS ?= 1 2 3
SYS_UNIT_BUILD ?= $(BUILD_DIR)/unit/sys
SYS_UNIT_RTL := $(wildcard $(SYS_UNIT_DIR)/../../../rtl/smg_*.sv)
VERILATOR ?= verilator

TESTS += test-sys

.PHONY: test-sys test-sys-verilator

define SYS_UNIT_RULE
.PHONY: test-sys-$(1)-$(2)
test-sys: test-sys-$(1)-$(2)
test-sys-$(1)-$(2):
	$$(call sim_run,-F $$(SYS_UNIT_DIR)/tb_smg_$(1).f +seed=$(2),tb_smg_$(1),$(2))
endef

$(foreach t,$(SYS_UNIT_TESTS),$(foreach s,$(SYS_UNIT_SEEDS),$(eval $(call SYS_UNIT_RULE,$(t),$(s)))))

# the counters of the four-block build, whose operation counts rise by up to 16, 32 and 32
.PHONY: test-sys-perf_counters-b4
test-sys: test-sys-perf_counters-b4
test-sys-perf_counters-b4:
	$(call sim_run,-F $(SYS_UNIT_DIR)/tb_smg_perf_counters.f -GBLOCKS=4 +seed=1,tb_smg_perf_counters,1)

# the same testbenches under Verilator, for coverage and as a second simulator
test-sys-verilator: $(addprefix $(SYS_UNIT_BUILD)/,$(addsuffix /sim,$(SYS_UNIT_TESTS)))
	@set -e; for t in $(SYS_UNIT_TESTS); do \
	  for s in $(SYS_UNIT_SEEDS); do $(SYS_UNIT_BUILD)/$$t/sim +seed=$$s; done; \
	done

$(SYS_UNIT_BUILD)/%/sim: $(SYS_UNIT_DIR)/tb_smg_%.sv $(SYS_UNIT_DIR)/tb_smg_%.f $(SYS_UNIT_RTL)
	mkdir -p $(SYS_UNIT_BUILD)/$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -F $(SYS_UNIT_DIR)/tb_smg_$*.f --top-module tb_smg_$* -Mdir $(SYS_UNIT_BUILD)/$* -o sim
