# Top-level testbench: Verilated tcb_iocb with the C++ harness in dv/tb

TB_DIR := dv/tb
TB_COMMON := $(filter-out $(TB_DIR)/dut_verilated.cpp $(TB_DIR)/model_bridge.cpp,$(wildcard $(TB_DIR)/*.cpp))
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) include/tcb_regs.h rtl/tcb_defines.vh
# Sources with the macro models of the release and layout sizes
TB_LIST := $(wildcard rtl/tcb_release.f rtl/tcb_layout.f rtl/tcb_sources.f)
TB_RTL := $(if $(TB_LIST),$(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(TB_LIST)),$(sort $(wildcard rtl/tcb_*.v rtl/sim/*.v)))
TB_RTL_OPTS := $(if $(TB_LIST),$(shell sed -n 's/^\(+[a-z]*+.*\)$$/\1/p' $(TB_LIST)))
# Leave out the invariant checkers of the proofs. They scan every pair of
# trackers and every ring position each cycle, which made the top-level runs
# about five times slower, so they run in the ordering engine and write
# tracker unit testbenches and in the proofs instead.
TB_CHECKERS := $(filter-out %_inv_chk.sv,$(sort $(wildcard rtl/checkers/*.sv)))
TB_OUT := $(BUILD)/tb

# Tests of the list, and those that replay model counterexamples
TOP_TESTS := $(shell sed -e 's/\#.*//' dv/tests/top_tests.txt | awk 'NF {print $$1}')
TOP_TESTS_MODEL := $(filter model_% pipe_%,$(TOP_TESTS))

# Bound the alias queries of gcc's value numbering. At its default of 1,000 its
# walks over the stores of the long model functions took about 60% of the -O1
# compile of the larger model files.
TB_VFLAGS := --cc --exe --build --assert -Wno-fatal -Irtl -j $(JOBS) --output-groups 0 -O2 \
  --x-assign unique --x-initial unique --top-module tcb_iocb \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
  -CFLAGS --param=sccvn-max-alias-queries-per-access=100 \
  -CFLAGS -I$(abspath include) -CFLAGS -I$(abspath $(TB_DIR))
TB_CSOURCES := $(abspath $(TB_COMMON) $(TB_DIR)/dut_verilated.cpp)

# A coverage build (COVERAGE=1) gets its own binary, so it is never mixed up with a plain one
TB_KIND := $(if $(filter 1,$(COVERAGE)),cov,release)
TB_TOP := Vtb_top$(if $(filter 1,$(COVERAGE)),_cov)

.PHONY: top-build top-build-small top-build-trace top-test top-selftest

# Let ccache take the headers from the compiler's dependency files instead of
# running the preprocessor on every compile. A miss then costs no extra pass over
# the generated sources, and the precompiled header is still hashed.
$(TB_OUT)/$(TB_TOP) $(TB_OUT)/Vtb_top_32 $(TB_OUT)/Vtb_top_trace: export CCACHE_DEPEND = 1

# Release size, the binary the test runner uses
top-build: $(TB_OUT)/$(TB_TOP)

$(TB_OUT)/$(TB_TOP): $(TB_COMMON) $(TB_DIR)/dut_verilated.cpp $(TB_HEADERS) $(TB_RTL) $(TB_CHECKERS)
	@mkdir -p $(TB_OUT)
	@echo "top-build: verilator, $(words $(TB_RTL)) RTL files, $(words $(TB_CHECKERS)) checkers$(if $(TB_COV_VFLAGS), with coverage)"
	@$(VERILATOR) $(TB_VFLAGS) $(TB_COV_VFLAGS) --Mdir $(TB_OUT)/obj_$(TB_KIND) -o $(TB_TOP) $(TB_RTL_OPTS) $(TB_RTL) $(TB_CHECKERS) $(TB_CSOURCES) \
	  >$(TB_OUT)/build_$(TB_KIND).log 2>&1 || (tail -40 $(TB_OUT)/build_$(TB_KIND).log; exit 1)
	@cp $(TB_OUT)/obj_$(TB_KIND)/$(TB_TOP) $@

# 32 write and 32 read trackers, for directed tests with +tb_size=32
top-build-small: $(TB_OUT)/Vtb_top_32

$(TB_OUT)/Vtb_top_32: $(TB_COMMON) $(TB_DIR)/dut_verilated.cpp $(TB_HEADERS) $(TB_RTL) $(TB_CHECKERS)
	@mkdir -p $(TB_OUT)
	@$(VERILATOR) $(TB_VFLAGS) -GNUM_WT=32 -GNUM_RT=32 -CFLAGS -DTB_NUM_WT=32 -CFLAGS -DTB_NUM_RT=32 \
	  --Mdir $(TB_OUT)/obj_32 -o Vtb_top_32 $(TB_RTL_OPTS) $(TB_RTL) $(TB_CHECKERS) $(TB_CSOURCES) \
	  >$(TB_OUT)/build_32.log 2>&1 || (tail -40 $(TB_OUT)/build_32.log; exit 1)
	@cp $(TB_OUT)/obj_32/Vtb_top_32 $@

# Release size with FST waveforms, written with +trace=<file.fst>
top-build-trace: $(TB_OUT)/Vtb_top_trace

$(TB_OUT)/Vtb_top_trace: $(TB_COMMON) $(TB_DIR)/dut_verilated.cpp $(TB_HEADERS) $(TB_RTL) $(TB_CHECKERS)
	@mkdir -p $(TB_OUT)
	@$(VERILATOR) $(TB_VFLAGS) --trace-fst -CFLAGS -DTB_TRACE \
	  --Mdir $(TB_OUT)/obj_trace -o Vtb_top_trace $(TB_RTL_OPTS) $(TB_RTL) $(TB_CHECKERS) $(TB_CSOURCES) \
	  >$(TB_OUT)/build_trace.log 2>&1 || (tail -40 $(TB_OUT)/build_trace.log; exit 1)
	@cp $(TB_OUT)/obj_trace/Vtb_top_trace $@

# Every test of the list
top-test: top-build
	python3 dv/run_tests.py --build $(BUILD) --only top_

# The harness against its own behavioral bridge, with and without faults
$(TB_OUT)/tb_model: $(TB_COMMON) $(TB_DIR)/model_bridge.cpp $(TB_HEADERS)
	@mkdir -p $(TB_OUT)
	$(CXX) -O1 -g -std=c++17 -DTB_BEHAVIORAL_BRIDGE -I$(TB_DIR) -Iinclude -o $@ $(TB_COMMON) $(TB_DIR)/model_bridge.cpp

top-selftest: $(TB_OUT)/tb_model
	@sh $(TB_DIR)/run_selftest.sh $(TB_OUT) $(TB_DIR)/selftest.txt
