# Siamang-DSP build and test entry points

BUILD_DIR ?= build
SEED ?= 1
PYTHON ?= python3

include tools/tools.mk
include tools/synth.mk
include tools/gate.mk

RTL_BUILDS := full nofpu noicache nodcache min b4
core_flist = rtl/smg_core$(if $(filter full,$(1)),,_$(1)).f

LINT_VERILATOR := $(addprefix lint-verilator-,$(RTL_BUILDS))
LINT_SYNTHESIS := $(addprefix lint-synthesis-,$(RTL_BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(RTL_BUILDS))
ELAB_BUILDS := $(addprefix elab-,$(RTL_BUILDS))

.PHONY: all ci lint lint-verilator lint-synthesis lint-slang elab test model format clean \
  $(LINT_VERILATOR) $(LINT_SYNTHESIS) $(LINT_SLANG) $(ELAB_BUILDS)

all: lint elab test

# Everything continuous integration runs. The stages run side by side, each into its own log, and
# the logs are printed in this order as the stages end. A failed stage fails the run without
# stopping the others, and the test summary closes the output.
CI_STAGES := lint elab test formal formal-sim mutants coverage
CI_LOGS := $(BUILD_DIR)/ci
# lint and elab are many single-threaded runs
CI_FLAGS_lint := -k -j 4 --output-sync=target
CI_FLAGS_elab := -k -j 4 --output-sync=target

ci:
	@rm -rf $(CI_LOGS) $(BUILD_DIR)/logs/summary.txt
	@mkdir -p $(CI_LOGS)
	@status=0; \
	$(foreach s,$(CI_STAGES),$(MAKE) --no-print-directory $(CI_FLAGS_$(s)) $(s) > $(CI_LOGS)/$(s).log 2>&1 & \
	  pid_$(subst -,_,$(s))=$$!; ) \
	$(foreach s,$(CI_STAGES),wait $$pid_$(subst -,_,$(s)); rc=$$?; cat $(CI_LOGS)/$(s).log; \
	  [ $$rc -eq 0 ] || { echo "make $(s) failed"; status=1; }; ) \
	echo "make test:"; \
	cat $(BUILD_DIR)/logs/summary.txt || status=1; \
	exit $$status

# lint: Verilator -Wall and slang on every shipped build
lint: lint-verilator lint-synthesis lint-slang
lint-verilator: $(LINT_VERILATOR)
lint-synthesis: $(LINT_SYNTHESIS)
lint-slang: $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint (verilator) $*"
	@verilator --lint-only -Wall --top-module smg_core lint/verilator.vlt -F $(call core_flist,$*)

# the synthesis view has no assertions, so a signal kept for the testbench shows up unread
$(LINT_SYNTHESIS): lint-synthesis-%:
	@echo "lint (verilator, synthesis view) $*"
	@verilator --lint-only -Wall -DSYNTHESIS --top-module smg_core lint/verilator.vlt -F $(call core_flist,$*)

$(LINT_SLANG): lint-slang-%:
	@echo "lint (slang) $*"
	@slang --quiet --top smg_core $(SLANG_FLAGS) -F $(call core_flist,$*)

SLANG_FLAGS := --error-limit=50

# elab: the whole design read by synthesis, no latch, loop, undriven or multiply driven net
elab: $(ELAB_BUILDS)

$(ELAB_BUILDS): elab-%:
	@echo "elab $*"
	@$(call elab_run,-F $(call core_flist,$*),smg_core)

# test: unit and top-level tests, plain summary line at the end
include dv/suite.mk

# a simulation keeps about two cores busy, so half as many targets as cores run at once
TEST_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))

test:
	@TEST_JOBS=$(TEST_JOBS) bash dv/run_suite.sh $(BUILD_DIR)/logs $(TESTS)

# mutants: one-line faults of the units whose tests pass, each against its test
include dv/mutants/mutants.mk

# coverage: line and branch coverage of the RTL under Verilator
include dv/coverage/coverage.mk

# formal: SymbiYosys proofs and the same properties in the simulator
include formal/formal.mk

# gate: a netlist in the simulator from X, with the front-door FIR (outside CI)
include dv/gate/gate.mk

# model: Murphi models of the data-memory ordering protocol (outside CI)
-include model/model.mk

format:
	verible-verilog-format --inplace rtl/*.sv dv/tb/*.sv dv/unit/*/*.sv

clean:
	rm -rf $(BUILD_DIR)
