# Hardened block of a unit layout

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Put the results where the parent's BLOCKS setting looks for them
export DESIGN_NICKNAME = $(PNR_UNIT)_$(DESIGN_NAME)

# Keep the block's power grid and routes on M5 and below, so that the parent's
# M6 straps connect to it and the parent routes over it on M6 and M7
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
