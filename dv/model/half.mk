# half-precision lane arithmetic of the reference model against FP16 and BF16 vectors

HALF_BUILD := $(BUILD_DIR)/model_half
HALF_SRC := $(sort $(MODEL_SRC) $(MODEL_DIR)/smg_model_half.c)

TESTS += test-model-half

.PHONY: test-model-half

$(HALF_BUILD)/test_half: $(HALF_SRC) $(MODEL_DIR)/tests/test_half.c $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(HALF_SRC) $(MODEL_DIR)/tests/test_half.c -lm

# the generator fails on an empty coverage bin or a disagreement between its references,
# so its output is kept only when it succeeds
$(HALF_BUILD)/half_vectors.txt: $(MODEL_DIR)/tests/gen_half_vectors.py $(MODEL_DIR)/tests/half_ref.py
	@mkdir -p $(@D)
	$(PYTHON) $< 5000 $(HALF_BUILD)/half_coverage.txt > $@.tmp
	mv $@.tmp $@

test-model-half: $(HALF_BUILD)/test_half $(HALF_BUILD)/half_vectors.txt
	$(HALF_BUILD)/test_half $(HALF_BUILD)/half_vectors.txt
