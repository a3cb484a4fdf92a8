# mutants: the one-line faults of the units in enabled.txt, each against the test in its row

.PHONY: mutants
mutants:
	BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) bash dv/mutants/run.sh
