MURPHI_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MURPHI_BUILD ?= $(BUILD_DIR)/murphi
MURPHI_THREADS ?= 2
RUMUR ?= rumur
MURPHI_CC ?= cc
MURPHI_CFLAGS ?= -O2 -mcx16

# $(1) model name, $(2) sed script for the variant, $(3) expected failure, empty when it must pass
define model_run
	@mkdir -p $(MURPHI_BUILD)
	sed -e '$(2)' $(MURPHI_DIR)/$(1).m > $(MURPHI_BUILD)/$@.m
	$(RUMUR) --quiet --threads $(MURPHI_THREADS) --pack-state off $(MURPHI_BUILD)/$@.m --output $(MURPHI_BUILD)/$@.c
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $(MURPHI_BUILD)/$@ $(MURPHI_BUILD)/$@.c -lpthread
	@if [ -z '$(3)' ]; then \
	  /usr/bin/time -f '$@: %e s' $(MURPHI_BUILD)/$@ > $(MURPHI_BUILD)/$@.log 2>&1 || { tail -n 40 $(MURPHI_BUILD)/$@.log; exit 1; }; \
	  grep -A 2 'State Space Explored' $(MURPHI_BUILD)/$@.log | tail -n 1; tail -n 1 $(MURPHI_BUILD)/$@.log; \
	else \
	  if $(MURPHI_BUILD)/$@ > $(MURPHI_BUILD)/$@.log 2>&1; then echo '$@: expected counterexample not found'; exit 1; fi; \
	  grep -q '$(3)' $(MURPHI_BUILD)/$@.log || { echo '$@: failed for another reason'; grep -A 2 'error trace for' $(MURPHI_BUILD)/$@.log; exit 1; }; \
	  echo '$@: counterexample found ($(3))'; \
	fi
endef

.PHONY: model model-tools model-messages model-pipeline model-messages-plan-rule model-messages-late-clear model-pipeline-plan-rule
.PHONY: model-scrub model-scrub-repair-ignores-dma model-scrub-sweep-in-lock
.PHONY: model-sweep model-sweep-whole-words model-sweep-repair-ignores-dma model-sweep-start-in-lock model-sweep-pending-locks model-sweep-slow-figure
.PHONY: model-dcache model-dcache-trusted-stale model-dcache-own-fill-trusted model-dcache-own-fill-victim-trusted model-dcache-no-overlap-wait model-dcache-reread-in-freeze model-dcache-operand-kept model-dcache-enable-keeps-lines

model: model-messages model-pipeline model-messages-plan-rule model-messages-late-clear model-pipeline-plan-rule
model: model-scrub model-scrub-repair-ignores-dma model-scrub-sweep-in-lock
model: model-sweep model-sweep-whole-words model-sweep-repair-ignores-dma model-sweep-start-in-lock model-sweep-pending-locks model-sweep-slow-figure
model: model-dcache model-dcache-trusted-stale model-dcache-own-fill-trusted model-dcache-own-fill-victim-trusted model-dcache-no-overlap-wait model-dcache-reread-in-freeze model-dcache-operand-kept model-dcache-enable-keeps-lines

model-tools:
	@command -v $(RUMUR) > /dev/null || { apt-get update && apt-get install -y rumur; }
	@command -v $(RUMUR) > /dev/null || { echo 'rumur is missing'; exit 1; }
	@command -v $(MURPHI_CC) > /dev/null || { echo '$(MURPHI_CC) is missing'; exit 1; }
	@test -x /usr/bin/time || { apt-get update && apt-get install -y time; }

model-messages: model-tools
	$(call model_run,dmem_messages,,)

model-pipeline: model-tools
	$(call model_run,dmem_pipeline,,)

# the plan's rule: DMA waits for every overlapping queued store
model-messages-plan-rule: model-tools
	$(call model_run,dmem_messages,s/DmaOverlapGrant: true;/DmaOverlapGrant: false;/;s/DmaWaitLimit: 3;/DmaWaitLimit: 8;/;s/DmaWaitMax: 4;/DmaWaitMax: 9;/,DMA waits within its bound)

model-pipeline-plan-rule: model-tools
	$(call model_run,dmem_pipeline,s/DmaOverlapGrant: true;/DmaOverlapGrant: false;/,DMA waits within its bound)

# DAB clear taken from the RAM write one cycle after the grant
model-messages-late-clear: model-tools
	$(call model_run,dmem_messages,s/ClearAtGrant: true;/ClearAtGrant: false;/,DAB hit on a fill that is stale or gone)

model-scrub: model-tools
	$(call model_run,dmem_scrub,,)

# a repair granted whatever DMA has waited
model-scrub-repair-ignores-dma: model-tools
	$(call model_run,dmem_scrub,s/RepairWaitsForDma: true;/RepairWaitsForDma: false;/,DMA waits within its bound)

# the sweep started while the half-bank holds a lock
model-scrub-sweep-in-lock: model-tools
	$(call model_run,dmem_scrub,s/SweepWaitsForLocks: true;/SweepWaitsForLocks: false;/,a lock is in progress when the half-bank starts its sweep)

model-sweep: model-tools
	$(call model_run,dmem_sweep,,)

# whole-word DMA only, against a bound of rows + rows / 3
model-sweep-whole-words: model-tools
	$(call model_run,dmem_sweep,s/SweepLimit: 12;/SweepLimit: 8;/;s/    beat | (k = WholeWords & b = 0 & !overlap)/    k = WholeWords \& (beat | b = 0 \& !overlap)/;s/    beat | (k = WholeWords & b = 0)$$/    k = WholeWords \& (beat | b = 0)/,)

model-sweep-repair-ignores-dma: model-tools
	$(call model_run,dmem_sweep,s/RepairWaitsForDma: true;/RepairWaitsForDma: false;/,DMA waits within its bound)

# the sweep started at the pulse whatever the locks, with the start check left out to show the cost
model-sweep-start-in-lock: model-tools
	$(call model_run,dmem_sweep,s/SweepWaitsForLocks: true;/SweepWaitsForLocks: false;/;s/assert !lock\[h\]/-- assert !lock[h]/,a half-bank sweep ends within its bound)

# every half-bank waiting for a cycle in which no half-bank holds a lock
model-sweep-pending-locks: model-tools
	$(call model_run,dmem_sweep,s/PerHalfBankStart: true;/PerHalfBankStart: false;/;s/SweepStartLimit: 1;/SweepStartLimit: 4;/,every half-bank starts its sweep within its bound)

# a sweep bound of 5/3 x rows when every DMA beat is partial
model-sweep-slow-figure: model-tools
	$(call model_run,dmem_sweep,s/SweepLimit: 12;/SweepLimit: 10;/,a half-bank sweep ends within its bound)

model-dcache: model-tools
	$(call model_run,dcache_pipeline,,)

# a lookup trusted even when a fill of its set came after it, found by
# whichever cache check the verifier threads reach first
model-dcache-trusted-stale: model-tools
	$(call model_run,dcache_pipeline,s/StaleLookups: true;/StaleLookups: false;/,no set holds one line in two valid ways\|the reference)

# a refill leaves the lookups of the other accesses of its own line trusted,
# found by whichever cache check the verifier threads reach first
model-dcache-own-fill-trusted: model-tools
	$(call model_run,dcache_pipeline,s/OwnFillStale: true;/OwnFillStale: false;/,the reference\|a valid copy of A equals memory while EN is set)

# a refill leaves its own line's hit in the way it replaces trusted
model-dcache-own-fill-victim-trusted: model-tools
	$(call model_run,dcache_pipeline,s/(s.hit \& s.way = v)/false/,the reference)

# a cached load granted while an older store of its line is in E2 to E4
model-dcache-no-overlap-wait: model-tools
	$(call model_run,dcache_pipeline,s/OverlapWait: true;/OverlapWait: false;/,a load does not return the latest accepted write)

# E4 reads the cache RAMs again in the first cycle of its freeze, and lookups are granted while E3
# holds a stale one
model-dcache-reread-in-freeze: model-tools
	$(call model_run,dcache_pipeline,s/RereadAfterGrant: true;/RereadAfterGrant: false;/;s/HoldForStale: true;/HoldForStale: false;/,two accesses to the cache RAMs in one cycle)

# a line held in E1 by an E2 wait keeps the operand of its first cycle there
model-dcache-operand-kept: model-tools
	$(call model_run,dcache_pipeline,s/ReformHeldOperand: true;/ReformHeldOperand: false;/,a consumer does not take the value of its producer)

# setting EN leaves the lines that stores made stale while it was clear
model-dcache-enable-keeps-lines: model-tools
	$(call model_run,dcache_pipeline,s/InvalidateOnEnable: true;/InvalidateOnEnable: false;/,a valid copy of A equals memory while EN is set)
