# synthesis settings: ASAP7 at the slow corner with the SRAM macros as black boxes, units kept apart

SYNTH_DIR ?= $(BUILD)/synth
SYNTH_SDC := syn/idl.sdc
SYNTH_FILES := rtl/idl_top.f
SYNTH_THREADS ?= 2

# Endpoints to leave untimed in one run, as pin or port names of the netlist. Where one path is out of
# reach, synthesis relaxes the whole clock and the paths behind it show late too; a second run with that
# path's endpoint cut shows which of them fail on their own. The product constraints never hold a cut.
SYNTH_CUT ?=
SYNTH_CUT_SUFFIX := $(if $(strip $(SYNTH_CUT)),_cut)

# full-size units; the top with these as black boxes holds the Q-channel controllers and the glue
SYNTH_UNITS := idl_ingress idl_bucket_map idl_xbar_req idl_xbar_rsp idl_slice idl_mem_port idl_regs

ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF := $(FLOW_HOME)/platforms/asap7/lef
SYNTH_CELL_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# the macros that the RAM wrappers choose from
SYNTH_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LEFS := $(ASAP7_LEF)/asap7_tech_1x_201209.lef $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(ASAP7_LEF)/,$(addsuffix .lef,$(SYNTH_MACROS)))

# the top with every unit but the slices kept, so that the paths between those units are timed whole;
# each slice is a black box, whose pins the synthesis times by its default guess
SYNTH_JOINED_UNITS := $(filter-out idl_slice,$(SYNTH_UNITS))

.PHONY: synth-joined
synth-joined: synth-check-flow
	@mkdir -p $(SYNTH_DIR)/joined$(SYNTH_CUT_SUFFIX)
	$(call SYNTH_RUN,$(SYNTH_DIR)/joined$(SYNTH_CUT_SUFFIX),$(TOP),$(SYNTH_JOINED_UNITS),idl_slice)
	$(call SYNTH_REPORT,$(SYNTH_DIR)/joined$(SYNTH_CUT_SUFFIX),$(TOP),$(SYNTH_JOINED_UNITS))

# the whole design with two full-size slices and every unit kept, so that the paths between the
# slices and their neighbours are timed whole, with crossbars and memory port sized for two slices
.PHONY: synth-two-slices
synth-two-slices: synth-check-flow
	@mkdir -p $(SYNTH_DIR)/two_slices$(SYNTH_CUT_SUFFIX)
	$(call SYNTH_RUN,$(SYNTH_DIR)/two_slices$(SYNTH_CUT_SUFFIX),$(TOP),$(SYNTH_UNITS),,NUM_SLICES=2)
	$(call SYNTH_REPORT,$(SYNTH_DIR)/two_slices$(SYNTH_CUT_SUFFIX),$(TOP),$(SYNTH_UNITS),two slices of full size)
