# two-port RAM wrapper against a row model, in the shapes of a BTB way, the cache tags and a small array

RAM_UNIT_DIR := dv/unit/ram
RAM_SOURCES := -Irtl rtl/smg_ram_2p.sv $(RAM_UNIT_DIR)/tb_ram_2p.sv
RAM_SHAPES := btb tags small wide
RAM_SHAPE_btb := -GDEPTH=64 -GWIDTH=58
RAM_SHAPE_tags := -GDEPTH=128 -GWIDTH=76
RAM_SHAPE_small := -GDEPTH=16 -GWIDTH=8
# three columns and two rows of the 128-row macro
RAM_SHAPE_wide := -GDEPTH=256 -GWIDTH=130 -GMACRO_DEPTH=128

# the same shapes on the register-file macros, through the testbench's own models of them
RAM_MACRO_SOURCES := +define+SMG_ASAP7_MACROS $(RAM_SOURCES) dv/gate/fakeregfile_64x64.sv \
  dv/gate/fakeregfile_128x64.sv

TESTS += $(addprefix test-ram-2p-,$(RAM_SHAPES)) test-ram-2p-macros

# every shape on both builds, the target of the wrapper's mutants
.PHONY: test-ram $(addprefix test-ram-2p-,$(RAM_SHAPES)) test-ram-2p-macros
test-ram: $(addprefix test-ram-2p-,$(RAM_SHAPES)) test-ram-2p-macros

$(addprefix test-ram-2p-,$(RAM_SHAPES)): test-ram-2p-%:
	$(call sim_run,$(RAM_SOURCES) $(RAM_SHAPE_$*),tb_ram_2p,$(SEED))

test-ram-2p-macros:
	$(call sim_run,$(RAM_MACRO_SOURCES) $(RAM_SHAPE_btb),tb_ram_2p,$(SEED))
	$(call sim_run,$(RAM_MACRO_SOURCES) $(RAM_SHAPE_tags),tb_ram_2p,$(SEED))
	$(call sim_run,$(RAM_MACRO_SOURCES) $(RAM_SHAPE_small),tb_ram_2p,$(SEED))
	$(call sim_run,$(RAM_MACRO_SOURCES) $(RAM_SHAPE_wide),tb_ram_2p,$(SEED))
