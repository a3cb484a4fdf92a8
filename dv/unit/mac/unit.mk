# MAC and FPU unit: binary32, FP16 and BF16 operations against softfloat and rational-reference
# vectors, 16-bit and complex MACs against the testbench's own model, under random freeze, wait,
# kill and fault patterns

MAC_UNIT_DIR := dv/unit/mac
MAC_BUILD := $(BUILD_DIR)/mac
MAC_SOURCES := -Irtl rtl/smg_pkg.sv rtl/smg_mac_pkg.sv rtl/smg_fma_half.sv rtl/smg_fma_lane.sv \
  rtl/smg_imac.sv rtl/smg_mac_unit.sv $(MAC_UNIT_DIR)/tb_mac_unit.sv

TESTS += test-mac

.PHONY: test-mac
test-mac:
	mkdir -p $(MAC_BUILD)
	$(PYTHON) $(MAC_UNIT_DIR)/gen_fp_vectors.py --seed $(SEED) --out $(MAC_BUILD)/fp_vectors.hex
	$(call sim_run,$(MAC_SOURCES) +FP_VECTORS=$(MAC_BUILD)/fp_vectors.hex,tb_mac_unit,$(SEED))
	$(call sim_run,$(MAC_SOURCES) -GFPU_EN=0,tb_mac_unit,$(SEED))
