# tool commands, included by the top Makefile
# The rest of the build names only these variables, so a change of tools stays in this folder.

# simulator: SystemVerilog testbenches, compile and run in one step, exit 1 on $error or a failed assertion
SV_SIM ?= poppy sim
SV_SIM_SEED = --seed
SV_SIM_TOP = --top

# simulator: the same command line, compiled and elaborated but not run
SV_SIM_BUILD_ONLY ?= poppy sim --lint-only

# simulator: C++ harness build, Verilator-compatible options
CXX_SIM ?= poppy verilate

# synthesis lint of the whole design, in two passes; any warning that is not waived fails it.
# The first pass refuses latches, combinational loops, undriven and multiply driven nets, also in logic
# that no output reads (portable), with the clock gate wrapper as a black box. The second builds the
# wrapper, whose latch the first would refuse, and so sees the clock behind it.
#
# Waived in the first pass: SV-258 in the Q-channel controller. The box hides the wrapper's latch, so the
# lint takes the gate enable (the slice's powered, from the stopped flag) as reaching the slice clock
# at once and calls it a race with the registers of the same edge. The latch holds the enable while the
# clock is high, so a change at one edge gates the next edge and nothing races. The second pass, which
# builds the latch, must report no warning at all, so a real race anywhere still fails.
ELAB_TOOL ?= gatesyn
ELAB_WAIVED := '\[SV-258\] rtl/reconfig/idl_qch_ctrl\.sv:'
ELAB = mkdir -p $(BUILD) && set -o pipefail && \
  $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches --portable --blackbox idl_clock_gate -f $(2) 2>&1 \
    | tee $(BUILD)/elab_boxed.log && \
  $(ELAB_TOOL) lint --top $(1) --rules chip --portable -f $(2) 2>&1 | tee $(BUILD)/elab_built.log && \
  { ! grep '^Warning' $(BUILD)/elab_boxed.log | grep -v $(ELAB_WAIVED) && ! grep '^Warning' $(BUILD)/elab_built.log; } \
  || { echo "elab: the synthesis lint failed or gave a warning that is not waived"; exit 1; }

# simulator: start every flop of a module and its children from a random value of the given seed
SV_SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# synthesis of one block of the design with the settings of syn/synth.mk: folder, top, units kept
# inside it, units left as black boxes, and parameters of the top (NAME=VALUE, full size if none).
# SYNTH_CUT names endpoints left untimed in this run only (see syn/synth.mk).
# The log goes to synth.log in the folder, the summary by unit to summary.txt.
SYNTH_TOOL ?= gatesyn
SYNTH_RUN = $(SYNTH_TOOL) tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(SYNTH_FILES) $(SYNTH_THREADS) \
  "$(3)" "$(4)" "$(SYNTH_CELL_LIBS)" "$(SYNTH_MACRO_LIBS)" "$(SYNTH_LEFS)" "$(5)" "$(SYNTH_CUT)" \
  >$(1)/synth.log 2>&1 || { tail -n 20 $(1)/synth.log; exit 1; }
SYNTH_REPORT = python3 tools/synth_report.py $(if $(4),--size="$(4)") $(1)/synth.log $(1)/summary.txt $(2) $(3)

# layout: the OpenROAD flow scripts with laypnr as their OpenROAD executable. The flow's own variables,
# from the layout config, drive gatesyn --orfs, whose netlist and SDC stand in for the flow's synthesis.
# The flow runs its stages one at a time: under an outer -j it starts floorplan beside the synthesis
# stage and stops on a missing floorplan SDC.
# Words: block, work folder. The flow's results, reports and logs go below the work folder.
PNR_EXE ?= $(shell command -v laypnr)
PNR_SYNTH_TOOL ?= gatesyn
PNR_EQUIV_TOOL ?= eqcheck
PNR_CORES ?= 2
PNR_EQUIV_WALL ?= 3600
PNR_FLOW = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  BLOCK=$(1) WORK_HOME=$(abspath $(2)) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE)
pnr_vars = . $(abspath $(2))/objects/asap7/$(1)/base/vars.sh
pnr_results = $(abspath $(2))/results/asap7/$(1)/base

# synthesis, with the stages that guide the equivalence check
PNR_SYNTH = $(call PNR_FLOW,$(1),$(2)) vars >/dev/null && ( $(pnr_vars) && \
  mkdir -p "$$RESULTS_DIR" "$$REPORTS_DIR" "$$LOG_DIR" $(abspath $(2))/equiv/in && \
  export PNR_TOOL=laypnr SYNTH_GATESYN_STAGES=$(abspath $(2))/equiv/in/stages && \
  $(PNR_SYNTH_TOOL) --orfs >"$$LOG_DIR/1_2_yosys.log" 2>&1 && \
  cp "$$SDC_FILE" "$$RESULTS_DIR/1_2_yosys.sdc" ) || \
  { tail -n 20 $(abspath $(2))/logs/asap7/$(1)/base/1_2_yosys.log; exit 1; }

# the reference that the equivalence check proves the routed netlist against
PNR_REFERENCE = ( $(pnr_vars) && \
  $(PNR_SYNTH_TOOL) --orfs -ref $(abspath $(2))/equiv/in/reference.v >"$$LOG_DIR/reference.log" 2>&1 ) || \
  { tail -n 20 $(abspath $(2))/logs/asap7/$(1)/base/reference.log; exit 1; }

# simulation models without delays of the block's slow-corner cells, into the file named third; the RAM
# macros get none, and take the project's own models
GL_MODELS = ( $(pnr_vars) && \
  $(PNR_SYNTH_TOOL) models $$(for lib in $$LIB_FILES; do echo --lib $$lib; done) -o $(abspath $(3)) \
  >$(abspath $(3)).log 2>&1 ) || { cat $(abspath $(3)).log; exit 1; }

# floorplan to the final report, on the netlist above
PNR_RUN = $(call PNR_FLOW,$(1),$(2)) -o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc \
  >$(abspath $(2))/flow.log 2>&1 || { tail -n 30 $(abspath $(2))/flow.log; exit 1; }

# eqcheck of the routed netlist against the reference, at every register; it refuses inputs in its own
# folder and paths through links, so it runs in equiv/ with copies in equiv/in/. Exit 0 alone passes.
PNR_EQUIV = ( $(pnr_vars) && cd $(abspath $(2))/equiv && cp $(pnr_results)/6_final.v in/final.v && \
  { echo "input_paths:"; \
    echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
    echo "  - ['in/final.v', 'in/reference.v.boxes']"; \
    echo "verilog_design1_top: '$$DESIGN_NAME'"; \
    echo "verilog_design2_top: '$$DESIGN_NAME'"; \
    echo "liberty_files: [$$(echo $$LIB_FILES | sed "s/\([^ ]*\)/'\1'/g; s/ /, /g")]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "hints: ['in/stages']"; \
    echo "threads: $(PNR_CORES)"; \
    echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
    echo "report_json: 'report.json'"; } >job.yaml && \
  $(PNR_EQUIV_TOOL) --config job.yaml >equiv.log 2>&1; rc=$$?; echo "exit $$rc" >>equiv.log; \
  tail -n 5 equiv.log; exit $$rc )
