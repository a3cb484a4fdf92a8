# coverage: lines, branches and cover points of the RTL over the unit and top-level tests

COV_DIR := dv/coverage
COV_BUILD := $(BUILD_DIR)/coverage
COV_DATA := $(COV_BUILD)/data
COV_TARGET ?= 90
COV_JOBS ?= 6
COV_BUILD_JOBS ?= 2
COV_TIMEOUT ?= 900
COV_TOP ?= 1
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

# modules are kept out of line and loops rolled, which more than halves the C++ of the whole
# core and its compile time; every test still runs as it does in the simulator
COV_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY \
  --x-assign unique --x-initial unique --coverage-line --coverage-user -fno-inline --unroll-count 4 \
  --build-jobs $(COV_BUILD_JOBS)

# The top-level testbench is compiled without optimisation. Its test sequence becomes one C++
# function of several megabytes that takes ten times longer at -O1, far more than its runs gain.
COV_OPT_O0 := tb-%

# the Verilator runtime is the same C++ in every build, so a compiler cache builds it once
COV_CCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
COV_ENV := OBJCACHE=$(COV_CCACHE) CCACHE_DIR=$(abspath $(COV_BUILD))/ccache \
  CCACHE_BASEDIR=$(abspath $(COV_BUILD))

# unreset state starts random where the unit's own runs start it so, and zero elsewhere
COV_RANDOM_INIT := tb-% exec-% mem-%

# the make of a lane below leaves this empty, because its parent has cleaned already
COV_CLEAN ?= cov-clean

# $(call cov_build,NAME,SOURCES,TOP,RUNS,PLUSARGS) with RUNS a list of SEED or TEST@SEED
# Every run is a target of its own, so the runs of one build spread over the jobs. A build or run
# that fails writes FAIL into its result file and lets the others go on.
define cov_build
COV_BUILDS += $(COV_BUILD)/$(1)/build.done
COV_RUNS += $(foreach r,$(4),$(COV_BUILD)/$(1)/$(r).done)
COV_RESULTS += $(COV_BUILD)/$(1)/build.result $(foreach r,$(4),$(COV_BUILD)/$(1)/$(r).result)
$(COV_BUILD)/$(1)/build.done: $(COV_CLEAN)
	@mkdir -p $(COV_BUILD)/$(1) $(COV_DATA)
	@rm -f $(COV_BUILD)/$(1)/sim
	@echo "coverage: building $(1)"
	@start=$$$$(date +%s); \
	if env $(COV_ENV) $(VERILATOR) $(COV_VL_FLAGS) $(2) --top-module $(3) \
	    -MAKEFLAGS OPT_FAST=$(if $(filter $(COV_OPT_O0),$(1)),-O0,-O1) \
	    -Mdir $(COV_BUILD)/$(1) -o sim > $(COV_BUILD)/$(1)/build.log 2>&1; then \
	  : > $(COV_BUILD)/$(1)/build.result; \
	else \
	  tail -n 20 $(COV_BUILD)/$(1)/build.log; echo "FAIL $(1) build" > $(COV_BUILD)/$(1)/build.result; \
	fi; \
	echo "coverage: built $(1) in $$$$(($$$$(date +%s) - start))s"
	@touch $$@

$(foreach r,$(4),$(COV_BUILD)/$(1)/$(r).done): $(COV_BUILD)/$(1)/%.done: $(COV_BUILD)/$(1)/build.done
	@run=$$*; seed=$$$${run##*@}; test=$$$${run%@*}; [ "$$$$test" != "$$$$run" ] || test=; \
	data=$(COV_DATA)/$(1)@$$$$run.dat; result=$(COV_BUILD)/$(1)/$$$$run.result; \
	: > $$$$result; \
	[ -x $(COV_BUILD)/$(1)/sim ] || exit 0; \
	start=$$$$(date +%s); \
	if timeout $(COV_TIMEOUT) $(COV_BUILD)/$(1)/sim +verilator+seed+$$$$seed +verilator+rand+reset+$(if $(filter $(COV_RANDOM_INIT),$(1)),2,0) \
	    +seed=$$$$seed $$$${test:++test=$$$$test} $(5) +verilator+coverage+file+$$$$data \
	    > $(COV_BUILD)/$(1)/$$$$run.log 2>&1; then \
	  echo "PASS $(1) $$$$run $$$$(($$$$(date +%s) - start))s" > $$$$result; \
	else \
	  echo "FAIL $(1) $$$$run $$$$(($$$$(date +%s) - start))s" > $$$$result; rm -f $$$$data; \
	  tail -n 5 $(COV_BUILD)/$(1)/$$$$run.log >&2; \
	fi
	@touch $$@
endef

# the test plan's cover points, bound into every build that holds the whole core, and those of
# blocks Z and W, bound into the four-block build only
COV_POINTS := $(COV_DIR)/smg_cover_points.sv
COV_POINTS_B4 := $(COV_DIR)/smg_cover_points_b4.sv
COV_POINTS_DC := $(COV_DIR)/smg_cover_points_dcache.sv

# top-level testbench, one build for each of the five file lists
COV_TB_VL = -Irtl -Idv/model -F $(call tb_flist,$(1)) $(filter-out $(SCRUB_COVER),$(TB_SV)) \
  $(COV_POINTS) $(if $(filter b4,$(1)),$(COV_POINTS_B4)) $(if $(filter full b4,$(1)),$(COV_POINTS_DC)) \
  $(abspath $(TB_C)) \
  -CFLAGS -I$(abspath dv/model)
COV_TB_ARGS := +max_cycles=$(TB_MAX_CYCLES)
# The scrub cases run tens of thousands of cycles with patrol on and take about a quarter of an
# hour each in this build, so the scrub unit's lines are counted from its unit test instead.
# Their cover points go with them, and each case checks its own condition in make test.
COV_TB_CASES = $(filter-out $(SCRUB_CASES),$(TB_CASES))
SCRUB_COVER := dv/coverage/smg_cover_points_scrub.sv
# The four-block matrix product runs 16,000 cycles and reaches no line, branch or cover point
# that the other four-block runs miss, so it is left out.
COV_B4_RUNS = random@1 random_irq@2 random_long@3 random_dcache@34 random_dcache_irq@35 \
  $(addsuffix @1,$(addprefix case_,$(B4_CASES) pair_compat fir_q15_b4 fir_fp32_b4 fir_q15_dma_b4))
ifeq ($(COV_TOP),1)
$(eval $(call cov_build,tb-b4,$(call COV_TB_VL,b4),tb_top,$(COV_B4_RUNS),$(COV_TB_ARGS)))
$(eval $(call cov_build,tb-full,$(call COV_TB_VL,full),tb_top,fir_fp32@1 fir_q15@1 \
  fir_fp32_dma@1 fir_q15_dma@1 random@1 random_irq@2 random_dcache@31 random_dcache_irq@32 \
  $(addsuffix @1,$(addprefix case_,$(COV_TB_CASES) $(HFP_CASES) $(DC_CASES) fir_fp16 fir_bf16 fir_q15_dcache \
  pair_two_block dc_stale_pair dc_stale_set_hits)), \
  $(COV_TB_ARGS)))
$(eval $(call cov_build,tb-noicache,$(call COV_TB_VL,noicache),tb_top,random@1 random_irq@2 \
  reset_core@3 reset_dbg@4,$(COV_TB_ARGS)))
$(eval $(call cov_build,tb-nofpu,$(call COV_TB_VL,nofpu),tb_top,random@1 random_irq@2 \
  case_hfp_illegal@1,$(COV_TB_ARGS)))
$(eval $(call cov_build,tb-min,$(call COV_TB_VL,min),tb_top,random@1 random_irq@2,$(COV_TB_ARGS)))

# At most two of these builds run at once, because each takes up to 5 GB while it compiles. Each
# lane is a make of its own that builds its list in order, longest first. The runs of each build
# are a make of their own too, one job of the lane, started as soon as the build is done. Make
# starts a target that waits for another only once it has started every target listed before it,
# so a build held back in one make with the unit builds would wait for all of them, and one held
# back behind a build's runs would wait until each run had started.
COV_LANE_1 := tb-b4 tb-nofpu tb-min
COV_LANE_2 := tb-full tb-noicache
$(COV_BUILD)/tb-nofpu/build.done: | $(COV_BUILD)/tb-b4/build.done
$(COV_BUILD)/tb-min/build.done: | $(COV_BUILD)/tb-nofpu/build.done
$(COV_BUILD)/tb-noicache/build.done: | $(COV_BUILD)/tb-full/build.done
COV_LANES := cov-lane-1 cov-lane-2
COV_TOP_RUNS := $(COV_RUNS)
COV_BUILDS :=
COV_RUNS :=
endif

# dispatch and commit, the whole core first because those builds take longest
$(foreach t,$(CTRL_CORE_TESTS),$(eval $(call cov_build,ctrl-core-$(t),$(CTRL_CORE_SOURCES) \
  $(COV_POINTS) $(CTRL_UNIT_DIR)/tb_core_$(t).sv,tb_core_$(t),$(SEED))))
$(eval $(call cov_build,ctrl-core-fp-nofpu,$(CTRL_CORE_SOURCES) $(COV_POINTS) \
  $(CTRL_UNIT_DIR)/tb_core_fp.sv -GFPU_EN=0,tb_core_fp,$(SEED)))
$(eval $(call cov_build,ctrl-scoreboard,$(CTRL_SB_SOURCES),tb_scoreboard,$(SEED)))
$(eval $(call cov_build,ctrl-decode,$(CTRL_DEC_SOURCES),tb_decode,$(SEED)))
$(eval $(call cov_build,ctrl-decode-nofpu,$(CTRL_DEC_SOURCES) -GFPU_EN=0,tb_decode,$(SEED)))

# MAC and FP unit
$(eval $(call cov_build,mac,$(MAC_SOURCES),tb_mac_unit,$(SEED),+FP_VECTORS=$(COV_BUILD)/fp_vectors.hex))
$(eval $(call cov_build,mac-nofpu,$(MAC_SOURCES) -GFPU_EN=0,tb_mac_unit,$(SEED)))
$(eval $(call cov_build,mac-half,$(HALF_UNIT_VL_SOURCES),tb_fma_half,$(SEED),+vectors=50000))
$(COV_BUILD)/mac/build.done: $(COV_BUILD)/fp_vectors.hex
$(COV_BUILD)/fp_vectors.hex: $(MAC_UNIT_DIR)/gen_fp_vectors.py dv/model/tests/half_ref.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $(SEED) --out $@

# compute blocks and address units
$(eval $(call cov_build,exec-cblock,$(EXEC_CB_SOURCES),tb_cblock,$(SEED)))
$(eval $(call cov_build,exec-cblock-nofpu,$(EXEC_CB_SOURCES) -GFPU_EN=0,tb_cblock,$(SEED)))
$(eval $(call cov_build,exec-agu,$(EXEC_AGU_SOURCES),tb_agu,$(SEED)))

# load-store path and data memory
$(eval $(call cov_build,mem-arb,$(MEM_ARB_SOURCES),tb_mem_arb,$(SEED)))
$(eval $(call cov_build,mem-sq,$(MEM_SQ_SOURCES),tb_mem_sq,$(SEED)))
$(eval $(call cov_build,mem-lsu,$(MEM_LSU_SOURCES),tb_mem_lsu,$(SEED)))
# The load-store unit's cache testbench passes in the simulator but reports wrong bus accesses
# under Verilator, for a reason not yet found, so its lines are counted from the other runs.
$(eval $(call cov_build,mem-dcache,$(MEM_DCACHE_SOURCES),tb_mem_dcache,$(SEED)))
$(eval $(call cov_build,mem-dma,$(MEM_DMA_SOURCES),tb_mem_dma,$(SEED)))
$(eval $(call cov_build,mem-macros,$(MEM_MACRO_SOURCES),tb_mem_dma,$(SEED)))
$(eval $(call cov_build,mem-scrub,$(MEM_SCRUB_SOURCES),tb_mem_scrub,$(SEED)))
$(eval $(call cov_build,mem-arb-lock,$(ARB_LOCK_SOURCES),tb_mem_arb_lock,$(SEED)))
$(eval $(call cov_build,mem-dma-ecc,$(DMA_ECC_SOURCES),tb_dma_ecc,$(SEED)))
$(eval $(call cov_build,ecc-codec,$(ECC_CODEC_SOURCES),tb_ecc_codec,$(SEED)))

# front end and program memory
$(eval $(call cov_build,fetch-align,$(FETCH_ALIGN_SOURCES),tb_fetch_align,$(SEED)))
$(eval $(call cov_build,fetch-loop,$(FETCH_LOOP_SOURCES),tb_loop_ctrl,$(SEED)))
$(eval $(call cov_build,fetch-imem,$(FETCH_IMEM_SOURCES),tb_imem,$(SEED)))
$(eval $(call cov_build,fetch-cache,$(FETCH_CACHE_SOURCES),tb_icache,$(SEED)))
$(eval $(call cov_build,fetch-top,$(FETCH_TOP_SOURCES),tb_fetch,$(SEED)))
$(eval $(call cov_build,fetch-top-nocache,$(FETCH_TOP_SOURCES) -GICACHE=0,tb_fetch,$(SEED)))

# interrupt controller, debug port and AXI master
$(foreach t,$(SYS_UNIT_TESTS),$(eval $(call cov_build,sys-$(t),-F $(SYS_UNIT_DIR)/tb_smg_$(t).f,tb_smg_$(t),$(SYS_UNIT_SEEDS))))

.PHONY: coverage cov-clean cov-runs cov-lane-1 cov-lane-2 $(addprefix cov-top-runs-,$(COV_LANE_1) $(COV_LANE_2))
coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(COV_JOBS) cov-runs
	@for result in $(COV_RESULTS); do \
	  if [ -f $$result ]; then cat $$result; else echo "FAIL $$result missing"; fi; \
	done > $(COV_BUILD)/results.txt
	@echo "coverage runs: $$(grep -c '^PASS' $(COV_BUILD)/results.txt) passed, $$(grep -c '^FAIL' $(COV_BUILD)/results.txt) failed"
	@grep '^FAIL' $(COV_BUILD)/results.txt || true
	@$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	@$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat > /dev/null
	@status=0; \
	$(PYTHON) $(COV_DIR)/report.py $(COV_BUILD)/merged.dat --exclusions $(COV_DIR)/exclusions.txt \
	  --target $(COV_TARGET) --detail $(COV_BUILD)/uncovered.txt > $(COV_BUILD)/report.txt || status=1; \
	cat $(COV_BUILD)/report.txt; \
	! grep -q '^FAIL' $(COV_BUILD)/results.txt || { echo "coverage runs failed"; status=1; }; \
	exit $$status

# every build ahead of the runs, the whole-core builds first, so that the long builds are not held
# back behind the runs
cov-runs: $(COV_LANES) $(COV_BUILDS) $(COV_RUNS)

cov-lane-1 cov-lane-2: cov-lane-%: cov-clean
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) COV_CLEAN= \
	  $(foreach b,$(COV_LANE_$*),$(COV_BUILD)/$(b)/build.done) $(addprefix cov-top-runs-,$(COV_LANE_$*))

$(addprefix cov-top-runs-,$(COV_LANE_1) $(COV_LANE_2)): cov-top-runs-%: $(COV_BUILD)/%/build.done
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) COV_CLEAN= \
	  $(filter $(COV_BUILD)/$*/%,$(COV_TOP_RUNS))

cov-clean:
	@rm -rf $(COV_DATA) $(COV_BUILD)/*/*.done $(COV_BUILD)/*/*.result $(COV_BUILD)/results.txt
	@mkdir -p $(COV_DATA)
