# Unit and whole-design timing estimates

BUILD ?= build
YOSYS ?= yosys
STA ?= sta
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

SYN_DIR := $(BUILD)/syn
SYN_PERIOD_PS := 2220

# Slow-corner RVT cells and the register file macros
SYN_CELL_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
  OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
SYN_LIBS := $(SYN_CELL_LIBS:%=$(SYN_DIR)/lib/asap7sc7p5t_%.lib)
SYN_SEQ_LIB := $(filter %_SEQ_RVT_SS_nldm_220123.lib,$(SYN_LIBS))
SYN_RAM_LIBS := $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Build size: the release build unless SYN_SIZE names another file list
# (SYN_SIZE=layout for rtl/tcb_layout.f)
SYN_SIZE ?= release
SYN_FILE_LIST := rtl/tcb_$(SYN_SIZE).f
SYN_TOP_DIR := $(SYN_DIR)/$(SYN_SIZE)
SYN_TOP_PARAMS = $(shell grep '^-G' $(SYN_FILE_LIST))

# Units and the parameters they take, shown at their release values
SYN_UNITS := ingress order csr line_buffer fabric_if conflict_cam snoop wr_tracker
SYN_PARAMS_ingress := -GNUM_WT=128 -GNUM_RT=128 -GNUM_STREAMS=64
SYN_PARAMS_order := -GNUM_WT=128 -GNUM_STREAMS=64 -GRING_ENTRIES=512
SYN_PARAMS_csr := -GNUM_STREAMS=64 -GRING_ENTRIES=512
SYN_PARAMS_line_buffer := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_fabric_if := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_conflict_cam := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_snoop := -GNUM_WT=128 -GNUM_RT=128
SYN_PARAMS_wr_tracker := -GNUM_WT=128 -GNUM_RT=128 -GNUM_STREAMS=64

# Take each unit parameter at its value in the file list of SYN_SIZE
syn_unit_params = $(foreach param,$(SYN_PARAMS_$(1)),$(or \
  $(filter $(firstword $(subst =, ,$(param)))=%,$(SYN_TOP_PARAMS)),$(param)))

# Release sources without the macro simulation models
SYN_SRCS := $(shell sed -n 's/^\(rtl\/tcb_[a-z0-9_]*\.v\)$$/\1/p' rtl/tcb_sources.f)

# Unit port delays: the boundary table written by make budgets
SYN_UNIT_SDC := syn/unit_timing.sdc syn/unit_ports.tcl syn/port_boundaries.tcl

# Single units of one size (SYN_UNITS chooses which)
SYN_UNIT_DIR := $(SYN_TOP_DIR)/units

.PHONY: synth-units synth synth-area
.SECONDARY: $(SYN_UNITS:%=$(SYN_UNIT_DIR)/tcb_%.v)

# Print the cell and macro counts and worst setup slack of every unit
synth-units: $(SYN_UNITS:%=$(SYN_UNIT_DIR)/tcb_%.sta.log)
	@echo "synth-units: $(SYN_SIZE) build, parameters $(SYN_TOP_PARAMS)"
	@for u in $(SYN_UNITS); do \
	  printf 'synth-units: %-17s cells %7s  macros %3s  worst setup slack %8s ps\n' tcb_$$u \
	    "$$(sed -n 's/^cells //p' $(SYN_UNIT_DIR)/tcb_$$u.sta.log)" \
	    "$$(sed -n 's/^macros //p' $(SYN_UNIT_DIR)/tcb_$$u.sta.log)" \
	    "$$(sed -n 's/^worst slack max //p' $(SYN_UNIT_DIR)/tcb_$$u.sta.log)"; \
	done

# Decompress a cell library into the build folder
$(SYN_DIR)/lib/%.lib:
	@mkdir -p $(@D)
	gzip -dcf $(wildcard $(PLATFORM_DIR)/lib/NLDM/$*.lib*) >$@

# Synthesize one unit
$(SYN_UNIT_DIR)/tcb_%.v: syn/unit_timing.tcl $(SYN_SRCS) $(SYN_FILE_LIST) $(SYN_LIBS)
	@mkdir -p $(@D)
	@echo "synth-units: yosys tcb_$*, $(SYN_SIZE) build"
	TMPDIR=/tmp SYN_TOP=tcb_$* SYN_OUT=$(SYN_UNIT_DIR)/tcb_$* \
	  SYN_PARAMS="$(call syn_unit_params,$*)" SYN_SRCS="$(SYN_SRCS)" \
	  SYN_LIBS="$(SYN_LIBS)" SYN_SEQ_LIB=$(SYN_SEQ_LIB) \
	  SYN_RAM_LIBS="$(SYN_RAM_LIBS)" SYN_PERIOD_PS=$(SYN_PERIOD_PS) \
	  $(YOSYS) -q -l $(SYN_UNIT_DIR)/tcb_$*.yosys.log -c syn/unit_timing.tcl

# Time one unit at the slow corner, failing when no slack comes out
$(SYN_UNIT_DIR)/tcb_%.sta.log: $(SYN_UNIT_DIR)/tcb_%.v $(SYN_UNIT_SDC)
	@echo "synth-units: sta tcb_$*"
	@printf '%s\n' \
	  'foreach lib {$(SYN_LIBS) $(SYN_RAM_LIBS)} { read_liberty $$lib }' \
	  'read_verilog $<' \
	  'link_design tcb_$*' \
	  'read_sdc syn/unit_timing.sdc' \
	  'puts "cells [llength [get_cells *]]"' \
	  'puts "macros [llength [get_cells -filter {ref_name =~ fakeregfile*} *]]"' \
	  'report_worst_slack -max -digits 1' \
	  'report_tns -digits 1' \
	  'report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 1' \
	  >$(SYN_UNIT_DIR)/tcb_$*.sta.tcl
	UNIT_PORTS=syn/unit_ports.tcl $(STA) -no_init -no_splash -exit $(SYN_UNIT_DIR)/tcb_$*.sta.tcl >$@.tmp 2>&1
	@grep -q '^worst slack' $@.tmp || (tail -20 $@.tmp; exit 1)
	@mv $@.tmp $@

# Synthesize the whole design at the parameters of the file list of SYN_SIZE.
# One elaboration is written out; each unit the top instantiates is then
# synthesized flat from it in its own Yosys process, SYN_JOBS at a time, and
# the top's own logic is synthesized with the units as black boxes. OpenSTA
# links the netlists.
SYN_JOBS ?= 3
SYN_UNIT_TIMEOUT ?= 40m
SYN_STA_TIMEOUT ?= 20m

# Units that map longest start first
SYN_LONG_UNITS := wr_tracker rd_tracker ingress order conflict_cam qos_arb rd_return

# Run ABC with a plain terminal type and a short temporary path, because it
# has been seen to stop at start-up with TERM unset or dumb and a long TMPDIR
SYN_ENV = TERM=xterm TMPDIR=/tmp SYN_LIBS="$(SYN_LIBS)" SYN_SEQ_LIB=$(SYN_SEQ_LIB) \
  SYN_RAM_LIBS="$(SYN_RAM_LIBS)" SYN_PERIOD_PS=$(SYN_PERIOD_PS)

# Map units of the elaborated design with every sub-module kept, and print
# the cells of each sub-module (SYN_AREA_UNITS, at SYN_SIZE)
SYN_AREA_UNITS ?= qos_arb rd_return order

synth-area: $(SYN_TOP_DIR)/elab.il syn/unit_timing.tcl $(SYN_LIBS)
	@mkdir -p $(SYN_TOP_DIR)/area
	@set -e; for u in $(SYN_AREA_UNITS); do \
	  echo "synth-area: yosys tcb_$$u"; \
	  $(SYN_ENV) SYN_HIERARCHY=1 SYN_RTLIL=$< SYN_TOP="tcb_$$u\$$tcb_iocb.u_$$u" \
	    SYN_OUT=$(SYN_TOP_DIR)/area/u_$$u timeout $(SYN_UNIT_TIMEOUT) \
	    $(YOSYS) -q -l $(SYN_TOP_DIR)/area/u_$$u.yosys.log -c syn/unit_timing.tcl; \
	  awk '/^=== / { module = $$2 } /^ +[0-9]+ +cells$$/ && module != "design" { \
	    printf "synth-area: %-60s %9s cells\n", module, $$1 }' $(SYN_TOP_DIR)/area/u_$$u.stat; \
	done

# Print cells, run time and worst slack per unit, the ten worst paths and the
# port-to-port paths. Fail on negative setup slack, on a port-to-port path
# other than from reset, and on a missing or unparsed section.
synth: $(SYN_TOP_DIR)/tcb_iocb.sta.log
	@echo "synth: $(SYN_SIZE) build, parameters $(SYN_TOP_PARAMS)"
	@printf 'synth: %-20s %-20s %9s %7s %10s %8s\n' instance module cells macros slack_ps yosys_s
	@awk 'FNR == NR { secs[$$1] = $$2; next } \
	  /^unit / { printf "synth: %-20s %-20s %9s %7s %10s %8s\n", $$2, $$3, $$4, $$5, $$6, secs[$$2] }' \
	  $(SYN_TOP_DIR)/seconds.txt $<
	@sed -n 's/^\((top)\|cells \)/synth: &/p' $<
	@sed -n 's/^path /synth: path /p' $<
	@sed -n 's/^through /synth: port to port /p' $<
	@echo "synth: estimate before placement at the ASAP7 slow corner, not sign-off"
	@echo "synth: run started $$(cat $(SYN_TOP_DIR)/started.txt), $$(cat $(SYN_TOP_DIR)/minutes.txt) min" \
	  "from mapping to the end of timing"
	@awk -v units=$$(wc -l <$(SYN_TOP_DIR)/units.txt) ' \
	  /^== / { section[$$2] = 1 } \
	  /^unit / { n++; if ($$6 !~ /^-?[0-9]+\.[0-9]$$/) { print "synth: no slack for " $$2; bad = 1 } } \
	  /^paths / { paths = $$2 } \
	  /^port paths / { ports = $$3; port_seen = 1 } \
	  /^worst slack max / { slack = $$4; slack_seen = 1 } \
	  END { \
	    if (!section["units"] || !section["worst"] || !section["port"] || !section["timing"] || \
	        !section["end"]) { print "synth: a report section is missing"; bad = 1 } \
	    if (n != units) { print "synth: " n " of " units " units timed"; bad = 1 } \
	    if (paths < 1) { print "synth: no worst paths listed"; bad = 1 } \
	    if (!port_seen) { print "synth: port-to-port search not reported"; bad = 1 } \
	    else if (ports > 0) { print "synth: " ports " port-to-port paths"; bad = 1 } \
	    if (!slack_seen || slack !~ /^-?[0-9]+\.[0-9]$$/) { print "synth: no worst slack"; bad = 1 } \
	    else { print "synth: worst setup slack " slack " ps"; if (slack < 0) bad = 1 } \
	    exit bad }' $<

# Elaborate once, and list the units as "module instance" lines
$(SYN_TOP_DIR)/elab.il: $(SYN_SRCS) $(SYN_FILE_LIST)
	@mkdir -p $(@D)
	@echo "synth: elaborate tcb_iocb, $(SYN_SIZE) build"
	TMPDIR=/tmp $(YOSYS) -q -l $(SYN_TOP_DIR)/elab.log -p "\
	  $(foreach lib,$(SYN_RAM_LIBS),read_liberty -lib $(lib);) \
	  read_slang --keep-hierarchy -I rtl $(SYN_TOP_PARAMS) --top tcb_iocb $(SYN_SRCS); \
	  hierarchy -check -top tcb_iocb; \
	  tee -q -o $(SYN_TOP_DIR)/modules.txt ls; \
	  write_rtlil $@"
	sed -n 's/^ *\(tcb_[a-z0-9_]*\$$tcb_iocb\.\([a-z0-9_]*\)\)$$/\1 \2/p' \
	  $(SYN_TOP_DIR)/modules.txt >$(SYN_TOP_DIR)/units.all
	for u in $(SYN_LONG_UNITS); do grep " u_$$u$$" $(SYN_TOP_DIR)/units.all || true; done \
	  >$(SYN_TOP_DIR)/units.txt
	grep -v -F -x -f $(SYN_TOP_DIR)/units.txt $(SYN_TOP_DIR)/units.all >>$(SYN_TOP_DIR)/units.txt || true
	@test -s $(SYN_TOP_DIR)/units.txt

# Synthesize every unit flat, in parallel, then the top with the units as
# black boxes. A process that fails, runs past SYN_UNIT_TIMEOUT or leaves no
# netlist fails the target.
SYN_RUN_UNIT = start=$$(date +%s); \
  $(SYN_ENV) SYN_RTLIL=$< SYN_TOP="$$0" SYN_OUT=$(SYN_TOP_DIR)/$$1 \
  timeout $(SYN_UNIT_TIMEOUT) $(YOSYS) -q -l $(SYN_TOP_DIR)/$$1.yosys.log -c syn/unit_timing.tcl \
  && grep -q "^End of script" $(SYN_TOP_DIR)/$$1.yosys.log && test -s $(SYN_TOP_DIR)/$$1.v \
  || { echo "synth: $$1 failed or timed out, see $(SYN_TOP_DIR)/$$1.yosys.log"; exit 1; }; \
  echo "$$1 $$(( $$(date +%s) - start ))" >$(SYN_TOP_DIR)/$$1.seconds; \
  echo "synth: $$1 mapped in $$(cat $(SYN_TOP_DIR)/$$1.seconds | cut -d" " -f2) s"

$(SYN_TOP_DIR)/netlists.done: $(SYN_TOP_DIR)/elab.il syn/unit_timing.tcl $(SYN_LIBS)
	@echo "synth: yosys, $$(wc -l <$(SYN_TOP_DIR)/units.txt) units, $(SYN_JOBS) at a time"
	@rm -f $@ $(SYN_TOP_DIR)/*.seconds
	@date -u '+%Y-%m-%d %H:%M UTC' >$(SYN_TOP_DIR)/started.txt
	@date +%s >$(SYN_TOP_DIR)/started.epoch
	xargs -P $(SYN_JOBS) -L 1 sh -c '$(SYN_RUN_UNIT)' <$(SYN_TOP_DIR)/units.txt
	echo "tcb_iocb u_top" | SYN_BLACKBOX="$$(cut -d' ' -f1 $(SYN_TOP_DIR)/units.txt)" \
	  xargs -L 1 sh -c '$(SYN_RUN_UNIT)'
	@cat $(SYN_TOP_DIR)/*.seconds >$(SYN_TOP_DIR)/seconds.txt
	@test $$(wc -l <$(SYN_TOP_DIR)/seconds.txt) -eq $$(( $$(wc -l <$(SYN_TOP_DIR)/units.txt) + 1 ))
	@touch $@

$(SYN_TOP_DIR)/tcb_iocb.sta.log: $(SYN_TOP_DIR)/netlists.done syn/top_timing.tcl syn/top_timing.sdc
	@echo "synth: sta tcb_iocb"
	SYN_TOP=tcb_iocb SYN_STA_LIBS="$(SYN_LIBS) $(SYN_RAM_LIBS)" \
	  SYN_NETLIST="$$(cut -d' ' -f2 $(SYN_TOP_DIR)/units.txt | sed 's|^|$(SYN_TOP_DIR)/|; s|$$|.v|') $(SYN_TOP_DIR)/u_top.v" \
	  timeout $(SYN_STA_TIMEOUT) $(STA) -no_init -no_splash -exit syn/top_timing.tcl >$@.tmp 2>&1 \
	  || (tail -20 $@.tmp; echo "synth: OpenSTA failed or timed out"; exit 1)
	@grep -q '^== end' $@.tmp || (tail -20 $@.tmp; echo "synth: OpenSTA report incomplete"; exit 1)
	@echo $$(( ($$(date +%s) - $$(cat $(SYN_TOP_DIR)/started.epoch) + 59) / 60 )) \
	  >$(SYN_TOP_DIR)/minutes.txt
	@mv $@.tmp $@

# Write the boundary table of the unit port budgets: time every unit netlist
# of the layout synthesis alone for its paths from inputs to registers, from
# registers to outputs and from inputs to outputs, list the top-level links
# between unit ports, and set every boundary time so that the smallest slack
# per unit port is as large as it can be. Then check that every unit port on a
# bridge port or a timed path has a maximum delay in the table, and time every
# unit netlist of that synthesis alone with its budgets and fail on negative
# slack.
BUDGET_DIR := $(SYN_DIR)/layout
BUDGET_STA = SYN_STA_LIBS="$(SYN_LIBS) $(SYN_RAM_LIBS)" \
  SYN_NETLIST="$$(cut -d' ' -f2 $(BUDGET_DIR)/units.txt | sed 's|^|$(BUDGET_DIR)/|; s|$$|.v|') $(BUDGET_DIR)/u_top.v" \
  timeout $(SYN_STA_TIMEOUT) $(STA) -no_init -no_splash -exit
BUDGET_CAP ?= 200

# Check a boundary table (BUDGET_TABLE) against the whole design
BUDGET_TABLE ?= syn/port_boundaries.tcl
BUDGET_CHECK = SYN_BUDGETS=$(BUDGET_TABLE) $(BUDGET_STA) syn/port_check.tcl >$(BUDGET_DIR)/port_check.log 2>&1; \
  status=$$?; grep '^port check:' $(BUDGET_DIR)/port_check.log | head -40; \
  test $$status -eq 0 || { tail -5 $(BUDGET_DIR)/port_check.log; echo "budgets: port check failed"; exit 1; }

.PHONY: budgets budgets-check
budgets-check:
	@$(MAKE) --no-print-directory $(BUDGET_DIR)/netlists.done SYN_SIZE=layout
	@echo "budgets: check $(BUDGET_TABLE)"
	@$(BUDGET_CHECK)

budgets:
	@$(MAKE) --no-print-directory $(BUDGET_DIR)/netlists.done SYN_SIZE=layout
	@echo "budgets: paths of each unit alone"
	@SYN_STA_LIBS="$(SYN_LIBS) $(SYN_RAM_LIBS)" xargs -P $(SYN_JOBS) -L 1 sh -c \
	  'SYN_TOP="$$0" SYN_NETLIST=$(BUDGET_DIR)/$$1.v $(STA) -no_init -no_splash -exit syn/unit_feeds.tcl \
	    >$(BUDGET_DIR)/$$1.feed 2>&1 && grep -q "^feeds " $(BUDGET_DIR)/$$1.feed \
	    && SYN_TOP="$$0" SYN_NETLIST=$(BUDGET_DIR)/$$1.v $(STA) -no_init -no_splash -exit syn/unit_segments.tcl \
	    >$(BUDGET_DIR)/$$1.seg 2>&1 && grep -q "^segments: .* outputs" $(BUDGET_DIR)/$$1.seg \
	    || { tail -5 $(BUDGET_DIR)/$$1.feed $(BUDGET_DIR)/$$1.seg; echo "budgets: $$1 failed"; exit 1; }' \
	    <$(BUDGET_DIR)/units.txt
	@echo "budgets: top-level links of tcb_iocb, layout build"
	@$(BUDGET_STA) syn/unit_links.tcl >$(BUDGET_DIR)/links.txt 2>&1 \
	  && grep -q '^links: ' $(BUDGET_DIR)/links.txt || (tail -20 $(BUDGET_DIR)/links.txt; exit 1)
	python3 syn/port_maxmin.py --links $(BUDGET_DIR)/links.txt --segments $(BUDGET_DIR) \
	  --feeds $(BUDGET_DIR) --cap $(BUDGET_CAP) --out syn/port_boundaries.tcl \
	  --report $(BUDGET_DIR)/budgets.report
	@echo "budgets: check syn/port_boundaries.tcl"
	@$(BUDGET_CHECK)
	@set -e; while read module unit; do \
	  printf '%s\n' \
	    'foreach lib {$(SYN_LIBS) $(SYN_RAM_LIBS)} { read_liberty $$lib }' \
	    "read_verilog $(BUDGET_DIR)/$$unit.v" \
	    "link_design {$$module}" \
	    'read_sdc syn/unit_timing.sdc' \
	    'report_worst_slack -max -digits 1' \
	    'report_checks -path_delay max -group_path_count 5 -digits 1' \
	    >$(BUDGET_DIR)/$$unit.budget.tcl; \
	  UNIT_PORTS=syn/unit_ports.tcl $(STA) -no_init -no_splash -exit $(BUDGET_DIR)/$$unit.budget.tcl \
	    >$(BUDGET_DIR)/$$unit.budget.log 2>&1; \
	  slack=$$(sed -n 's/^worst slack max //p' $(BUDGET_DIR)/$$unit.budget.log); \
	  test -n "$$slack" && ! grep -q '^Error' $(BUDGET_DIR)/$$unit.budget.log \
	    || { tail -20 $(BUDGET_DIR)/$$unit.budget.log; exit 1; }; \
	  printf 'budgets: %-20s worst setup slack %8s ps\n' $$unit "$$slack"; \
	done <$(BUDGET_DIR)/units.txt
	@! grep -l '^worst slack max -' $(BUDGET_DIR)/*.budget.log
