# the core on ASAP7
export PLATFORM    = asap7
export DESIGN_NAME ?= smg_core
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(DESIGN_DIR)/../rtl/,$(filter %.sv,$(file < $(DESIGN_DIR)/../rtl/smg_files.f)))
export VERILOG_INCLUDE_DIRS = $(DESIGN_DIR)/../rtl
export VERILOG_DEFINES = -D SMG_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(DESIGN_DIR)/smg_core.sdc

# slow corner for synthesis and sign-off, fast corner for hold
export CORNER  = WC
export CORNERS = WC BC

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the macros come without layout, so their cells are left out of the GDS merge
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION ?= 45

# the whole core, at the memory depths given here and all logic at full size
SMG_HB_ROWS ?= 256
SMG_PTCM_ROWS ?= 256
SMG_ICACHE_SETS ?= 128
SMG_BLOCKS ?= 2
ifeq ($(DESIGN_NAME),smg_core)
  export VERILOG_TOP_PARAMS = HB_ROWS $(SMG_HB_ROWS) PTCM_ROWS $(SMG_PTCM_ROWS) ICACHE_SETS $(SMG_ICACHE_SETS) \
    BLOCKS $(SMG_BLOCKS)
  export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macro_place.tcl
  # at 40% and the default density a quarter of the die was over the routing capacity
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY = 0.45
  # The four-block core at 0.45 left 6.2% of the die over the routing capacity after the clock tree's
  # repair, and the detours missed setup by 320 ps, so its cells are spread further.
  ifeq ($(SMG_BLOCKS),4)
    export PLACE_DENSITY = 0.40
  endif
  # The load bypass from the load-store unit into the FP lanes met setup on the global routes but
  # missed by 66 ps once routed and extracted, so the setup repairs aim 50 ps past zero.
  export SETUP_SLACK_MARGIN = 50
  # Short paths from the issue registers into the address units' E1 registers missed hold at BC
  # by up to 18 ps once routed, where the clock tree reached the address unit 50 ps later than
  # the dispatch unit, so the hold repairs aim 30 ps past zero.
  export HOLD_SLACK_MARGIN = 30
  # the units keep their hierarchy from synthesis to the routed netlist, which is proved
  # equal to the RTL one module at a time
  # the fetch unit is proved by its parts, whose unreset arrays kept its proof from an answer
  # The error-correction registers are kept too: flattened into the core, the register of ECCCTL.EN
  # reached the kept units behind gates that the equivalence tool's rule against pulses on unit
  # pins would not accept, though the core was equal to its RTL with that rule off.
  export SYNTH_KEEP_MODULES = smg_fetch smg_btb smg_ras smg_loop_ctrl smg_fetch_align \
    smg_imem smg_decode smg_dispatch smg_sequencer \
    smg_cblock smg_alu smg_shifter smg_mac_unit smg_fma_lane smg_imac smg_addr_unit smg_lsu smg_dcache \
    smg_dmem smg_dma_slave smg_axi_master smg_commit smg_intc smg_perf_counters smg_debug \
    smg_ecc_ctrl
  export SYNTH_OPT_HIER = 0
  export OPENROAD_HIERARCHICAL = 1
endif
