# gate-level tests of the synthesized netlist of the whole design at two slices of four sets and 32
# trackers per memory port (the layout config's block top), with the cells' own models and the RAM
# macros' models of the project

GL_DIR := $(BUILD)/gl
GL_NETLIST := $(GL_DIR)/results/asap7/top/base/1_2_yosys.v
GL_CELLS := $(GL_DIR)/cells.v
GL_TB := $(GL_DIR)/harness/tb
GL_TEST ?= smoke
GL_DEFS := -DIDL_TB_SLICES=2 -DIDL_TB_SETS=4
GL_BUILD_JOBS ?= 2

# the cell models read the clock gate's latch as a latch, which the harness build would otherwise refuse
GL_SIM_FLAGS := --cc --exe --build -j $(GL_BUILD_JOBS) --top-module idl_top -O2 --x-assign unique \
  --x-initial unique --assert -Wno-fatal

.PHONY: gl-test x-reset gl-netlist

gl-netlist: $(GL_NETLIST) $(GL_CELLS)

$(GL_NETLIST): $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv) pnr/config.mk pnr/idl.sdc
	rm -rf $(GL_DIR)/results $(GL_DIR)/logs $(GL_DIR)/reports $(GL_DIR)/objects
	$(call PNR_SYNTH,top,$(GL_DIR))

$(GL_CELLS): $(GL_NETLIST)
	$(call GL_MODELS,top,$(GL_DIR),$@)

# one top-level test of the C++ harness, checked against the reference model
$(GL_TB): $(GL_NETLIST) $(GL_CELLS) $(wildcard dv/tb/*.cpp dv/tb/*.h dv/model/*.cpp dv/model/*.h) dv/gl/idl_gl_no_inject.sv
	@mkdir -p $(dir $@)
	$(CXX_SIM) $(GL_SIM_FLAGS) -f rtl/ram_macros.f $(GL_CELLS) $(GL_NETLIST) dv/gl/idl_gl_no_inject.sv \
	  -Mdir $(dir $@) -o tb $(TOP_CXX) \
	  -CFLAGS "-O2 -I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath rtl/include) $(GL_DEFS)"

gl-test: $(GL_TB)
	$(GL_TB) $(GL_TEST)

# every register starts unknown; the control outputs must be known once reset has been seen
x-reset: $(GL_NETLIST) $(GL_CELLS)
	$(SV_SIM) rtl/idl_pkg.sv -f rtl/ram_macros.f $(GL_CELLS) $(GL_NETLIST) dv/gl/idl_gl_x_reset_tb.sv \
	  $(SV_SIM_TOP) idl_gl_x_reset_tb $(SV_SIM_SEED) 1
