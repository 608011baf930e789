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

# Time the reset once placement has buffered it
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/reset_timed.tcl
