# Unit layout with the OpenROAD flow

PNR_UNITS := ingress wr_tracker qos_arb progress atomic rd_tracker rd_return \
  order conflict_cam snoop line_buffer fabric_if csr
PNR_DIR = $(abspath $(BUILD)/pnr)
NUM_CORES ?= $(shell nproc)
IVERILOG ?= iverilog
VVP ?= vvp
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Units laid out with a hardened block, which is placed as a macro at each of
# its instances. PNR_BLOCK names the block of PNR_UNIT, and an empty PNR_BLOCK
# lays that unit out flat.
PNR_BLOCK_order = tcb_order_stream
ifneq ($(PNR_UNIT),)
ifneq ($(origin PNR_BLOCK),undefined)
PNR_BLOCK_$(PNR_UNIT) = $(PNR_BLOCK)
endif
endif
PNR_BLOCK_RESULTS = $(PNR_DIR)/results/asap7/$*_$(PNR_BLOCK_$*)/base
PNR_BLOCK_NETLIST = $(if $(PNR_BLOCK_$*),$(PNR_BLOCK_RESULTS)/6_final.v)

# A unit without a block is laid out from its netlist of the layout synthesis,
# the netlist that make budgets timed against the port budgets. The flow's own
# synthesis maps without the port delays, and its CSR block netlist has 136 ps
# less slack against the budgets before placement. A unit with a block keeps
# the flow's synthesis, which reads the block's ports.
PNR_NETLIST = $(if $(PNR_BLOCK_$*),,$(PNR_DIR)/netlists/tcb_$*.v)

# Copy the unit's netlist with its module named as the unit
PNR_NETLIST_COPY = sed '1,/^module/ s/^module \\\(tcb_[a-z0-9_]*\)\$$[^ ]* /module \1 /' \
  $(BUDGET_DIR)/u_$*.v >$(PNR_NETLIST) && grep -q '^module tcb_$* ' $(PNR_NETLIST) \
  || (echo "pnr: no netlist of tcb_$* in $(BUDGET_DIR)"; exit 1)

# Give ABC a short TMPDIR, because it can hang on a long one
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_DIR) \
  PNR_UNIT=$* NUM_CORES=$(NUM_CORES) $(if $(PNR_BLOCK_$*),PNR_BLOCK=$(PNR_BLOCK_$*)) \
  $(if $(PNR_NETLIST),SYNTH_NETLIST_FILES=$(PNR_NETLIST))
PNR_BLOCK_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/$(PNR_BLOCK_$*)/config.mk WORK_HOME=$(PNR_DIR) \
  PNR_UNIT=$* NUM_CORES=$(NUM_CORES)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-gate-,$(PNR_UNITS)) \
  $(addprefix pnr-sim-,$(PNR_UNITS)) $(addprefix pnr-block-,$(PNR_UNITS))

# One unit with PNR_UNIT=<unit>, otherwise every unit in turn. Every unit is
# laid out and checked even after one fails, and the target fails at the end
# when any unit failed.
pnr:
	@failed=""; for u in $(or $(PNR_UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-gate-$$u || failed="$$failed $$u"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: clean, $(or $(PNR_UNIT),every unit)"

# Run the stock flow to the final report, after the unit's block where it has
# one, then check its results
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || (echo "pnr: FLOW_HOME is not set"; exit 1)
	@test -n "$(PNR_UNIT)" -o -z "$(PNR_BLOCK)" || (echo "pnr: PNR_BLOCK needs PNR_UNIT"; exit 1)
	$(if $(PNR_BLOCK_$*),@$(MAKE) --no-print-directory pnr-block-$*)
	@mkdir -p $(PNR_DIR)/netlists
	$(if $(PNR_NETLIST),@$(MAKE) --no-print-directory $(BUDGET_DIR)/netlists.done SYN_SIZE=layout)
	$(if $(PNR_NETLIST),@$(PNR_NETLIST_COPY))
	@echo "pnr: flow tcb_$*, log in $(PNR_DIR)/tcb_$*.flow.log"
	@date +%s >$(PNR_DIR)/tcb_$*.start
	$(PNR_FLOW) finish >$(PNR_DIR)/tcb_$*.flow.log 2>&1 \
	  || (tail -30 $(PNR_DIR)/tcb_$*.flow.log; echo "pnr: flow tcb_$* failed"; exit 1)
	@echo "pnr: flow tcb_$* done in $$(( $$(date +%s) - $$(cat $(PNR_DIR)/tcb_$*.start) )) s"
	@echo "pnr: check tcb_$*"
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl RUN_LOG_NAME_STEM=7_check \
	  >$(PNR_DIR)/tcb_$*.check.log 2>&1 || true
	@grep '^check:' $(PNR_DIR)/tcb_$*.check.log || true
	@grep -q '^check: tcb_$* clean$$' $(PNR_DIR)/tcb_$*.check.log \
	  || (grep -E '^(Startpoint|Endpoint)|slack \(' $(PNR_DIR)/tcb_$*.check.log; exit 1)

# Check that every instance of the unit's block has the block's parameters,
# lay out and check the block, then write its abstract and its ports. The
# flow's BLOCKS setting reads the block's model as <block>_typ.lib, while a
# run with two corners writes <block>_WC.lib and <block>_BC.lib, so the WC
# model is copied to that name for the parent's synthesis.
$(addprefix pnr-block-,$(PNR_UNITS)): pnr-block-%:
	@test -n "$(PNR_BLOCK_$*)" || (echo "pnr: tcb_$* has no block"; exit 1)
	@test -f syn/pnr/$(PNR_BLOCK_$*)/config.mk || (echo "pnr: no syn/pnr/$(PNR_BLOCK_$*)/config.mk"; exit 1)
	@mkdir -p $(PNR_DIR)
	@echo "pnr: parameters of $(PNR_BLOCK_$*) in tcb_$*"
	$(PNR_BLOCK_FLOW) run-yosys RUN_YOSYS_ARGS="-c $(CURDIR)/syn/pnr/block_params.tcl" \
	  >$(PNR_DIR)/$(PNR_BLOCK_$*).params.log 2>&1 \
	  || (grep '^pnr:' $(PNR_DIR)/$(PNR_BLOCK_$*).params.log || tail -20 $(PNR_DIR)/$(PNR_BLOCK_$*).params.log; exit 1)
	@grep '^pnr:' $(PNR_DIR)/$(PNR_BLOCK_$*).params.log
	@echo "pnr: flow $(PNR_BLOCK_$*) of tcb_$*, log in $(PNR_DIR)/$(PNR_BLOCK_$*).flow.log"
	@date +%s >$(PNR_DIR)/$(PNR_BLOCK_$*).start
	$(PNR_BLOCK_FLOW) finish >$(PNR_DIR)/$(PNR_BLOCK_$*).flow.log 2>&1 \
	  || (tail -30 $(PNR_DIR)/$(PNR_BLOCK_$*).flow.log; echo "pnr: flow $(PNR_BLOCK_$*) failed"; exit 1)
	@echo "pnr: flow $(PNR_BLOCK_$*) done in $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$(PNR_BLOCK_$*).start) )) s"
	@echo "pnr: check $(PNR_BLOCK_$*)"
	$(PNR_BLOCK_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl RUN_LOG_NAME_STEM=7_check \
	  >$(PNR_DIR)/$(PNR_BLOCK_$*).check.log 2>&1 || true
	@grep '^check:' $(PNR_DIR)/$(PNR_BLOCK_$*).check.log || true
	@grep -q '^check: $(PNR_BLOCK_$*) clean$$' $(PNR_DIR)/$(PNR_BLOCK_$*).check.log \
	  || (grep -E '^(Startpoint|Endpoint)|slack \(' $(PNR_DIR)/$(PNR_BLOCK_$*).check.log; exit 1)
	@echo "pnr: abstract of $(PNR_BLOCK_$*)"
	@test $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK_$*).lef -nt $(PNR_BLOCK_RESULTS)/6_final.odb \
	  || $(PNR_BLOCK_FLOW) generate_abstract >>$(PNR_DIR)/$(PNR_BLOCK_$*).flow.log 2>&1 \
	  || (tail -30 $(PNR_DIR)/$(PNR_BLOCK_$*).flow.log; echo "pnr: abstract of $(PNR_BLOCK_$*) failed"; exit 1)
	@test $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK_$*)_typ.lib -nt $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK_$*)_WC.lib \
	  || cp $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK_$*)_WC.lib $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK_$*)_typ.lib
	@test $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK_$*)_ports.v -nt $(PNR_BLOCK_RESULTS)/6_final.v \
	  || $(YOSYS) -q -p "read_verilog -lib $(PNR_BLOCK_RESULTS)/6_final.v; \
	    write_verilog -blackboxes -noattr $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK_$*)_ports.v"

# Simulate the routed netlist from X with the unit's own netlist testbench where
# it has one, then with the shared gate-level testbench. A hardened block's
# routed netlist is compiled with the unit's.
$(addprefix pnr-gate-,$(PNR_UNITS)): pnr-gate-%: pnr-%
	@$(MAKE) --no-print-directory pnr-sim-$*

# The same checks on a routed netlist that is already there
$(addprefix pnr-sim-,$(PNR_UNITS)): pnr-sim-%:
	@rm -f $(PNR_DIR)/tcb_$*.unit_gate.log
	@if [ -f dv/gate/tb_gate_$*.v ]; then \
	  echo "pnr: netlist testbench of tcb_$*" && \
	  $(IVERILOG) -g2012 -Irtl -o $(PNR_DIR)/tcb_$*.unit_gate dv/gate/tb_gate_$*.v \
	    $(PNR_DIR)/results/asap7/$*/base/6_final.v $(PNR_BLOCK_NETLIST) $(PNR_CELL_MODELS) \
	    >$(PNR_DIR)/tcb_$*.unit_gate.compile.log 2>&1; \
	  $(VVP) -n $(PNR_DIR)/tcb_$*.unit_gate >$(PNR_DIR)/tcb_$*.unit_gate.log 2>&1; \
	  grep '^gate:' $(PNR_DIR)/tcb_$*.unit_gate.log; \
	fi
	$(call gate_x_check,$*,$(PNR_DIR)/results/asap7/$*/base/6_final.v,tcb_$*,$(PNR_DIR)/tcb_$*.gate,$(PNR_BLOCK_NETLIST))
	@test ! -f dv/gate/tb_gate_$*.v || grep -q '^gate: tcb_$* PASS$$' $(PNR_DIR)/tcb_$*.unit_gate.log
