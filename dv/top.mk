# top-level harness: one binary per build configuration, every named test run by name

TOP_BUILD := $(BUILD)/top
TOP_CONFIGS := small full
TOP_PARAMS_small := -GNUM_SLICES=16 -GSETS=64
TOP_PARAMS_full := -GNUM_SLICES=16 -GSETS=1024
TOP_DEFS_small := -DIDL_TB_SLICES=16 -DIDL_TB_SETS=64
TOP_DEFS_full := -DIDL_TB_SLICES=16 -DIDL_TB_SETS=1024

TOP_RTL_F ?= rtl/idl_top.f
TOP_CHK_F ?= $(wildcard rtl/idl_top_chk.f)
TOP_TB_SV := dv/tb/idl_tb_ecc_inject.sv
TOP_CXX := $(abspath $(wildcard dv/tb/*.cpp dv/model/*.cpp))
TOP_DEPS := $(wildcard dv/tb/*.cpp dv/tb/*.h dv/tb/*.sv dv/model/*.cpp dv/model/*.h rtl/*.f rtl/*.sv rtl/*/*.sv)
# The C++ compile takes every core: the full-size build leads the longest chain of a CI run.
TOP_BUILD_JOBS ?= $(shell nproc)
TOP_SIM_FLAGS := --cc --exe --build -j $(TOP_BUILD_JOBS) --top-module idl_top -O2 --x-assign unique --x-initial unique --assert
TOP_KNOWN := dv/known_failures.txt
# wall-clock limit per test; the full-size throughput test runs 100,000 cycles while the other tests share the cores
TOP_TEST_TIMEOUT ?= 4800

.PHONY: top-build top-tests $(addprefix top-build-,$(TOP_CONFIGS)) $(addprefix top-tests-,$(TOP_CONFIGS))

top-build: $(foreach c,$(TOP_CONFIGS),$(TOP_BUILD)/$(c)/tb)

$(addprefix top-build-,$(TOP_CONFIGS)): top-build-%: $(TOP_BUILD)/%/tb
	@true

$(TOP_BUILD)/%/tb: $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)/$*
	$(CXX_SIM) $(TOP_SIM_FLAGS) -f $(TOP_RTL_F) $(addprefix -f ,$(TOP_CHK_F)) $(TOP_TB_SV) $(TOP_PARAMS_$*) \
	  -Mdir $(TOP_BUILD)/$* -o tb $(TOP_CXX) \
	  -CFLAGS "-O2 -I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath rtl/include) $(TOP_DEFS_$*)"

# Tests that need the full-size build run on it, the rest on the reduced one. A failing test listed in
# the known failures still runs and is reported, but does not fail the target. Each configuration
# starts its tests as soon as its own build is done, so the reduced tests run while the full-size
# build compiles.
TOP_JOBS ?= $(shell nproc)

# name prefixes of reduced-size tests that take minutes, started ahead of the rest
TOP_FIRST ?= ecc_lock_victim

top-tests: $(addprefix top-tests-,$(TOP_CONFIGS))

$(addprefix top-tests-,$(TOP_CONFIGS)): top-tests-%: $(TOP_BUILD)/%/tb
	@TOP_FIRST="$(TOP_FIRST)" dv/run_top_tests.sh $(TOP_BUILD) $(TOP_KNOWN) $(TOP_JOBS) $(TOP_TEST_TIMEOUT) $*
