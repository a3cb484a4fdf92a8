# gate-level runs of a netlist, outside CI: known outputs out of reset, then a front-door 16-bit FIR,
# the four-block kernel when BLOCKS=4

GATE_NETLIST ?= $(BUILD_DIR)/synth/smg_core.v
GATE_DIR := dv/gate
GATE_BUILD := $(BUILD_DIR)/gate
GATE_MACROS := $(GATE_DIR)/fakeram7_256x32.sv $(GATE_DIR)/fakeram7_256x256.sv \
  $(GATE_DIR)/fakeregfile_64x64.sv $(GATE_DIR)/fakeregfile_128x64.sv

# the netlist takes no parameters, so the testbench is told the block count of the build
GATE_TEST := $(if $(filter 4,$(BLOCKS)),case_fir_q15_b4,fir_q15)
GATE_PARAMS := BLOCKS=$(BLOCKS)

# only the data-memory rows the program uses are loaded, and DMA runs without backpressure, to keep the run short
GATE_ARGS := +test=$(GATE_TEST) +seed=1 +max_cycles=40000 +dmem_load=used +dma_ready=100 +dma_gap=0
GATE_SOURCES = -Irtl -Idv/model rtl/smg_pkg.sv $(GATE_NETLIST) $(GATE_MACROS) $(BOOT_SV) $(BOOT_C) $(GATE_ARGS)

.PHONY: gate gate-rand

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@echo "gate: $(GATE_NETLIST), BLOCKS $(BLOCKS), log in $(GATE_BUILD)/$(GATE_TEST).log"
	@start=$$(date +%s); \
	$(call gate_sim_run,$(GATE_SOURCES),smg_tb_boot,1,$(GATE_PARAMS)) > $(GATE_BUILD)/$(GATE_TEST).log 2>&1; \
	status=$$?; \
	echo "gate: run took $$(( $$(date +%s) - start )) s, exit status $$status" | tee -a $(GATE_BUILD)/$(GATE_TEST).log; \
	grep -m1 -A1 unknown $(GATE_BUILD)/$(GATE_TEST).log; \
	grep -E "^$(GATE_TEST)|^FAIL|^FATAL" $(GATE_BUILD)/$(GATE_TEST).log | head -40; \
	exit $$status

# the same from a random start state, so that the FIR runs where unknown values would stop it
gate-rand:
	@test -f $(GATE_NETLIST) || { echo "gate-rand: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@echo "gate-rand: $(GATE_NETLIST), BLOCKS $(BLOCKS), log in $(GATE_BUILD)/$(GATE_TEST)_rand.log"
	@start=$$(date +%s); \
	$(call gate_sim_run_rand,$(GATE_SOURCES),smg_tb_boot,1,smg_core,$(GATE_PARAMS)) \
	  > $(GATE_BUILD)/$(GATE_TEST)_rand.log 2>&1; \
	status=$$?; \
	echo "gate-rand: run took $$(( $$(date +%s) - start )) s, exit status $$status" | tee -a $(GATE_BUILD)/$(GATE_TEST)_rand.log; \
	grep -m1 -A1 unknown $(GATE_BUILD)/$(GATE_TEST)_rand.log; \
	grep -E "^$(GATE_TEST)|^FAIL|^FATAL" $(GATE_BUILD)/$(GATE_TEST)_rand.log | head -40; \
	exit $$status
