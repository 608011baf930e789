# Unit layout on ASAP7

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
$(if $(PNR_UNIT),,$(error PNR_UNIT names no unit))

export PLATFORM = asap7
export DESIGN_NAME = tcb_$(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Sources and layout parameters
export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(shell sed -n 's/^\(rtl\/tcb_[a-z0-9_]*\.v\)$$/\1/p' $(PNR_ROOT)/rtl/tcb_sources.f))
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Z_]*\)=\([0-9]*\)$$/\1 \2/p' $(PNR_ROOT)/rtl/tcb_layout.f)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraint.sdc
export UNIT_PORTS = $(PNR_ROOT)/syn/unit_ports.tcl

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Register file macros of the line buffer and the fabric interface
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The line buffer has about 3,600 port bits, and at 40% its die edge is too
# short to place their buffers beside the pins
export CORE_UTILIZATION ?= $(if $(filter line_buffer,$(PNR_UNIT)),30,40)

# With PNR_BLOCK set, the block is laid out once from its own config in
# syn/pnr/<block>/ and placed as a macro at each of its instances. A block's
# config includes this file, so these settings apply only to the parent.
ifneq ($(PNR_BLOCK),)
ifeq ($(abspath $(DESIGN_CONFIG)),$(PNR_ROOT)/syn/pnr/config.mk)
BLOCKS = $(PNR_BLOCK)
PNR_BLOCK_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(PNR_BLOCK)/$(FLOW_VARIANT)

# Declare the block by its ports alone, from its routed netlist. Its Liberty
# cell has no parameters, and synthesis stops on an instance that sets
# parameters its module lacks. make pnr checks the instances' parameters
# against the block's before the block is laid out.
PNR_SOURCES := $(VERILOG_FILES)
export VERILOG_FILES = $(filter-out $(PNR_ROOT)/rtl/$(PNR_BLOCK).v,$(PNR_SOURCES)) \
  $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK)_ports.v
export SYNTH_SLANG_ARGS = -Wno-undefined-param-override

# Time each corner with the block's own model of that corner
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(filter-out $(PNR_BLOCK_RESULTS)/%,$(ADDITIONAL_LIBS)) \
  $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK)_WC.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out $(PNR_BLOCK_RESULTS)/%,$(ADDITIONAL_LIBS)) \
  $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK)_BC.lib

# Leave room outside the core for the power ring of the macro grid
export CORE_MARGIN = 2

# Place the clock buffers that land over a block
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/cts_blocks.tcl
endif
endif
