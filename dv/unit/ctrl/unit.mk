# dispatch and commit control
#   test-scoreboard   readiness against a model of the result-delay table under random freeze,
#                     E2 wait, kills and external loads, and the delay of every producer class,
#                     on two and on four blocks
#   test-decode       line decode against a reference of the encodings and slot rules, random
#                     legal and illegal lines, with and without FP, on two and on four blocks
#   test-core-*       hand-encoded programs through the whole core, checked on the commit record:
#                     smoke (interlocks, loop, branch, store and load, mispredict penalty), events
#                     (trap, MFS, MTS, RTE, interrupt in a loop, IDLE, latency), debug (halt, step,
#                     breakpoints, register access, double fault, halt on reset), runctl (halts
#                     that meet an IDLE line, a debug reset after a step or a halt request, or
#                     after watchpoint matches of lines held behind a device load), ext
#                     (uncached accesses and an AXI error), fp (FPSR, FP trap, FP without FP),
#                     hfp (class 6 results, HFMA_OPS and FMA_OPS, class 6 without FP), stall
#                     (the same records under DMA, external delays and random interrupts in
#                     nested loops), dcctl
#                     (DCCTL writes, reads and invalidate pulses, CORE_ID, with and without the
#                     data cache)

CTRL_UNIT_DIR := dv/unit/ctrl
CTRL_PKGS := -Irtl rtl/smg_pkg.sv rtl/smg_ctrl_pkg.sv
CTRL_SB_SOURCES := $(CTRL_PKGS) rtl/smg_scoreboard.sv $(CTRL_UNIT_DIR)/tb_scoreboard.sv
CTRL_DEC_SOURCES := $(CTRL_PKGS) rtl/smg_decode_slot.sv rtl/smg_decode.sv $(CTRL_UNIT_DIR)/tb_decode.sv
CTRL_CORE_SOURCES := -F rtl/smg_core.f $(CTRL_UNIT_DIR)/tb_enc_pkg.sv
CTRL_CORE_TESTS := smoke events debug runctl ext fp hfp stall dcctl

TESTS += test-ctrl

.PHONY: test-ctrl test-scoreboard test-decode $(addprefix test-core-,$(CTRL_CORE_TESTS))
test-ctrl: test-scoreboard test-decode $(addprefix test-core-,$(CTRL_CORE_TESTS))

test-scoreboard:
	$(call sim_run,$(CTRL_SB_SOURCES),tb_scoreboard,$(SEED))
	$(call sim_run,$(CTRL_SB_SOURCES) -GBLOCKS=4,tb_scoreboard,$(SEED))

test-decode:
	$(call sim_run,$(CTRL_DEC_SOURCES),tb_decode,$(SEED))
	$(call sim_run,$(CTRL_DEC_SOURCES) -GFPU_EN=0,tb_decode,$(SEED))
	$(call sim_run,$(CTRL_DEC_SOURCES) -GBLOCKS=4,tb_decode,$(SEED))
	$(call sim_run,$(CTRL_DEC_SOURCES) -GFPU_EN=0 -GBLOCKS=4,tb_decode,$(SEED))

$(addprefix test-core-,$(filter-out fp hfp dcctl,$(CTRL_CORE_TESTS))): test-core-%:
	$(call sim_run,$(CTRL_CORE_SOURCES) $(CTRL_UNIT_DIR)/tb_core_$*.sv,tb_core_$*,$(SEED))

test-core-fp:
	$(call sim_run,$(CTRL_CORE_SOURCES) $(CTRL_UNIT_DIR)/tb_core_fp.sv,tb_core_fp,$(SEED))
	$(call sim_run,$(CTRL_CORE_SOURCES) $(CTRL_UNIT_DIR)/tb_core_fp.sv -GFPU_EN=0,tb_core_fp,$(SEED))

test-core-hfp:
	$(call sim_run,$(CTRL_CORE_SOURCES) $(CTRL_UNIT_DIR)/tb_core_hfp.sv,tb_core_hfp,$(SEED))
	$(call sim_run,$(CTRL_CORE_SOURCES) $(CTRL_UNIT_DIR)/tb_core_hfp.sv -GFPU_EN=0,tb_core_hfp,$(SEED))

test-core-dcctl:
	$(call sim_run,$(CTRL_CORE_SOURCES) $(CTRL_UNIT_DIR)/tb_core_dcctl.sv,tb_core_dcctl,$(SEED))
	$(call sim_run,$(CTRL_CORE_SOURCES) $(CTRL_UNIT_DIR)/tb_core_dcctl.sv -GDCACHE_EN=0,tb_core_dcctl,$(SEED))
