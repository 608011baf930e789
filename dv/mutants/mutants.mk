# Unit mutants

MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 900

.PHONY: mutants

# Run every row of the mutant table against its unit testbench
mutants:
	python3 dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
