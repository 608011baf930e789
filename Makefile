# Turnings-IOCB build and test

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
IVERILOG ?= iverilog
YOSYS ?= yosys
RUMUR ?= rumur
SEED ?= 1
NPROC := $(shell nproc)
JOBS ?= 2
TEST_JOBS ?= $(NPROC)

BUILDS := release layout formal
CHECKERS := $(sort $(wildcard rtl/checkers/*.sv))
RTL_SOURCES := $(shell sed -n 's/^\(rtl\/tcb_[a-z0-9_]*\.v\)$$/\1/p' rtl/tcb_sources.f)
MACRO_MODELS := $(sort $(wildcard rtl/sim/*.v))

COPT ?= -O1

# Build these unit testbenches at -O0 unless COPT is given. Each runs for seconds,
# while gcc at -O1 spent minutes on its testbench's initial process, a coroutine.
COPT_O0_UNITS := ingress
UNIT_COPT := $(if $(and $(filter $(U),$(COPT_O0_UNITS)),$(filter file,$(origin COPT))),-O0,$(COPT))

# Compile the cold code of a unit build without optimization, as Verilator's own
# makefile does. It holds the constructors and the registration of every coverage
# point, on which gcc at -O1 took longer than the 1,200 s build limit.
COPT_SLOW ?= -O0

# Compile every generated file on its own. Verilator otherwise joins them into one
# file per job, which gcc compiled more slowly and in nearly twice the memory.
VFLAGS := --binary --assert --timing -j $(JOBS) --output-groups 0 -Wno-fatal -Irtl \
  -MAKEFLAGS "OPT_FAST=$(UNIT_COPT) OPT_SLOW=$(COPT_SLOW) OPT_GLOBAL=$(UNIT_COPT)"

# Cache C++ objects with ccache when it is installed, by default in the build folder.
# Without this sloppiness ccache does not cache a compile that takes Verilator's
# precompiled header, which is nearly every compile of a build.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_SLOPPINESS

.PHONY: all lint test closure elab model model-snoop-pipe unit unit-build unit-run clean

all: lint test elab

# Lint every shipped build with Verilator and slang, and check that the RTL
# is Verilog-2005 with Icarus
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall --top-module tcb_iocb -f rtl/tcb_$$b.f; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q --top tcb_iocb -f rtl/tcb_$$b.f $(CHECKERS); \
	  echo "lint: icarus -g2005 $$b"; \
	  $(IVERILOG) -g2005 -Irtl -s tcb_iocb -o /dev/null \
	    $$(sed -n 's/^-G\(.*\)/-Ptcb_iocb.\1/p' rtl/tcb_$$b.f) $(MACRO_MODELS) $(RTL_SOURCES); \
	done
	@echo "lint: clean"

# Elaborate the release build in Yosys and check its netlist
elab:
	@mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab.log -c syn/elab.tcl
	@echo "elab: clean"

# Unit testbench: dv/unit/<unit>/files.f lists its sources, top is tb_<unit>
# F selects another file list of the unit, for example a small build
F ?= files.f
UNIT_DIR = $(BUILD)/unit/$(U)_$(basename $(F))

# PLUSARGS go to the unit run, for example +stop_on_fail to stop at the first failed check
PLUSARGS ?=
UNIT_RUN = $(UNIT_DIR)/tb_$(U) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(PLUSARGS)

unit: unit-build
	$(UNIT_RUN)

unit-run:
	$(UNIT_RUN)

unit-build:
	@test -n "$(U)" || (echo "usage: make unit U=<unit> [F=files.f]"; exit 2)
	@mkdir -p $(UNIT_DIR)
	$(VERILATOR) $(VFLAGS) --top-module tb_$(U) -f dv/unit/$(U)/$(F) \
	  --Mdir $(UNIT_DIR) -o tb_$(U) >$(UNIT_DIR).build.log 2>&1 \
	  || (tail -30 $(UNIT_DIR).build.log; exit 1)

# Unit and top-level tests; known issues are reported without failing
test:
	python3 dv/run_tests.py --build $(BUILD) --jobs $(TEST_JOBS)

# Every test on instrumented builds with the coverage report, then the mutant
# table, as CI runs them
closure:
	$(MAKE) --no-print-directory test COVERAGE=1 BUILD=$(BUILD)
	$(MAKE) --no-print-directory coverage BUILD=$(BUILD)
	$(MAKE) --no-print-directory mutants BUILD=$(BUILD)

-include dv/tb/tb.mk
-include dv/tb/regress.mk
-include dv/coverage/coverage.mk
-include syn/syn.mk
-include syn/pnr.mk
-include dv/gate/gate.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk

# Protocol models, outside CI. The fabric model runs at four sizes; a size
# drops the cover lines it cannot reach, because rumur fails on an unhit cover
MODEL_DIR = $(BUILD)/model
FABRIC_CUTS_1 :=
FABRIC_CUTS_2 := -e '/-- retries$$/d'
FABRIC_CUTS_3 := -e '/-- two lines$$/d' -e '/-- retries$$/d'
FABRIC_CUTS_4 := -e '/-- two lines$$/d'

model: $(addprefix model-fabric-,1 2 3 4) model-snoop-pipe
	@echo "model: every run clean"

model-fabric-%:
	@mkdir -p $(MODEL_DIR)
	sed -e 's/^  CONFIG: .*/  CONFIG: $*;/' $(FABRIC_CUTS_$*) dv/murphi/tcb_fabric.m > $(MODEL_DIR)/tcb_fabric_$*.m
	$(RUMUR) --threads 2 --deadlock-detection stuck --set-capacity 1073741824 \
	  --output $(MODEL_DIR)/tcb_fabric_$*.c $(MODEL_DIR)/tcb_fabric_$*.m
	cc -O2 -mcx16 -pthread -o $(MODEL_DIR)/tcb_fabric_$* $(MODEL_DIR)/tcb_fabric_$*.c -lpthread
	$(MODEL_DIR)/tcb_fabric_$* > $(MODEL_DIR)/tcb_fabric_$*.log 2>&1 || true
	@grep -A2 "State Space Explored" $(MODEL_DIR)/tcb_fabric_$*.log | tail -1
	@grep -q "No error found" $(MODEL_DIR)/tcb_fabric_$*.log || (tail -30 $(MODEL_DIR)/tcb_fabric_$*.log; exit 1)

model-snoop-pipe:
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --threads 2 --pack-state off --output $(MODEL_DIR)/tcb_snoop_pipe.c dv/murphi/tcb_snoop_pipe.m
	cc -O2 -mcx16 -pthread -o $(MODEL_DIR)/tcb_snoop_pipe $(MODEL_DIR)/tcb_snoop_pipe.c -lpthread
	$(MODEL_DIR)/tcb_snoop_pipe > $(MODEL_DIR)/tcb_snoop_pipe.log 2>&1 || true
	@grep -A2 "State Space Explored" $(MODEL_DIR)/tcb_snoop_pipe.log | tail -1
	@grep -q "No error found" $(MODEL_DIR)/tcb_snoop_pipe.log || (tail -30 $(MODEL_DIR)/tcb_snoop_pipe.log; exit 1)

clean:
	rm -rf $(BUILD)
