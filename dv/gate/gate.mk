# gate-level runs of a netlist, outside CI: known outputs out of reset, then the front-door 16-bit FIR

GATE_NETLIST ?= $(BUILD_DIR)/synth/smg_core.v
GATE_DIR := dv/gate
GATE_BUILD := $(BUILD_DIR)/gate
GATE_MACROS := $(GATE_DIR)/fakeram7_256x32.sv $(GATE_DIR)/fakeram7_256x256.sv \
  $(GATE_DIR)/fakeregfile_64x64.sv $(GATE_DIR)/fakeregfile_128x64.sv

# only the data-memory rows the program uses are loaded, and DMA runs without backpressure, to keep the run short
GATE_ARGS := +test=fir_q15 +seed=1 +max_cycles=40000 +dmem_load=used +dma_ready=100 +dma_gap=0

.PHONY: gate gate-rand

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@echo "gate: $(GATE_NETLIST), log in $(GATE_BUILD)/fir_q15.log"
	@start=$$(date +%s); \
	$(call gate_sim_run,-Irtl -Idv/model rtl/smg_pkg.sv $(GATE_NETLIST) $(GATE_MACROS) \
	  $(BOOT_SV) $(BOOT_C) $(GATE_ARGS),smg_tb_boot,1) > $(GATE_BUILD)/fir_q15.log 2>&1; \
	status=$$?; \
	echo "gate: run took $$(( $$(date +%s) - start )) s, exit status $$status" | tee -a $(GATE_BUILD)/fir_q15.log; \
	grep -m1 -A1 unknown $(GATE_BUILD)/fir_q15.log; \
	grep -E "^fir_q15|^FAIL|^FATAL" $(GATE_BUILD)/fir_q15.log | head -40; \
	exit $$status

# the same from a random start state, so that the FIR runs where unknown values would stop it
gate-rand:
	@test -f $(GATE_NETLIST) || { echo "gate-rand: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@echo "gate-rand: $(GATE_NETLIST), log in $(GATE_BUILD)/fir_q15_rand.log"
	@start=$$(date +%s); \
	$(call gate_sim_run_rand,-Irtl -Idv/model rtl/smg_pkg.sv $(GATE_NETLIST) $(GATE_MACROS) \
	  $(BOOT_SV) $(BOOT_C) $(GATE_ARGS),smg_tb_boot,1,smg_core) > $(GATE_BUILD)/fir_q15_rand.log 2>&1; \
	status=$$?; \
	echo "gate-rand: run took $$(( $$(date +%s) - start )) s, exit status $$status" | tee -a $(GATE_BUILD)/fir_q15_rand.log; \
	grep -m1 -A1 unknown $(GATE_BUILD)/fir_q15_rand.log; \
	grep -E "^fir_q15|^FAIL|^FATAL" $(GATE_BUILD)/fir_q15_rand.log | head -40; \
	exit $$status
