# front end and program memory: the alignment buffer, loop control, memory arbiter and cache each
# against a model in their testbench, and the whole front end under a line-level sequencer model

FETCH_UNIT_DIR := dv/unit/fetch
FETCH_BUILD := $(BUILD_DIR)/fetch
FETCH_PKG := -Irtl rtl/smg_pkg.sv rtl/smg_fetch_pkg.sv
FETCH_MEM := rtl/smg_ram_sp.sv rtl/smg_ram_2p.sv rtl/smg_ptcm.sv rtl/smg_icache.sv rtl/smg_imem.sv
FETCH_CORE := rtl/smg_btb.sv rtl/smg_ras.sv rtl/smg_loop_ctrl.sv rtl/smg_fetch_align.sv \
  rtl/smg_fetch.sv

FETCH_ALIGN_SOURCES := $(FETCH_PKG) rtl/smg_fetch_align.sv $(FETCH_UNIT_DIR)/tb_fetch_align.sv
FETCH_LOOP_SOURCES := $(FETCH_PKG) rtl/smg_loop_ctrl.sv $(FETCH_UNIT_DIR)/tb_loop_ctrl.sv
FETCH_IMEM_SOURCES := $(FETCH_PKG) $(FETCH_MEM) $(FETCH_UNIT_DIR)/tb_imem.sv
FETCH_CACHE_SOURCES := $(FETCH_PKG) rtl/smg_ram_sp.sv rtl/smg_ram_2p.sv rtl/smg_icache.sv $(FETCH_UNIT_DIR)/tb_icache.sv
FETCH_TOP_SOURCES := $(FETCH_PKG) $(FETCH_MEM) $(FETCH_CORE) $(FETCH_UNIT_DIR)/tb_fetch.sv
FETCH_SEQ_SOURCES := -Irtl rtl/smg_pkg.sv rtl/smg_ctrl_pkg.sv rtl/smg_sequencer.sv \
  $(FETCH_UNIT_DIR)/tb_sequencer.sv
FETCH_CACHE_MACRO_SOURCES := +define+SMG_ASAP7_MACROS $(FETCH_CACHE_SOURCES) \
  dv/gate/fakeram7_256x256.sv dv/gate/fakeregfile_64x64.sv dv/gate/fakeregfile_128x64.sv

FETCH_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style

TESTS += test-fetch-align test-loop-ctrl test-sequencer test-imem test-icache test-fetch test-fetch-nocache \
  test-fetch-rand
TESTS += test-icache-16 test-icache-macros

# seeds whose programs set up loops from the alignment buffer in the runs without stalls, where
# the first pass of such a loop may mispredict its end and every other loop end must not
FETCH_SEED_TESTS := test-fetch-seed3 test-fetch-seed4 test-fetch-seed5
FETCH_NOCACHE_SEED_TESTS := test-fetch-nocache-seed2 test-fetch-nocache-seed4 \
  test-fetch-nocache-seed5 test-fetch-nocache-seed6
FETCH_RAND_SEED_TESTS := test-fetch-rand-seed3 test-fetch-rand-seed4 test-fetch-rand-seed5
TESTS += $(FETCH_SEED_TESTS) $(FETCH_NOCACHE_SEED_TESTS) $(FETCH_RAND_SEED_TESTS)

.PHONY: test-fetch-align test-loop-ctrl test-sequencer test-imem test-icache test-fetch test-fetch-nocache \
  test-fetch-rand test-fetch-verilator test-icache-16 test-icache-macros \
  $(FETCH_SEED_TESTS) $(FETCH_NOCACHE_SEED_TESTS) $(FETCH_RAND_SEED_TESTS)

test-fetch-align:
	$(call sim_run,$(FETCH_ALIGN_SOURCES) +seed=$(SEED),tb_fetch_align,$(SEED))

test-loop-ctrl:
	$(call sim_run,$(FETCH_LOOP_SOURCES) +seed=$(SEED),tb_loop_ctrl,$(SEED))

test-sequencer:
	$(call sim_run,$(FETCH_SEQ_SOURCES) +seed=$(SEED),tb_sequencer,$(SEED))

test-imem:
	$(call sim_run,$(FETCH_IMEM_SOURCES) +seed=$(SEED),tb_imem,$(SEED))

test-icache:
	$(call sim_run,$(FETCH_CACHE_SOURCES) +seed=$(SEED),tb_icache,$(SEED))

# the smallest cache depth the layout may choose
test-icache-16:
	$(call sim_run,$(FETCH_CACHE_SOURCES) -GSETS=16 +seed=$(SEED),tb_icache,$(SEED))

# tags and data ways on the models of the ASAP7 macros, at the only depth the macros allow
test-icache-macros:
	$(call sim_run,$(FETCH_CACHE_MACRO_SOURCES) +seed=$(SEED),tb_icache,$(SEED))

test-fetch:
	$(call sim_run,$(FETCH_TOP_SOURCES) +seed=$(SEED),tb_fetch,$(SEED))

test-fetch-nocache:
	$(call sim_run,$(FETCH_TOP_SOURCES) -GICACHE=0 +seed=$(SEED),tb_fetch,$(SEED))

# unreset state (branch target buffer, buffer entries) starts random
test-fetch-rand:
	$(call sim_run_rand,$(FETCH_TOP_SOURCES) +seed=$(SEED),tb_fetch,$(SEED))

$(FETCH_SEED_TESTS): test-fetch-seed%:
	$(call sim_run,$(FETCH_TOP_SOURCES) +seed=$*,tb_fetch,$*)

$(FETCH_NOCACHE_SEED_TESTS): test-fetch-nocache-seed%:
	$(call sim_run,$(FETCH_TOP_SOURCES) -GICACHE=0 +seed=$*,tb_fetch,$*)

$(FETCH_RAND_SEED_TESTS): test-fetch-rand-seed%:
	$(call sim_run_rand,$(FETCH_TOP_SOURCES) +seed=$*,tb_fetch,$*)

# the same testbenches under Verilator, which the coverage run uses
test-fetch-verilator:
	@set -e; mkdir -p $(FETCH_BUILD); \
	for t in align:tb_fetch_align loop:tb_loop_ctrl imem:tb_imem cache:tb_icache top:tb_fetch; do \
	  name=$${t%%:*}; top=$${t##*:}; \
	  case $$name in \
	    align) src="$(FETCH_ALIGN_SOURCES)";; loop) src="$(FETCH_LOOP_SOURCES)";; \
	    imem) src="$(FETCH_IMEM_SOURCES)";; cache) src="$(FETCH_CACHE_SOURCES)";; \
	    top) src="$(FETCH_TOP_SOURCES)";; \
	  esac; \
	  verilator $(FETCH_VERILATOR_FLAGS) --top-module $$top -Mdir $(FETCH_BUILD)/$$name -o sim $$src; \
	  $(FETCH_BUILD)/$$name/sim +seed=$(SEED); \
	done
