# Stream context of the ordering engine

PNR_UNIT ?= order
include $(dir $(lastword $(MAKEFILE_LIST)))../block.mk

export DESIGN_NAME = tcb_order_stream

# Give the block the reset ring size that tcb_order gives every stream: the
# log2 of its share of the pool, at most 3
export VERILOG_TOP_PARAMS += RESET_SIZE_LOG2 $(shell awk -F= \
  '/^-GNUM_STREAMS=/ { n = $$2 } /^-GRING_ENTRIES=/ { r = $$2 } \
  END { s = (r >= n) ? int(r / n) : 1; l = 0; while (2 ^ (l + 1) <= s) l++; print (l < 3) ? l : 3 }' \
  $(PNR_ROOT)/rtl/tcb_layout.f)
