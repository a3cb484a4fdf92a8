# top-level testbench: the core in lockstep with the reference model

TB_DIR := dv/tb
TB_BUILD := $(BUILD_DIR)/tb

TB_SV := $(TB_DIR)/smg_tb_pkg.sv $(TB_DIR)/smg_tb_monitor.sv $(TB_DIR)/smg_tb_axi_mem.sv \
  $(TB_DIR)/smg_tb_dma.sv $(TB_DIR)/smg_tb_irq.sv $(TB_DIR)/smg_tb_apb.sv $(TB_DIR)/tb_top.sv \
  $(TB_DIR)/smg_tb_cases_exc.sv $(TB_DIR)/smg_tb_cases_timing.sv $(TB_DIR)/smg_tb_cases_ecc.sv \
  $(TB_DIR)/smg_tb_cases_debug.sv
TB_C := $(MODEL_DPI_SRC) dv/tests/cases/smg_cases.c dv/tests/cases/smg_cases_exc.c \
  dv/tests/cases/smg_cases_timing.c dv/tests/cases/smg_cases_btb.c dv/tests/cases/smg_cases_ecc.c \
  dv/tests/cases/smg_cases_debug.c
TB_SV += $(TB_DIR)/smg_tb_cases_loops.sv
TB_C += dv/tests/cases/smg_cases_loops.c
TB_MAX_CYCLES ?= 400000

# half-precision cases and FIR kernels; the kernels run under directed-case names
HFP_CASES := hfp_fp_exc hfp_mixed hfp_fcmp hfp_bcast hfp_illegal
TB_SV += $(TB_DIR)/smg_tb_cases_hfp.sv
TB_C += dv/tests/cases/smg_cases_hfp.c dv/model/kernels/fir_fp16.c dv/model/kernels/fir_bf16.c

# sources of one build (full, nofpu, noicache or min); the build's file list sets FPU_EN and ICACHE_EN
tb_flist = rtl/smg_core$(if $(filter full,$(1)),,_$(1)).f
tb_sources = -Irtl -Idv/model -F $(call tb_flist,$(1)) $(TB_SV) $(TB_C)

# $(call tb_run,BUILD,TEST,SEED,EXTRA)
tb_run = $(call sim_run_rand,$(call tb_sources,$(1)) +test=$(2) +seed=$(3) +max_cycles=$(TB_MAX_CYCLES) $(4),tb_top,$(3))

TB_CASES := irq_latency irq_nested_loop irq_one_line_loop irq_disable dbg_halt_irq store_fault \
  dab_circ dab_clear bank_contend dma_word mispredict delays refill_straddle irq_level dbg_step
TB_CASES += dma_stream dma_limit
TB_CASES += ras_exception ras_irq loop_nest
TB_CASES += icache_inv icache_inv_refill icache_plru icache_plru_order
TB_CASES += unc_late_fault dbg_halt_l7 bp_running
TB_CASES += irq_latency_stores branch_delays stall_counters dma_order
TB_CASES += loop_nest_single loop_nest_control fetch_past_end fetch_boot
TB_CASES += btb_alias4 btb_seq_target btb_alias5 btb_taken_bubble btb_self_block
TB_CASES += ecc_load ecc_load_store ecc_dab ecc_dab_flip ecc_debug_read ecc_debug_write ecc_dma_read \
  ecc_dma_partial ecc_en_toggle ecc_mfs_after_load ecc_init_dab
TB_CASES += dbg_idle_step dbg_idle_halt dbg_idle_watch dbg_rst_step dbg_rst_halt_frozen dbg_rst_watch
TB_RANDOM := $(addprefix tb-random-,full nofpu noicache min)

TESTS += tb-fir-fp32 tb-fir-q15 tb-fir-dma $(TB_RANDOM) tb-reset-core tb-reset-dbg tb-reset-full tb-random-debug \
  $(addprefix tb-case-,$(TB_CASES)) tb-fft

.PHONY: tb-fir-fp32 tb-fir-q15 tb-fir-dma $(TB_RANDOM) tb-reset-core tb-reset-dbg tb-reset-full tb-random-debug \
  $(addprefix tb-case-,$(TB_CASES)) tb-fft tb-verilator

tb-fir-fp32 tb-fir-q15: tb-fir-%:
	@mkdir -p $(TB_BUILD)
	$(call tb_run,full,fir_$*,1,+fir_dump=$(TB_BUILD)/fir_$*_core.txt)
	$(PYTHON) dv/model/tests/check_fir.py $(TB_BUILD)/fir_$*_core.txt

tb-fir-dma:
	$(call tb_run,full,fir_fp32_dma,1)
	$(call tb_run,full,fir_q15_dma,1)

tb-fft:
	@mkdir -p $(TB_BUILD)
	$(call tb_run,full,fft256,1,+fft_dump=$(TB_BUILD)/fft256_core.txt)
	$(PYTHON) dv/model/tests/check_fft.py $(TB_BUILD)/fft256_core.txt

$(TB_RANDOM): tb-random-%:
	$(call tb_run,$*,random,1)
	$(call tb_run,$*,random_irq,2)
	$(call tb_run,$*,random_long,3)

# the random programs with EN set and single bits flipped in random words
TESTS += tb-random-ecc
.PHONY: tb-random-ecc
tb-random-ecc:
	$(call tb_run,full,random,21,+ecc)
	$(call tb_run,full,random_irq,22,+ecc)

tb-reset-core:
	$(call tb_run,noicache,reset_core,3)

tb-reset-dbg:
	$(call tb_run,noicache,reset_dbg,4)

tb-reset-full:
	$(call tb_run,full,reset_full,8)
	$(call tb_run,full,reset_core,9)
	$(call tb_run,full,reset_dbg,10)

# rst_ni at many points of the clock period and of the traffic of both AXI ports, every change of
# their handshake outputs timed against the clock, on the two builds of the reset tests
TB_SV += $(TB_DIR)/smg_tb_cases_reset.sv
TESTS += tb-reset-ports
.PHONY: tb-reset-ports

tb-reset-ports:
	$(call tb_run,noicache,reset_ports,15)
	$(call tb_run,full,reset_ports,16)

# dbg_rst_ni at many points of the clock period, cutting APB writes to each kind of debug target in
# their setup and access phases while the requester changes its signals, with the core halted and
# running, and the port's wait states and the halt, step and resume latencies measured
TB_SV += $(TB_DIR)/smg_tb_cases_apb_reset.sv
TESTS += tb-case-dbg_rst_apb
.PHONY: tb-case-dbg_rst_apb

tb-case-dbg_rst_apb:
	$(call tb_run,full,case_dbg_rst_apb,1)

tb-random-debug:
	$(call tb_run,full,random_debug,5)
	$(call tb_run,full,random_debug,7)
	$(call tb_run,full,random_debug_irq,11)
	$(call tb_run,full,random_debug_irq,6)
	$(call tb_run,min,random_debug,6)

$(addprefix tb-case-,$(TB_CASES)): tb-case-%:
	$(call tb_run,full,case_$*,1)

# the core at the layout's reduced memory depths, with a directed program that reaches into the holes
TB_REDUCED_DEPTHS ?= -GHB_ROWS=256 -GPTCM_ROWS=256 -GICACHE_SETS=128
REDUCED_SV := $(TB_DIR)/smg_tb_pkg.sv $(TB_DIR)/smg_tb_monitor.sv $(TB_DIR)/smg_tb_axi_mem.sv \
  $(TB_DIR)/smg_tb_dma.sv $(TB_DIR)/smg_tb_apb.sv $(TB_DIR)/smg_tb_reduced.sv
REDUCED_C := $(MODEL_DPI_SRC) dv/tests/cases/smg_case_reduced.c

TESTS += tb-reduced-depth
.PHONY: tb-reduced-depth

tb-reduced-depth:
	$(call sim_run_rand,-Irtl -Idv/model -F $(call tb_flist,full) $(TB_REDUCED_DEPTHS) $(REDUCED_SV) $(REDUCED_C) \
	  +test=case_reduced_depth +seed=1 +max_cycles=$(TB_MAX_CYCLES),smg_tb_reduced,1)

# the same testbench under Verilator, for line and branch coverage
TB_VL_DIR := $(TB_BUILD)/verilator
tb-verilator:
	@mkdir -p $(TB_VL_DIR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY --top-module tb_top \
	  --Mdir $(TB_VL_DIR) -o tb_top -Irtl -F $(call tb_flist,full) $(TB_SV) $(abspath $(TB_C)) \
	  -CFLAGS "-I$(abspath dv/model) -O1"
	$(TB_VL_DIR)/tb_top +test=smoke +seed=1 +max_cycles=$(TB_MAX_CYCLES)

# front-door boot: program and data in through the DMA slave, results out through DMA and the debug port
BOOT_SV := $(TB_DIR)/smg_tb_pkg.sv $(TB_DIR)/smg_tb_monitor.sv $(TB_DIR)/smg_tb_axi_mem.sv \
  $(TB_DIR)/smg_tb_dma.sv $(TB_DIR)/smg_tb_apb.sv $(TB_DIR)/smg_tb_boot_pkg.sv $(TB_DIR)/smg_tb_boot.sv
BOOT_C := $(MODEL_DPI_SRC) dv/model/kernels/b4_common.c dv/model/kernels/fir_q15_b4.c $(TB_DIR)/smg_tb_boot.c
TB_BOOT := tb-boot-full tb-boot-min

# $(call boot_run,BUILD,PROGRAM,SEED)
boot_run = $(call sim_run_rand,-Irtl -Idv/model -F $(call tb_flist,$(1)) $(BOOT_SV) $(BOOT_C) +test=$(2) +seed=$(3),smg_tb_boot,$(3))

TESTS += $(TB_BOOT) tb-boot-b4 tb-boot-x tb-boot-macros
.PHONY: $(TB_BOOT) tb-boot-b4 tb-boot-x tb-boot-macros

$(TB_BOOT): tb-boot-%:
	$(call boot_run,$*,fir_q15,1)
	$(call boot_run,$*,random,1)

# the four-block build boots its 16-bit FIR and a random program that uses all four blocks
tb-boot-b4:
	$(call boot_run,b4,case_fir_q15_b4,1)
	$(call boot_run,b4,random,1)

# The boot on the ASAP7 macro models of the gate runs in place of the behavioural RAMs. Only the
# boot testbench loads through the ports, so only it runs this way. The random program calls code
# in external memory, which it fetches through the cache.
tb-boot-macros:
	$(call sim_run_rand,+define+SMG_ASAP7_MACROS $(GATE_MACROS) -Irtl -Idv/model -F $(call tb_flist,full) \
	  $(BOOT_SV) $(BOOT_C) +test=fir_q15 +seed=1,smg_tb_boot,1)
	$(call sim_run_rand,+define+SMG_ASAP7_MACROS $(GATE_MACROS) -Irtl -Idv/model -F $(call tb_flist,full) \
	  $(BOOT_SV) $(BOOT_C) +test=random +seed=1,smg_tb_boot,1)

# the same FIR boot from X in every flip-flop without a reset, as a netlist starts
tb-boot-x:
	$(call sim_run,-Irtl -Idv/model -F $(call tb_flist,full) $(BOOT_SV) $(BOOT_C) +test=fir_q15 +seed=1,smg_tb_boot,1)

TESTS += tb-fir-fp16 tb-fir-bf16 $(addprefix tb-case-,$(HFP_CASES))
.PHONY: tb-fir-fp16 tb-fir-bf16 $(addprefix tb-case-,$(HFP_CASES))

$(addprefix tb-case-,$(filter-out hfp_illegal,$(HFP_CASES))): tb-case-%:
	$(call tb_run,full,case_$*,1)

# every class-6 encoding is illegal without FP
tb-case-hfp_illegal:
	$(call tb_run,full,case_hfp_illegal,1)
	$(call tb_run,nofpu,case_hfp_illegal,1)

tb-fir-fp16 tb-fir-bf16: tb-fir-%:
	@mkdir -p $(TB_BUILD)
	$(call tb_run,full,case_fir_$*,1,+fir_dump=$(TB_BUILD)/fir_$*_core.txt)
	$(PYTHON) dv/model/tests/check_fir_half.py $(TB_BUILD)/fir_$*_core.txt
include dv/tb/scrub.mk

# DAB loads right behind an INIT sweep, and BTB entries left by code that DMA has replaced
TB_SV += $(TB_DIR)/smg_tb_cases_flow.sv
TB_C += dv/tests/cases/smg_cases_flow.c
FLOW_CASES := dab_after_init btb_stale_entry btb_stale_loop_end btb_stale_call

TESTS += $(addprefix tb-case-,$(FLOW_CASES)) tb-case-dab_after_init_b4
.PHONY: $(addprefix tb-case-,$(FLOW_CASES)) tb-case-dab_after_init_b4

$(addprefix tb-case-,$(FLOW_CASES)): tb-case-%:
	$(call tb_run,full,case_$*,1)

tb-case-dab_after_init_b4:
	$(call tb_run,b4,case_dab_after_init,1)

# a LOOP left to the alignment buffer, whose setup lands while the block after a LOOP that fetch set
# up early waits for its refill; on the four-block build and the default one
TESTS += tb-case-loop_follow_late
.PHONY: tb-case-loop_follow_late

tb-case-loop_follow_late:
	$(call tb_run,b4,case_loop_follow_late,1)
	$(call tb_run,full,case_loop_follow_late,1)

# four-block build: its own tests, and the tests of the two-block build on it with the same results
# and cycle counts
TB_SV += $(TB_DIR)/smg_tb_cases_b4.sv
B4_KERNEL_C := dv/model/kernels/b4_common.c dv/model/kernels/fir_q15_b4.c dv/model/kernels/fir_fp32_b4.c \
  dv/model/kernels/matmul_fp32_b4.c
TB_C += dv/tests/cases/smg_cases_b4.c $(B4_KERNEL_C)

B4_CASES := pair_blocks pair_illegal pair_scoreboard pair_debug pair_irq pair_uncached
B4_KERNELS := tb-fir-q15-b4 tb-matmul-fp32-b4 tb-fir-fp32-b4 tb-fir-dma-b4

TESTS += tb-random-b4 $(addprefix tb-case-,$(B4_CASES)) tb-case-pair_two_block tb-case-pair_compat \
  $(B4_KERNELS) test-model-b4
.PHONY: tb-random-b4 $(addprefix tb-case-,$(B4_CASES)) tb-case-pair_two_block tb-case-pair_compat \
  $(B4_KERNELS) tb-b4-compat test-model-b4

tb-random-b4:
	$(call tb_run,b4,random,1)
	$(call tb_run,b4,random_irq,2)
	$(call tb_run,b4,random_long,3)

# the random debug test on four blocks, where the debugger also reaches Z, W, ZA and WA
TESTS += tb-random-debug-b4
.PHONY: tb-random-debug-b4
tb-random-debug-b4:
	$(call tb_run,b4,random_debug,5)
	$(call tb_run,b4,random_debug,13)
	$(call tb_run,b4,random_debug_irq,11)
	$(call tb_run,b4,random_debug_irq,14)

$(addprefix tb-case-,$(B4_CASES)): tb-case-%:
	$(call tb_run,b4,case_$*,1)

# the new encodings fault only in the two-block build
tb-case-pair_two_block:
	$(call tb_run,full,case_pair_two_block,1)

tb-fir-q15-b4 tb-matmul-fp32-b4 tb-fir-fp32-b4: tb-%-b4:
	@mkdir -p $(TB_BUILD)
	$(call tb_run,b4,case_$(subst -,_,$*)_b4,1,+b4_dump=$(TB_BUILD)/$*_b4_core.txt)
	$(PYTHON) dv/model/tests/check_b4.py $(TB_BUILD)/$*_b4_core.txt

tb-fir-dma-b4:
	@mkdir -p $(TB_BUILD)
	$(call tb_run,b4,case_fir_q15_dma_b4,1,+b4_dump=$(TB_BUILD)/fir-dma_b4_core.txt)
	$(PYTHON) dv/model/tests/check_b4.py $(TB_BUILD)/fir-dma_b4_core.txt

# $(call b4_same,TEST,SEED,PLUSARGS): the test on the two-block and on the four-block build; the
# testbench's lines (its counts, cycles and results) must be equal apart from the build line
B4_SAME_DIR := $(TB_BUILD)/b4_same
b4_same = @mkdir -p $(B4_SAME_DIR); \
  $(foreach b,full b4,log=$(B4_SAME_DIR)/$(1)_$(b).log; \
    $(call tb_run,$(b),$(1),$(2),$(3)) > $$log 2>&1 || { tail -n 30 $$log; exit 1; }; \
    grep -E '^(  result |$(1): )' $$log | grep -v ': seed ' > $$log.lines; ) \
  diff $(B4_SAME_DIR)/$(1)_full.log.lines $(B4_SAME_DIR)/$(1)_b4.log.lines || \
    { echo "$(1): the four-block build differs from the two-block build"; exit 1; }; \
  echo "$(1): the same on both builds, $$(grep -c . $(B4_SAME_DIR)/$(1)_b4.log.lines) lines compared"

tb-case-pair_compat:
	$(call b4_same,case_pair_compat,1,)

# row B3: every kernel and directed test that is legal in both builds, each a target of the suite
# so that they run side by side; tb-b4-compat runs them all
B4_SAME_TESTS := fir_fp32 fir_q15 fir_fp32_dma fir_q15_dma fft256 $(addprefix case_,$(TB_CASES) $(HFP_CASES))

B4_SAME_TARGETS := $(addprefix tb-b4-same-,$(B4_SAME_TESTS))
TESTS += $(B4_SAME_TARGETS)
.PHONY: $(B4_SAME_TARGETS)

$(B4_SAME_TARGETS): tb-b4-same-%:
	$(call b4_same,$*,1,)

tb-b4-compat: $(B4_SAME_TARGETS)

# row B3 on the random programs: the generator's programs for both builds, at the seeds of
# tb-random-full
B4_SAME_RANDOM := $(addprefix tb-b4-same-,random_compat random_irq_compat random_long_compat)
TESTS += $(B4_SAME_RANDOM)
.PHONY: $(B4_SAME_RANDOM)

tb-b4-same-random_compat:
	$(call b4_same,random_compat,1,)

tb-b4-same-random_irq_compat:
	$(call b4_same,random_irq_compat,2,)

tb-b4-same-random_long_compat:
	$(call b4_same,random_long_compat,3,)

# the four-block kernels and cases against the model alone, and the kernels against NumPy
B4_MODEL := $(BUILD_DIR)/model/test_b4
B4_CASE_NAMES := $(addprefix case_,$(B4_CASES) pair_two_block pair_compat)

$(B4_MODEL): $(MODEL_DPI_SRC) $(TB_C) dv/model/tests/test_b4.c $(MODEL_HDR) dv/model/kernels/kernels_b4.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -Idv/tests/cases -I$(SVDPI_INC) -o $@ \
	  $(filter %.c,$(sort $(MODEL_DPI_SRC) $(TB_C))) dv/model/tests/test_b4.c -lm

test-model-b4: $(B4_MODEL)
	$(B4_MODEL) $(BUILD_DIR)/model $(B4_CASE_NAMES)
	$(PYTHON) dv/model/tests/check_b4.py $(addprefix $(BUILD_DIR)/model/,fir_q15_b4.txt fir_q15_dma_b4.txt \
	  fir_fp32_b4.txt matmul_fp32_b4.txt)

# data-memory code on the four-block build: the random programs with single bits flipped, and
# the debugger flipping bits under the coming quarter loads into Z and W and beside recent quarter
# loads and loads into pair 1; a directed case of such loads; the release figures with the code
# on, on both builds with the same lines
TB_SV += $(TB_DIR)/smg_tb_cases_ecc_b4.sv
TB_C += dv/tests/cases/smg_cases_ecc_b4.c

ECC_B4_SAME := fir_fp32 fir_q15 fir_fp32_dma fir_q15_dma $(addprefix case_,dma_stream dma_limit dma_word \
  irq_latency mispredict)
ECC_B4_SAME_TARGETS := $(addprefix tb-b4-same-ecc-,$(ECC_B4_SAME))

TESTS += tb-random-ecc-b4 tb-random-ecc-b4-irq tb-case-ecc_pair $(ECC_B4_SAME_TARGETS)
.PHONY: tb-random-ecc-b4 tb-random-ecc-b4-irq tb-case-ecc_pair $(ECC_B4_SAME_TARGETS)

tb-random-ecc-b4:
	$(call tb_run,b4,random,21,+ecc +ecc_pair)

tb-random-ecc-b4-irq:
	$(call tb_run,b4,random_irq,22,+ecc +ecc_pair)

tb-case-ecc_pair:
	$(call tb_run,b4,case_ecc_pair,1)

$(ECC_B4_SAME_TARGETS): B4_SAME_DIR := $(TB_BUILD)/b4_same_ecc
$(ECC_B4_SAME_TARGETS): tb-b4-same-ecc-%:
	$(call b4_same,$*,1,+ecc_figures)
