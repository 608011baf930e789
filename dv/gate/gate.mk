# Gate-level checks of the layout build

GATE_DIR = $(BUILD)/gate
GATE_SYN_DIR = $(GATE_DIR)/syn/layout
GATE_PARAMS := $(shell grep '^-G' rtl/tcb_layout.f)
GATE_SYN_JOBS ?= 2
PYTHON ?= python3
IVERILOG ?= iverilog
VVP ?= vvp

GATE_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_STDCELL)/*RVT*.v) $(GATE_STDCELL)/empty.v
GATE_MACRO_MODELS := rtl/sim/fakeregfile_64x64.v rtl/sim/fakeregfile_128x64.v
GATE_RULES := dv/gate/gate_rules.tsv
GATE_SEED ?= 1
GATE_RANDOM_CYCLES ?= 200

GATE_UNITS := ingress wr_tracker qos_arb progress atomic rd_tracker rd_return \
  order conflict_cam snoop line_buffer fabric_if csr

.PHONY: gate-netlists gate-x $(addprefix gate-x-,$(GATE_UNITS)) gate-test

# X check of one unit netlist, from a testbench generated from its ports.
# Arguments: unit, netlist, module name, file prefix for the outputs, and the
# netlists of any hardened blocks that the unit netlist instantiates.
define gate_x_check
@test -n "$(FLOW_HOME)" || (echo "gate: FLOW_HOME is not set"; exit 1)
@test -f $(2) || (echo "gate: no netlist $(2)"; exit 1)
$(if $(5),@for netlist in $(5); do test -f $$netlist || { echo "gate: no netlist $$netlist"; exit 1; }; done)
@echo "gate: tcb_$(1) from $(2)$(if $(5), with $(5))"
$(PYTHON) dv/gate/gate_tb.py $(2) --unit $(1) --top '$(3)' --rules $(GATE_RULES) \
  --random-cycles $(GATE_RANDOM_CYCLES) --output $(4).tb.v
$(IVERILOG) -g2012 -o $(4).vvp $(4).tb.v $(2) $(5) $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) \
  >$(4).compile.log 2>&1 || (grep -v '^.*: sorry: ifnone' $(4).compile.log | tail -20; exit 1)
$(VVP) -n $(4).vvp +seed=$(GATE_SEED) >$(4).log 2>&1 || true
@grep '^gate:' $(4).log || tail -20 $(4).log
@grep -q '^gate: tcb_$(1) PASS$$' $(4).log
endef

# X check of a unit's RTL in Icarus, with the testbench and rules of its netlist.
# Yosys writes the unit's ports at the layout size, and the testbench sets the
# layout parameters that the unit declares, which tcb_iocb passes on unchanged.
GATE_RTL_DIR = $(GATE_DIR)/x_rtl

.PHONY: $(addprefix gate-x-rtl-,$(GATE_UNITS))

$(addprefix gate-x-rtl-,$(GATE_UNITS)): gate-x-rtl-%:
	@mkdir -p $(GATE_RTL_DIR)
	@params="$$(for p in $(GATE_PARAMS:-G%=%); do \
	  grep -Eq "parameter +$${p%%=*}\b" rtl/tcb_$*.v && echo $$p; done)"; \
	echo "gate: tcb_$* RTL with" $$params; \
	$(YOSYS) -q -l $(GATE_RTL_DIR)/tcb_$*.ports.log -p "$(foreach lib,$(SYN_RAM_LIBS),read_liberty -lib $(lib);) \
	  read_slang -I rtl $(SYN_SRCS) \
	  $$(for p in $$params; do printf -- '-G %s ' $$p; done) --top tcb_$*; \
	  hierarchy -top tcb_$*; blackbox tcb_$*; \
	  write_verilog -blackboxes $(GATE_RTL_DIR)/tcb_$*.ports.v" && \
	$(PYTHON) dv/gate/gate_tb.py $(GATE_RTL_DIR)/tcb_$*.ports.v --unit $* --rules $(GATE_RULES) \
	  --random-cycles $(GATE_RANDOM_CYCLES) $$(for p in $$params; do printf -- '--parameter %s ' $$p; done) \
	  --output $(GATE_RTL_DIR)/tcb_$*.tb.v
	$(IVERILOG) -g2012 -Irtl -s tb_gate -o $(GATE_RTL_DIR)/tcb_$*.vvp $(GATE_RTL_DIR)/tcb_$*.tb.v \
	  $(SYN_SRCS) $(GATE_MACRO_MODELS) >$(GATE_RTL_DIR)/tcb_$*.compile.log 2>&1 \
	  || (tail -20 $(GATE_RTL_DIR)/tcb_$*.compile.log; exit 1)
	$(VVP) -n $(GATE_RTL_DIR)/tcb_$*.vvp +seed=$(GATE_SEED) >$(GATE_RTL_DIR)/tcb_$*.log 2>&1 || true
	@grep '^gate:' $(GATE_RTL_DIR)/tcb_$*.log || tail -20 $(GATE_RTL_DIR)/tcb_$*.log
	@grep -q '^gate: tcb_$* PASS$$' $(GATE_RTL_DIR)/tcb_$*.log

# Map the layout build with the synthesis flow, one netlist per unit
gate-netlists: $(GATE_SYN_DIR)/netlists.done

$(GATE_SYN_DIR)/netlists.done: $(SYN_SRCS) syn/unit_timing.tcl
	$(MAKE) --no-print-directory BUILD=$(GATE_DIR) SYN_JOBS=$(GATE_SYN_JOBS) \
	  SYN_SIZE=layout $@

# X check of every unit netlist of the layout synthesis, before placement
gate-x: $(addprefix gate-x-,$(GATE_UNITS))
	@echo "gate-x: every unit clean"

$(addprefix gate-x-,$(GATE_UNITS)): gate-x-%: $(GATE_SYN_DIR)/netlists.done
	@mkdir -p $(GATE_DIR)/x
	$(call gate_x_check,$*,$(GATE_SYN_DIR)/u_$*.v,tcb_$*$$tcb_iocb.u_$*,$(GATE_DIR)/x/tcb_$*)

# Unit netlists under the C++ harness. Yosys reads the cell functions from
# the Liberty files and flattens each unit netlist, because Verilator cannot
# read the user-defined primitives of the platform's flop models. The top's
# own logic (output gating with rst_n) stays in RTL around the unit netlists.
# Units named in GATE_RTL_UNITS stay in RTL as well, to keep the build within
# the memory of a smaller machine. Bound checkers cannot bind into a netlist,
# so the build has none.
GATE_RTL_UNITS ?=
GATE_NET_UNITS = $(filter-out $(GATE_RTL_UNITS),$(GATE_UNITS))
gate_space := $() $()
GATE_TB_DIR = $(GATE_DIR)/tb$(subst $(gate_space),,$(addprefix _,$(GATE_RTL_UNITS)))
GATE_FLAT_DIR = $(GATE_DIR)/flat
GATE_LIBS = $(SYN_CELL_LIBS:%=$(GATE_DIR)/syn/lib/asap7sc7p5t_%.lib)
GATE_TESTS ?= random_writes random_reads atomic_ops snoop_bound reset_all_busy error_mid_stream
GATE_SECONDS ?= 7200
GATE_RESET_SEED ?=
GATE_TB_RTL = $(filter-out $(GATE_NET_UNITS:%=rtl/tcb_%.v),$(TB_RTL))

GATE_VFLAGS := --cc --exe --build -Wno-fatal -Wno-PINNOTFOUND -j $(JOBS) -O2 \
  --x-assign unique --x-initial unique --top-module tcb_iocb -Irtl $(GATE_PARAMS) \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
  -CFLAGS -I$(abspath include) -CFLAGS -I$(abspath $(TB_DIR)) \
  -CFLAGS -DTB_NUM_WT=32 -CFLAGS -DTB_NUM_RT=32

# Decompress a cell library for the flattening, also without a synthesis run
$(GATE_DIR)/syn/lib/%.lib:
	@mkdir -p $(@D)
	gzip -dcf $(wildcard $(PLATFORM_DIR)/lib/NLDM/$*.lib*) >$@

# Flatten a netlist with the cell functions: netlist, module, output
define gate_flatten
TMPDIR=/tmp $(YOSYS) -q -l $(3).log -p "\
  $(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
  $(foreach lib,$(SYN_RAM_LIBS),read_liberty -lib $(lib);) \
  read_verilog -lib $(GATE_STDCELL)/empty.v; \
  read_verilog $(1); \
  hierarchy -check -top $(subst $$,\$$,$(2)); \
  $(if $(filter $(notdir $(basename $(3))),$(2)),,rename $(subst $$,\$$,$(2)) $(notdir $(basename $(3)));) \
  setattr -mod -unset keep_hierarchy; \
  flatten; \
  opt_clean -purge; \
  write_verilog -noattr $(3)"
endef

$(GATE_FLAT_DIR)/tcb_%.v: $(GATE_SYN_DIR)/netlists.done
	@mkdir -p $(@D)
	@echo "gate-test: flatten tcb_$*"
	$(call gate_flatten,$(GATE_SYN_DIR)/u_$*.v,tcb_$*$$tcb_iocb.u_$*,$@)

$(GATE_TB_DIR)/Vtb_gate: $(GATE_NET_UNITS:%=$(GATE_FLAT_DIR)/tcb_%.v) $(GATE_TB_RTL) \
    $(TB_COMMON) $(TB_DIR)/dut_verilated.cpp $(TB_HEADERS)
	@mkdir -p $(@D)
	@echo "gate-test: verilator, netlists of $(words $(GATE_NET_UNITS)) units$(if $(GATE_RTL_UNITS), and RTL of $(GATE_RTL_UNITS))"
	$(VERILATOR) $(GATE_VFLAGS) --Mdir $(GATE_TB_DIR)/obj -o Vtb_gate $(TB_RTL_OPTS) $(GATE_TB_RTL) \
	  $(GATE_NET_UNITS:%=$(GATE_FLAT_DIR)/tcb_%.v) $(TB_CSOURCES) \
	  >$(GATE_TB_DIR)/build.log 2>&1 || (tail -40 $(GATE_TB_DIR)/build.log; exit 1)
	@cp $(GATE_TB_DIR)/obj/Vtb_gate $@

# Run the tests with their list's plusargs from random register values
gate-test: $(GATE_TB_DIR)/Vtb_gate
	@echo "gate-test: $$(date -u '+%Y-%m-%d %H:%M UTC'), $(words $(GATE_TESTS)) tests, \
	  netlists of $(words $(GATE_NET_UNITS)) units$(if $(GATE_RTL_UNITS), and RTL of $(GATE_RTL_UNITS))" \
	  | tee $(GATE_TB_DIR)/summary.txt
	@failed=0; for test in $(GATE_TESTS); do \
	  plusargs=$$(sed -e 's/#.*//' dv/tests/top_tests.txt | awk -v t=$$test '$$1 == t { $$1 = ""; print }'); \
	  seed=$(or $(GATE_RESET_SEED),$$(shuf -i 1-2147483646 -n 1)); \
	  echo "gate-test: $$test$$plusargs, reset seed $$seed"; \
	  start=$$(date +%s); \
	  $(GATE_TB_DIR)/Vtb_gate +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$test \
	    $$plusargs +seconds=$(GATE_SECONDS) >$(GATE_TB_DIR)/$$test.log 2>&1; \
	  status=$$?; \
	  result=$$(grep "^$$test: " $(GATE_TB_DIR)/$$test.log | tail -1); \
	  if [ $$status -ne 0 ] || ! echo "$$result" | grep -q ": PASS$$"; then \
	    failed=$$((failed + 1)); test -n "$$result" || result="$$test: FAIL without a result line"; \
	  fi; \
	  echo "$$result, exit $$status, reset seed $$seed, $$(( $$(date +%s) - start )) s" \
	    | tee -a $(GATE_TB_DIR)/summary.txt; \
	done; \
	echo "gate-test: $$failed of $(words $(GATE_TESTS)) failed" | tee -a $(GATE_TB_DIR)/summary.txt; \
	test $$failed -eq 0

# Unit testbench on a unit netlist at the layout size: U=<unit>, with the routed
# netlist by default, or GATE_NETLIST=<file> and GATE_MODULE=<module>. The
# unit's RTL and every bound checker are left out. The line buffer and fabric
# interface benches run at one size through a wrapper.
GATE_NETLIST ?= $(BUILD)/pnr/results/asap7/$(U)/base/6_final.v
GATE_MODULE ?= tcb_$(U)
GATE_UNIT_DIR = $(GATE_DIR)/unit_tb/$(U)/$(notdir $(basename $(GATE_NETLIST)))
GATE_UNIT_TOP_snoop := tb_snoop -GNUM_WT=32 -GNUM_RT=32
GATE_UNIT_TOP_atomic := tb_atomic -GNUM_WT=32
GATE_UNIT_TOP_line_buffer := tb_gate_bench +define+GATE_BENCH=tb_line_buffer_bench \
  -GNUM=32 -GCYCLES=40000 -GNAME='"line_buffer[32]"' dv/gate/tb_gate_bench.sv
GATE_UNIT_TOP_fabric_if := tb_gate_bench +define+GATE_BENCH=tb_fabric_if_bench \
  -GNUM=32 -GCYCLES=60000 -GNAME='"fabric_if[32]"' dv/gate/tb_gate_bench.sv

.PHONY: gate-unit-tb gate-x-netlist

# X check of the same netlist with the shared testbench
gate-x-netlist: $(GATE_NETLIST)
	@test -n "$(U)" || (echo "usage: make gate-x-netlist U=<unit> [GATE_NETLIST=<file>]"; exit 2)
	@mkdir -p $(GATE_UNIT_DIR)
	$(call gate_x_check,$(U),$(GATE_NETLIST),$(GATE_MODULE),$(GATE_UNIT_DIR)/x)

gate-unit-tb: $(GATE_UNIT_DIR)/tcb_$(U).v
	@test -n "$(GATE_UNIT_TOP_$(U))" || (echo "gate-unit-tb: no netlist run for U=$(U)"; exit 2)
	$(VERILATOR) --binary --timing -j $(JOBS) -Wno-fatal -Wno-PINNOTFOUND -Irtl -CFLAGS $(COPT) \
	  $(filter-out rtl/tcb_$(U).v rtl/checkers/%,$(shell cat dv/unit/$(U)/files.f)) \
	  $(GATE_UNIT_DIR)/tcb_$(U).v $(GATE_STDCELL)/empty.v --top-module $(GATE_UNIT_TOP_$(U)) \
	  --Mdir $(GATE_UNIT_DIR)/obj -o tb_gate >$(GATE_UNIT_DIR)/build.log 2>&1 \
	  || (tail -30 $(GATE_UNIT_DIR)/build.log; exit 1)
	$(GATE_UNIT_DIR)/obj/tb_gate +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  >$(GATE_UNIT_DIR)/run.log 2>&1; status=$$?; tail -5 $(GATE_UNIT_DIR)/run.log; \
	  echo "gate-unit-tb: tcb_$(U) $$(test $$status -eq 0 && echo PASS || echo FAIL), exit $$status"; \
	  test $$status -eq 0

# Flatten the netlist with the cell functions of the Liberty files
$(GATE_UNIT_DIR)/tcb_$(U).v: $(GATE_NETLIST) $(GATE_LIBS)
	@test -n "$(U)" || (echo "usage: make gate-unit-tb U=<unit>"; exit 2)
	@mkdir -p $(@D)
	@echo "gate-unit-tb: flatten tcb_$(U) from $(GATE_NETLIST)"
	$(call gate_flatten,$(GATE_NETLIST),$(GATE_MODULE),$@)
