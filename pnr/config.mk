export PLATFORM = asap7

# BLOCK names the unit, idl_ left off, which is placed alone at the sizes set below
export DESIGN_NAME = idl_$(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)

PNR_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_HOME := $(abspath $(PNR_HOME)/..)

export VERILOG_FILES = $(addprefix $(PROJECT_HOME)/,$(shell grep -v '^\s*\(\#\|//\|$$\)' $(PROJECT_HOME)/rtl/idl_top.f))
export VERILOG_DEFINES = -DIDL_RAM_MACROS
export SDC_FILE = $(PNR_HOME)/idl.sdc

# arrays outside the RAM wrappers are built from registers whatever their size
export SYNTH_MEMORY_MAX_BITS = 100000000

# reduced sizes
ifeq ($(BLOCK),reconfig)
export VERILOG_TOP_PARAMS = NUM_SLICES 4
endif
ifeq ($(BLOCK),bucket_map)
export VERILOG_TOP_PARAMS = NUM_SLICES 4
endif
ifeq ($(BLOCK),xbar_rsp)
export VERILOG_TOP_PARAMS = NUM_SLICES 2
endif
ifeq ($(BLOCK),xbar_req)
export VERILOG_TOP_PARAMS = NUM_SLICES 2
endif
ifeq ($(BLOCK),mem_port)
export VERILOG_TOP_PARAMS = NUM_SLICES 2
endif
ifeq ($(BLOCK),slice)
export VERILOG_TOP_PARAMS = SETS 4
endif
# the whole design at its smallest, for the gate-level tests only
ifeq ($(BLOCK),top)
export VERILOG_TOP_PARAMS = NUM_SLICES 2 SETS 4
endif

# 32 trackers per memory port instead of 256, as the port's size follows its tracker search
ifneq ($(filter mem_port top,$(BLOCK)),)
export VERILOG_DEFINES += -DIDL_MEM_TRACKERS=32
endif

# the RAM macros that the block holds
ifeq ($(BLOCK),ingress)
MACROS = fakeregfile_64x64
endif
ifeq ($(BLOCK),hold_queue)
MACROS = fakeregfile_32x46
endif
ifeq ($(BLOCK),xbar_req)
MACROS = fakeregfile_32x46
endif
ifeq ($(BLOCK),mem_port)
MACROS = fakeregfile_32x46
endif
ifeq ($(BLOCK),top)
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
endif
ifeq ($(BLOCK),slice)
MACROS = fakeram7_256x256 fakeregfile_64x64 fakeregfile_32x46
endif
ifneq ($(MACROS),)
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair of the slice aims past zero, because its detailed routing took 43 ps of setup slack that
# global routing had left.
ifeq ($(BLOCK),slice)
export SETUP_SLACK_MARGIN = 50
export HOLD_SLACK_MARGIN = 10
endif
# The memory port's routing left fast-corner hold 0.23 ps short of what repair after the clock tree
# had met, so its hold repair also aims past zero.
ifeq ($(BLOCK),mem_port)
export HOLD_SLACK_MARGIN = 10
endif

# setup and hold are repaired after the clock tree in pnr/io_timing.tcl, once the port delays follow
# the tree
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_HOME)/io_timing.tcl

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# wide blocks: every track may take a pin
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# the reset is timed from the clock tree on, and the final report adds slack by corner and routed nets
export PRE_CTS_TCL = $(PNR_HOME)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/final_checks.tcl
