# reference model, encoder, generator and kernels; test-model runs their own tests

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -std=c11 -Wall -Wextra
SVDPI_INC ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

MODEL_SRC := $(MODEL_DIR)/smg_model.c $(MODEL_DIR)/smg_model_fp.c $(MODEL_DIR)/smg_model_half.c $(MODEL_DIR)/smg_model_ecc.c $(MODEL_DIR)/smg_model_dcache.c $(MODEL_DIR)/smg_enc.c \
  $(MODEL_DIR)/smg_gen.c $(MODEL_DIR)/kernels/fir_fp32.c $(MODEL_DIR)/kernels/fir_q15.c \
  $(MODEL_DIR)/kernels/fft256.c
MODEL_DPI_SRC := $(MODEL_SRC) $(MODEL_DIR)/smg_dpi.c
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h)

TESTS += test-model test-model-dcache

.PHONY: test-model test-model-dcache

$(MODEL_BUILD)/test_model: $(MODEL_DPI_SRC) $(MODEL_DIR)/tests/test_model.c $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -I$(SVDPI_INC) -o $@ $(MODEL_DPI_SRC) $(MODEL_DIR)/tests/test_model.c -lm

$(MODEL_BUILD)/fp32_vectors.txt: $(MODEL_DIR)/tests/gen_fp_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) $< 3000 > $@.tmp && mv $@.tmp $@

test-model: $(MODEL_BUILD)/test_model $(MODEL_BUILD)/fp32_vectors.txt
	$(MODEL_BUILD)/test_model $(MODEL_BUILD)/fp32_vectors.txt $(MODEL_BUILD)
	$(PYTHON) $(MODEL_DIR)/tests/check_fir.py $(MODEL_BUILD)/fir_fp32.txt $(MODEL_BUILD)/fir_q15.txt
	$(PYTHON) $(MODEL_DIR)/tests/check_fft.py $(MODEL_BUILD)/fft256.txt

# the data cache against hand-worked cases
$(MODEL_BUILD)/test_dcache: $(MODEL_DPI_SRC) $(MODEL_DIR)/tests/test_dcache.c $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -I$(SVDPI_INC) -o $@ $(MODEL_DPI_SRC) $(MODEL_DIR)/tests/test_dcache.c -lm

test-model-dcache: $(MODEL_BUILD)/test_dcache
	$(MODEL_BUILD)/test_dcache
