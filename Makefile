# Turnings-IOCB build and test

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
SEED ?= 1
JOBS ?= 2

BUILDS := release layout formal
CHECKERS := $(sort $(wildcard rtl/checkers/*.sv))
MODELS := $(sort $(wildcard dv/murphi/*.m))

VFLAGS := --binary --assert --timing -j $(JOBS) -Wno-fatal -Irtl -CFLAGS -O1

.PHONY: all lint test elab model unit clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall --top-module tcb_iocb -f rtl/tcb_$$b.f; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q --top tcb_iocb -f rtl/tcb_$$b.f $(CHECKERS); \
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

unit:
	@test -n "$(U)" || (echo "usage: make unit U=<unit> [F=files.f]"; exit 2)
	@mkdir -p $(UNIT_DIR)
	$(VERILATOR) $(VFLAGS) --top-module tb_$(U) -f dv/unit/$(U)/$(F) \
	  --Mdir $(UNIT_DIR) -o tb_$(U) >$(UNIT_DIR).build.log 2>&1 \
	  || (tail -30 $(UNIT_DIR).build.log; exit 1)
	$(UNIT_DIR)/tb_$(U) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Unit and top-level tests; known issues are reported without failing
test:
	python3 dv/run_tests.py --build $(BUILD)

-include dv/tb/tb.mk

# Protocol models, outside CI
model:
	@set -e; mkdir -p $(BUILD)/model; for m in $(MODELS); do \
	  n=$$(basename $$m .m); \
	  echo "model: $$n"; \
	  $(RUMUR) --output $(BUILD)/model/$$n.c $$m; \
	  cc -O2 -mcx16 -pthread -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread; \
	  $(BUILD)/model/$$n | tee $(BUILD)/model/$$n.log | tail -12; \
	  grep -q "No error found" $(BUILD)/model/$$n.log; \
	done

clean:
	rm -rf $(BUILD)
