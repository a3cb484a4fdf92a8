# Siamang-DSP build and test entry points

BUILD_DIR ?= build
SEED ?= 1
PYTHON ?= python3

include tools/tools.mk
include tools/synth.mk
include tools/gate.mk

RTL_BUILDS := full nofpu noicache min
# shell snippet: file list of build $$b
FLIST = f=rtl/smg_core.f; [ $$b = full ] || f=rtl/smg_core_$$b.f

.PHONY: all ci lint lint-verilator lint-synthesis lint-slang elab test model format clean

all: lint elab test

# everything continuous integration runs; the test summary closes the output
ci: lint elab test formal formal-sim mutants coverage
	@echo "make test:"
	@cat $(BUILD_DIR)/logs/summary.txt

# lint: Verilator -Wall and slang on every shipped build
lint: lint-verilator lint-synthesis lint-slang

lint-verilator:
	@set -e; for b in $(RTL_BUILDS); do \
	  echo "lint (verilator) $$b"; $(FLIST); \
	  verilator --lint-only -Wall --top-module smg_core lint/verilator.vlt -F $$f; \
	done

# the synthesis view has no assertions, so a signal kept for the testbench shows up unread
lint-synthesis:
	@set -e; for b in $(RTL_BUILDS); do \
	  echo "lint (verilator, synthesis view) $$b"; $(FLIST); \
	  verilator --lint-only -Wall -DSYNTHESIS --top-module smg_core lint/verilator.vlt -F $$f; \
	done

lint-slang:
	@set -e; for b in $(RTL_BUILDS); do \
	  echo "lint (slang) $$b"; $(FLIST); \
	  slang --quiet --top smg_core $(SLANG_FLAGS) -F $$f; \
	done

SLANG_FLAGS := --error-limit=50

# elab: the whole design read by synthesis, no latch, loop, undriven or multiply driven net
elab:
	@set -e; for b in $(RTL_BUILDS); do \
	  echo "elab $$b"; $(FLIST); \
	  $(call elab_run,-F $$f,smg_core); \
	done

# test: unit and top-level tests, plain summary line at the end
include dv/suite.mk

test:
	@bash dv/run_suite.sh $(BUILD_DIR)/logs $(TESTS)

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
