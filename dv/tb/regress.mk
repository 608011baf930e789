# Random-seed regression of the top-level tests, outside CI

SEEDS ?= 10
REGRESS_JOBS ?= $(shell nproc)
REGRESS_BASE ?=
REGRESS_ONLY ?=
REGRESS_SEEDS ?=

.PHONY: regress

# Run every randomized test of the list at SEEDS seeds drawn from REGRESS_BASE,
# or at the comma-separated REGRESS_SEEDS
regress: top-build
	python3 dv/regress.py --build $(BUILD) --seeds $(SEEDS) --jobs $(REGRESS_JOBS) \
	  $(if $(REGRESS_BASE),--base $(REGRESS_BASE)) $(if $(REGRESS_ONLY),--only '$(REGRESS_ONLY)') \
	  $(if $(REGRESS_SEEDS),--seed-list $(REGRESS_SEEDS))
