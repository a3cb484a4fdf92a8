# data cache: directed cases, the cached FIR, and release figures with EN set

TB_SV += $(TB_DIR)/smg_tb_cases_dcache.sv
TB_C += dv/tests/cases/smg_cases_dcache.c dv/model/kernels/fir_q15_dcache.c

DC_CASES := dc_fill_lru dc_hit_delay dc_two_ports dc_store_policy dc_inv_refill dc_en_traffic dc_device \
  dc_irq_refill dc_halt_refill dc_reset_refill dc_debug_access dc_counters dc_miss_latency \
  dc_busy_freeze dc_en_toggle dc_operand_wait dc_stale_hit dc_errors
DC_TARGETS := $(addprefix tb-case-,$(DC_CASES))

TESTS += $(DC_TARGETS) tb-fir-q15-dcache
.PHONY: $(DC_TARGETS) tb-fir-q15-dcache

$(DC_TARGETS): tb-case-%:
	$(call tb_run,full,case_$*,1)

tb-fir-q15-dcache:
	@mkdir -p $(TB_BUILD)
	$(call tb_run,full,case_fir_q15_dcache,1,+fir_dump=$(TB_BUILD)/fir_q15_dcache_core.txt)
	$(PYTHON) dv/model/tests/check_b4.py $(TB_BUILD)/fir_q15_dcache_core.txt

# Release figures whose data sit in the data memory, with EN set by the debugger before the run.
# Each runs with EN clear and with EN set; the lines of its figures must be the same.
DC_EN_DIR := $(TB_BUILD)/dc_en
DC_EN_FIGURES := fir_fp32 fir_q15 fir_fp32_dma fir_q15_dma $(addprefix case_,dma_stream dma_limit dma_word \
  irq_latency mispredict)
DC_EN_TARGETS := $(addprefix tb-dc-en-,$(DC_EN_FIGURES))

# $(call dc_en_same,TEST): the halts, records and last cycle differ by the debugger's halt and are left
# out, and so are the DMA totals, because the DMA stream also runs while the debugger holds the core
DC_EN_SKIP := : seed |[0-9]+ records |last record in cycle|the debugger set|DMA moved|: DMA [0-9]+ reads
dc_en_same = @mkdir -p $(DC_EN_DIR); \
  $(foreach en,clear set,log=$(DC_EN_DIR)/$(1)_$(en).log; \
    $(call tb_run,full,$(1),1,$(if $(filter set,$(en)),+dc_en)) > $$log 2>&1 || { tail -n 30 $$log; exit 1; }; \
    grep -E '^(  result |$(1): )' $$log | grep -vE '$(DC_EN_SKIP)' \
      > $$log.lines; ) \
  grep -E 'MET|MISSED|result' $(DC_EN_DIR)/$(1)_set.log || true; \
  diff $(DC_EN_DIR)/$(1)_clear.log.lines $(DC_EN_DIR)/$(1)_set.log.lines || \
    { echo "$(1): the figures with EN set differ from those with EN clear"; exit 1; }; \
  echo "$(1): the same with EN set and clear, $$(grep -c . $(DC_EN_DIR)/$(1)_set.log.lines) lines compared"

TESTS += $(DC_EN_TARGETS)
.PHONY: $(DC_EN_TARGETS)

$(DC_EN_TARGETS): tb-dc-en-%:
	$(call dc_en_same,$*)

# the miss goal on plain and stale misses at fixed bus latencies, on the default and the
# four-block build
TESTS += tb-case-dc_stale_freeze tb-case-dc_stale_freeze_b4
.PHONY: tb-case-dc_stale_freeze tb-case-dc_stale_freeze_b4

tb-case-dc_stale_freeze:
	$(call tb_run,full,case_dc_stale_freeze,1)

tb-case-dc_stale_freeze_b4:
	$(call tb_run,b4,case_dc_stale_freeze,1)

# cached programs on the two-block and the four-block build, with the same lines
DC_B4_SAME := $(addprefix tb-b4-same-case_,dc_fill_lru dc_stale_hit)
TESTS += $(DC_B4_SAME)
.PHONY: $(DC_B4_SAME)

$(DC_B4_SAME): tb-b4-same-%:
	$(call b4_same,$*,1,)

# Plain misses at every position of the sweep, at each latency from AR to R, on the default and the
# four-block build. Every run is made even when one fails.
DC_SWEEP_CASES := case_dc_freeze_flow case_dc_freeze_lines
DC_SWEEP_LATENCIES := 1 2 3 4 9
dc_sweep = status=0; for test in $(DC_SWEEP_CASES); do for latency in $(DC_SWEEP_LATENCIES); do \
    $(call tb_run,$(1),$$test,1,+dc_latency=$$latency) || status=1; done; done; exit $$status

TESTS += tb-case-dc_freeze_sweep tb-case-dc_freeze_sweep_b4
.PHONY: tb-case-dc_freeze_sweep tb-case-dc_freeze_sweep_b4

tb-case-dc_freeze_sweep:
	$(call dc_sweep,full)

tb-case-dc_freeze_sweep_b4:
	$(call dc_sweep,b4)

# DC47 and its neighbours, a line's lookups through its own refill and the younger line held off
# behind a stale one, at fixed bus latencies on the default and the four-block build
TESTS += tb-case-dc_own_refill tb-case-dc_own_refill_b4
.PHONY: tb-case-dc_own_refill tb-case-dc_own_refill_b4

tb-case-dc_own_refill:
	$(call tb_run,full,case_dc_own_refill,1)

tb-case-dc_own_refill_b4:
	$(call tb_run,b4,case_dc_own_refill,1)

# Two stale lookups in one line right behind a refill, in one set and in two, at fixed bus
# latencies on the default and the four-block build
DC_PAIR_TARGETS := tb-case-dc_stale_pair tb-case-dc_stale_pair_b4 tb-case-dc_stale_two_sets \
  tb-case-dc_stale_two_sets_b4
TESTS += $(DC_PAIR_TARGETS)
.PHONY: $(DC_PAIR_TARGETS)

tb-case-dc_stale_pair tb-case-dc_stale_two_sets: tb-case-%:
	$(call tb_run,full,case_$*,1)

tb-case-dc_stale_pair_b4 tb-case-dc_stale_two_sets_b4: tb-case-%_b4:
	$(call tb_run,b4,case_$*,1)

# Two stale lookups in one line right behind a refill that both hit, in one set and in two, at the
# latencies of the stale-pair cases on the default and the four-block build
TESTS += tb-case-dc_stale_set_hits tb-case-dc_stale_set_hits_b4
.PHONY: tb-case-dc_stale_set_hits tb-case-dc_stale_set_hits_b4

tb-case-dc_stale_set_hits:
	$(call tb_run,full,case_dc_stale_set_hits,1)

tb-case-dc_stale_set_hits_b4:
	$(call tb_run,b4,case_dc_stale_set_hits,1)
