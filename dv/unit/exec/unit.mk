# compute blocks and address units: every ALU and shifter operation, bypass and hold of both
# blocks, and address generation of J and K, each against a sequential model of the
# instruction set under random stalls, kills, faults and loads whose data arrive late in E4

EXEC_UNIT_DIR := dv/unit/exec
EXEC_BUILD := $(BUILD_DIR)/exec
EXEC_PKGS := -Irtl rtl/smg_pkg.sv rtl/smg_exec_pkg.sv
EXEC_CORE := $(EXEC_PKGS) rtl/smg_bypass.sv rtl/smg_exec_regfile.sv
EXEC_CB_SOURCES := $(EXEC_CORE) rtl/smg_mac_pkg.sv rtl/smg_alu.sv rtl/smg_shifter.sv \
  rtl/smg_fma_half.sv rtl/smg_fma_lane.sv rtl/smg_imac.sv rtl/smg_mac_unit.sv rtl/smg_cblock.sv \
  $(EXEC_UNIT_DIR)/tb_cblock.sv
EXEC_AGU_SOURCES := $(EXEC_CORE) rtl/smg_addr_calc.sv rtl/smg_addr_unit.sv $(EXEC_UNIT_DIR)/tb_agu.sv

VERILATOR ?= verilator
EXEC_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
  --x-assign unique --x-initial unique

TESTS += test-exec-cblock test-exec-agu

.PHONY: test-exec test-exec-cblock test-exec-agu test-exec-verilator
test-exec: test-exec-cblock test-exec-agu test-exec-verilator

test-exec-cblock:
	$(call sim_run,$(EXEC_CB_SOURCES),tb_cblock,$(SEED))
	$(call sim_run_rand,$(EXEC_CB_SOURCES) -GFPU_EN=0,tb_cblock,$(SEED))

test-exec-agu:
	$(call sim_run,$(EXEC_AGU_SOURCES),tb_agu,$(SEED))
	$(call sim_run_rand,$(EXEC_AGU_SOURCES),tb_agu,$(SEED))

# the same testbenches built by Verilator, unreset state random
exec_vl_run = mkdir -p $(EXEC_BUILD)/vl && \
  $(VERILATOR) $(EXEC_VL_FLAGS) $(1) --top-module $(2) -Mdir $(EXEC_BUILD)/vl/$(2) -o sim \
    > $(EXEC_BUILD)/vl/$(2).build.log && \
  $(EXEC_BUILD)/vl/$(2)/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED)

test-exec-verilator:
	$(call exec_vl_run,$(EXEC_CB_SOURCES),tb_cblock)
	$(call exec_vl_run,$(EXEC_AGU_SOURCES),tb_agu)
