# Write tracker entry

PNR_UNIT ?= wr_tracker
include $(dir $(lastword $(MAKEFILE_LIST)))../block.mk

export DESIGN_NAME = tcb_wr_entry
