# Unit layout with the OpenROAD flow

PNR_UNITS := ingress wr_tracker qos_arb progress atomic rd_tracker rd_return \
  order conflict_cam snoop line_buffer fabric_if csr
PNR_DIR = $(abspath $(BUILD)/pnr)
NUM_CORES ?= 2
IVERILOG ?= iverilog
VVP ?= vvp
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Give ABC a short TMPDIR, because it can hang on a long one
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_DIR) \
  PNR_UNIT=$* NUM_CORES=$(NUM_CORES)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-gate-,$(PNR_UNITS)) \
  $(addprefix pnr-sim-,$(PNR_UNITS))

# One unit with PNR_UNIT=<unit>, otherwise every unit in turn
pnr: $(addprefix pnr-gate-,$(or $(PNR_UNIT),$(PNR_UNITS)))
	@echo "pnr: clean, $(or $(PNR_UNIT),every unit)"

# Run the stock flow to the final report, then check its results
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || (echo "pnr: FLOW_HOME is not set"; exit 1)
	@mkdir -p $(PNR_DIR)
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

# Simulate the routed netlist from X with the unit's own netlist testbench where
# it has one, then with the shared gate-level testbench
$(addprefix pnr-gate-,$(PNR_UNITS)): pnr-gate-%: pnr-%
	@$(MAKE) --no-print-directory pnr-sim-$*

# The same checks on a routed netlist that is already there
$(addprefix pnr-sim-,$(PNR_UNITS)): pnr-sim-%:
	@rm -f $(PNR_DIR)/tcb_$*.unit_gate.log
	@if [ -f dv/gate/tb_gate_$*.v ]; then \
	  echo "pnr: netlist testbench of tcb_$*" && \
	  $(IVERILOG) -g2012 -Irtl -o $(PNR_DIR)/tcb_$*.unit_gate dv/gate/tb_gate_$*.v \
	    $(PNR_DIR)/results/asap7/$*/base/6_final.v $(PNR_CELL_MODELS) \
	    >$(PNR_DIR)/tcb_$*.unit_gate.compile.log 2>&1; \
	  $(VVP) -n $(PNR_DIR)/tcb_$*.unit_gate >$(PNR_DIR)/tcb_$*.unit_gate.log 2>&1; \
	  grep '^gate:' $(PNR_DIR)/tcb_$*.unit_gate.log; \
	fi
	$(call gate_x_check,$*,$(PNR_DIR)/results/asap7/$*/base/6_final.v,tcb_$*,$(PNR_DIR)/tcb_$*.gate)
	@test ! -f dv/gate/tb_gate_$*.v || grep -q '^gate: tcb_$* PASS$$' $(PNR_DIR)/tcb_$*.unit_gate.log
