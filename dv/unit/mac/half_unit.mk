# half-precision datapath against the reference model's FP16 and BF16 lanes over DPI

HALF_UNIT_BUILD := $(BUILD_DIR)/fma_half
HALF_UNIT_SOURCES := -Irtl -Idv/model rtl/smg_pkg.sv rtl/smg_mac_pkg.sv rtl/smg_fma_half.sv \
  dv/unit/mac/tb_fma_half.sv dv/model/smg_model_fp.c dv/model/smg_model_half.c \
  dv/unit/mac/tb_fma_half_dpi.c
HALF_UNIT_VECTORS ?= 200000

TESTS += test-fma-half

.PHONY: test-fma-half
test-fma-half:
	mkdir -p $(HALF_UNIT_BUILD)
	$(call sim_run,$(HALF_UNIT_SOURCES) +vectors=$(HALF_UNIT_VECTORS),tb_fma_half,$(SEED)) \
	  > $(HALF_UNIT_BUILD)/sim.log 2>&1 || { tail -40 $(HALF_UNIT_BUILD)/sim.log; exit 1; }
	tail -3 $(HALF_UNIT_BUILD)/sim.log

# the same for a Verilator build, which compiles the C files in its own folder
HALF_UNIT_VL_SOURCES := -Irtl rtl/smg_pkg.sv rtl/smg_mac_pkg.sv rtl/smg_fma_half.sv \
  dv/unit/mac/tb_fma_half.sv $(abspath dv/model/smg_model_fp.c dv/model/smg_model_half.c \
  dv/unit/mac/tb_fma_half_dpi.c) -CFLAGS -I$(abspath dv/model)
