# exact FP16, BF16 and binary32 reference, checked against softfloat before it feeds any vectors

TESTS += test-half-ref

.PHONY: test-half-ref
test-half-ref:
	$(PYTHON) dv/model/tests/check_half_ref.py --seed $(SEED)
