# Unit and whole-design timing estimates

BUILD ?= build
YOSYS ?= yosys
STA ?= sta
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

SYN_DIR := $(BUILD)/syn
SYN_PERIOD_PS := 2220

# Slow-corner RVT cells and the register file macro
SYN_CELL_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
  OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
SYN_LIBS := $(SYN_CELL_LIBS:%=$(SYN_DIR)/lib/asap7sc7p5t_%.lib)
SYN_SEQ_LIB := $(filter %_SEQ_RVT_SS_nldm_220123.lib,$(SYN_LIBS))
SYN_RAM_LIB := $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Units and their release parameters
SYN_UNITS := ingress order csr line_buffer fabric_if conflict_cam snoop wr_tracker
SYN_PARAMS_ingress := -GNUM_WT=128 -GNUM_STREAMS=64
SYN_PARAMS_order := -GNUM_WT=128 -GNUM_STREAMS=64 -GRING_ENTRIES=512
SYN_PARAMS_csr := -GNUM_STREAMS=64 -GRING_ENTRIES=512
SYN_PARAMS_line_buffer := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_fabric_if := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_conflict_cam := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_snoop := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_wr_tracker := -GNUM_WT=128 -GNUM_RT=128 -GNUM_STREAMS=64

# Release sources without the macro simulation model
SYN_SRCS := $(shell sed -n 's/^\(rtl\/tcb_[a-z0-9_]*\.v\)$$/\1/p' rtl/tcb_sources.f)

.PHONY: synth-units synth
.SECONDARY: $(SYN_UNITS:%=$(SYN_DIR)/tcb_%.v)

# Print the cell count and worst setup slack of every unit
synth-units: $(SYN_UNITS:%=$(SYN_DIR)/tcb_%.sta.log)
	@for u in $(SYN_UNITS); do \
	  printf 'synth-units: %-17s cells %7s  worst setup slack %8s ps\n' tcb_$$u \
	    "$$(sed -n 's/^cells //p' $(SYN_DIR)/tcb_$$u.sta.log)" \
	    "$$(sed -n 's/^worst slack max //p' $(SYN_DIR)/tcb_$$u.sta.log)"; \
	done

# Decompress a cell library into the build folder
$(SYN_DIR)/lib/%.lib:
	@mkdir -p $(@D)
	gzip -dcf $(wildcard $(PLATFORM_DIR)/lib/NLDM/$*.lib*) >$@

# Synthesize one unit
$(SYN_DIR)/tcb_%.v: syn/unit_timing.tcl $(SYN_SRCS) $(SYN_LIBS)
	@echo "synth-units: yosys tcb_$*"
	TMPDIR=/tmp SYN_TOP=tcb_$* SYN_OUT=$(SYN_DIR)/tcb_$* \
	  SYN_PARAMS="$(SYN_PARAMS_$*)" SYN_SRCS="$(SYN_SRCS)" \
	  SYN_LIBS="$(SYN_LIBS)" SYN_SEQ_LIB=$(SYN_SEQ_LIB) \
	  SYN_RAM_LIB=$(SYN_RAM_LIB) SYN_PERIOD_PS=$(SYN_PERIOD_PS) \
	  $(YOSYS) -q -l $(SYN_DIR)/tcb_$*.yosys.log -c syn/unit_timing.tcl

# Time one unit at the slow corner, failing when no slack comes out
$(SYN_DIR)/tcb_%.sta.log: $(SYN_DIR)/tcb_%.v syn/unit_timing.sdc
	@echo "synth-units: sta tcb_$*"
	@printf '%s\n' \
	  'foreach lib {$(SYN_LIBS) $(SYN_RAM_LIB)} { read_liberty $$lib }' \
	  'read_verilog $<' \
	  'link_design tcb_$*' \
	  'read_sdc syn/unit_timing.sdc' \
	  'puts "cells [llength [get_cells *]]"' \
	  'report_worst_slack -max -digits 1' \
	  'report_tns -digits 1' \
	  'report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 1' \
	  >$(SYN_DIR)/tcb_$*.sta.tcl
	$(STA) -no_init -no_splash -exit $(SYN_DIR)/tcb_$*.sta.tcl >$@.tmp 2>&1
	@grep -q '^worst slack' $@.tmp || (tail -20 $@.tmp; exit 1)
	@mv $@.tmp $@

# Synthesize the whole design at the release parameters. One elaboration is
# written out; each unit the top instantiates is then synthesized flat from it
# in its own Yosys process, SYN_JOBS at a time, and the top's own logic is
# synthesized with the units as black boxes. OpenSTA links the netlists.
SYN_TOP_DIR := $(SYN_DIR)/top
SYN_TOP_PARAMS := $(shell grep '^-G' rtl/tcb_release.f)
SYN_JOBS ?= 4
SYN_ENV = TMPDIR=/tmp SYN_LIBS="$(SYN_LIBS)" SYN_SEQ_LIB=$(SYN_SEQ_LIB) \
  SYN_RAM_LIB=$(SYN_RAM_LIB) SYN_PERIOD_PS=$(SYN_PERIOD_PS)

# Print cells per unit and the worst paths, failing on negative setup slack
synth: $(SYN_TOP_DIR)/tcb_iocb.sta.log
	@sed -n '/^instance/,/^cells/p' $<
	@awk '/^Startpoint/ { from = $$2 } /^Endpoint/ { to = $$2 } \
	  /slack \(/ { printf "synth: path %s -> %s slack %s ps\n", from, to, $$1 }' $<
	@echo "synth: estimate before placement at the ASAP7 slow corner, not sign-off"
	@awk '/^worst slack max/ { print "synth: worst setup slack " $$4 " ps"; \
	  if ($$4 < 0) bad = 1 } END { exit bad }' $<

# Elaborate once, and list the units as "module instance" lines
$(SYN_TOP_DIR)/elab.il: $(SYN_SRCS)
	@mkdir -p $(@D)
	@echo "synth: elaborate tcb_iocb"
	TMPDIR=/tmp $(YOSYS) -q -l $(SYN_TOP_DIR)/elab.log -p "\
	  read_liberty -lib $(SYN_RAM_LIB); \
	  read_slang --keep-hierarchy -I rtl $(SYN_TOP_PARAMS) --top tcb_iocb $(SYN_SRCS); \
	  hierarchy -check -top tcb_iocb; \
	  tee -q -o $(SYN_TOP_DIR)/modules.txt ls; \
	  write_rtlil $@"
	sed -n 's/^ *\(tcb_[a-z0-9_]*\$$tcb_iocb\.\([a-z0-9_]*\)\)$$/\1 \2/p' \
	  $(SYN_TOP_DIR)/modules.txt >$(SYN_TOP_DIR)/units.txt
	@test -s $(SYN_TOP_DIR)/units.txt

# Synthesize every unit flat, in parallel, then the top with the units as
# black boxes; any failed process fails the target
$(SYN_TOP_DIR)/netlists.done: $(SYN_TOP_DIR)/elab.il syn/unit_timing.tcl $(SYN_LIBS)
	@echo "synth: yosys, $$(wc -l <$(SYN_TOP_DIR)/units.txt) units, $(SYN_JOBS) at a time"
	@rm -f $@
	xargs -P $(SYN_JOBS) -L 1 sh -c '$(SYN_ENV) SYN_RTLIL=$< SYN_TOP="$$0" \
	  SYN_OUT=$(SYN_TOP_DIR)/$$1 $(YOSYS) -q -l $(SYN_TOP_DIR)/$$1.yosys.log \
	  -c syn/unit_timing.tcl || { echo "synth: $$1 failed"; exit 255; }' \
	  <$(SYN_TOP_DIR)/units.txt
	$(SYN_ENV) SYN_RTLIL=$< SYN_TOP=tcb_iocb SYN_OUT=$(SYN_TOP_DIR)/tcb_iocb \
	  SYN_BLACKBOX="$$(cut -d' ' -f1 $(SYN_TOP_DIR)/units.txt)" \
	  $(YOSYS) -q -l $(SYN_TOP_DIR)/tcb_iocb.yosys.log -c syn/unit_timing.tcl
	@touch $@

$(SYN_TOP_DIR)/tcb_iocb.sta.log: $(SYN_TOP_DIR)/netlists.done syn/top_timing.tcl syn/unit_timing.sdc
	@echo "synth: sta tcb_iocb"
	SYN_TOP=tcb_iocb SYN_STA_LIBS="$(SYN_LIBS) $(SYN_RAM_LIB)" \
	  SYN_NETLIST="$$(cut -d' ' -f2 $(SYN_TOP_DIR)/units.txt | sed 's|^|$(SYN_TOP_DIR)/|; s|$$|.v|') $(SYN_TOP_DIR)/tcb_iocb.v" \
	  $(STA) -no_init -no_splash -exit syn/top_timing.tcl >$@.tmp 2>&1
	@grep -q '^worst slack' $@.tmp || (tail -20 $@.tmp; exit 1)
	@mv $@.tmp $@
