# make synth and make pnr: gatesyn, laypnr under OpenROAD-flow-scripts, eqcheck

# the default goal stays with the including makefile
synth_default_goal := $(.DEFAULT_GOAL)

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
NPROC ?= $(shell nproc)

GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)

SYNTH_DIR ?= $(BUILD_DIR)/synth
PNR_DIR = $(BUILD_DIR)/pnr

# slow corner, RVT, macros last
SYNTH_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
             $(ASAP7_LIB_DIR)/fakeram7_256x32.lib \
             $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
             $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib \
             $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

# BLOCKS=4 takes the four-block core through synthesis, the layout and the proofs
BLOCKS ?= 2
SYNTH_FLIST ?= rtl/smg_core$(if $(filter 4,$(BLOCKS)),_b4).f
SYNTH_TOP ?= smg_core
SYNTH_MEM_BITS ?=
# extra path report: cell or port patterns at either end, either may be empty
SYNTH_FROM ?=
SYNTH_TO ?=

synth_env = SYNTH_OUT=$(abspath $(SYNTH_DIR)) \
            SYNTH_TOP=$(SYNTH_TOP) \
            SYNTH_FLIST=$(abspath $(SYNTH_FLIST)) \
            SYNTH_SDC=$(abspath syn/smg_core.sdc) \
            SYNTH_LIBS="$(SYNTH_LIBS)" \
            SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
            SYNTH_TIE_HIGH="TIEHIx1_ASAP7_75t_R H" \
            SYNTH_TIE_LOW="TIELOx1_ASAP7_75t_R L" \
            SYNTH_DEFINES=SMG_ASAP7_MACROS \
            SYNTH_THREADS=$(NPROC) \
            SYNTH_MEM_BITS=$(SYNTH_MEM_BITS) \
            SYNTH_FROM="$(SYNTH_FROM)" \
            SYNTH_TO="$(SYNTH_TO)"

.PHONY: synth synth-unit pnr

synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	$(synth_env) $(GATESYN) tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1; rc=$$?; \
	echo "synthesis took $$(( $$(date +%s) - start )) s" | tee -a $(SYNTH_DIR)/synth.log; \
	grep -E "FLOW-04[0-2]" $(SYNTH_DIR)/synth.log; \
	test $$rc -eq 0 || { grep ERROR $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -v "^#" $(SYNTH_DIR)/results.rpt
	@cat $(SYNTH_DIR)/units.rpt

# one module alone, e.g. make synth-unit SYNTH_TOP=smg_cblock NPROC=2, results in
# $(BUILD_DIR)/synth_<top>; paths.rpt holds the paths of SYNTH_FROM and SYNTH_TO and
# the worst paths between registers
synth-unit:
	@$(MAKE) --no-print-directory synth SYNTH_DIR=$(BUILD_DIR)/synth_$(SYNTH_TOP)
	@head -12 $(BUILD_DIR)/synth_$(SYNTH_TOP)/paths.rpt

# layout of the whole core from syn/config.mk and syn/smg_core.sdc
PNR_CORES ?= 4
PNR_BLOCKS ?= smg_core

# PNR_REUSE=1 runs sign-off and the proofs again on a finished layout; EQ_BUDGET, EQ_THREADS and
# EQ_PARALLEL set the equivalence jobs
PNR_REUSE ?= 0
EQ_BUDGET ?= 1800
EQ_THREADS ?= 2
EQ_PARALLEL ?= 3

pnr_blocks = status=0; for block in $(1); do \
	  FLOW_HOME=$(FLOW_HOME) SMG_BLOCKS=$(BLOCKS) PNR_CORES=$(PNR_CORES) PNR_REUSE=$(PNR_REUSE) EQ_BUDGET=$(EQ_BUDGET) \
	    EQ_THREADS=$(EQ_THREADS) EQ_PARALLEL=$(EQ_PARALLEL) bash tools/pnr_block.sh $$block \
	    $(abspath $(PNR_DIR))/$$block $(abspath syn/config.mk) "$(LAYPNR)" || status=1; \
	done; exit $$status

pnr:
	@$(call pnr_blocks,$(PNR_BLOCKS))

.DEFAULT_GOAL := $(synth_default_goal)
