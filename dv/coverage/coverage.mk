# Coverage: instrumented test builds and the merged report

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE ?= 0
COV_DIR = $(BUILD)/coverage

# Instrument every test build and give each test run its own data file
ifeq ($(COVERAGE),1)
export COVERAGE
COV_VFLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
VFLAGS += $(COV_VFLAGS)

# Compile the top level's cold code without optimization. At -O1 gcc spent more than
# 25 minutes on the one function that registers its coverage points, at -O0 about two.
TB_COV_VFLAGS := $(COV_VFLAGS) -MAKEFLAGS OPT_SLOW=-O0
$(TB_OUT)/$(TB_TOP): dv/coverage/coverage.vlt

UNIT_RUN += +verilator+coverage+file+$(abspath $(COV_DIR))/unit_$(U)$(patsubst files%,%,$(basename $(F))).dat
unit unit-run: | $(COV_DIR)
endif

$(COV_DIR):
	@mkdir -p $@

.PHONY: coverage

# Merge the data files of the last make test COVERAGE=1 and check the figures
coverage:
	@test -d $(COV_DIR) || (echo "coverage: no $(COV_DIR), run make test COVERAGE=1 BUILD=$(BUILD) first"; exit 1)
	python3 dv/coverage/coverage.py --dir $(COV_DIR) --merge-tool $(VERILATOR_COVERAGE) \
	  --exclusions dv/coverage/exclusions.txt --min 90
