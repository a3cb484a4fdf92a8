# word encoder and decoder of the data-memory code against the testbench's own table of the code

ECC_UNIT_DIR := dv/unit/ecc
ECC_CODEC_SOURCES := -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_ecc_dec.sv \
  $(ECC_UNIT_DIR)/tb_ecc_codec.sv

TESTS += test-ecc-codec

.PHONY: test-ecc-codec
test-ecc-codec:
	$(call sim_run,$(ECC_CODEC_SOURCES),tb_ecc_codec,$(SEED))
