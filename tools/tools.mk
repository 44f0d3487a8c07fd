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

# synthesis lint of the whole design: refuses latches, combinational loops, undriven and multiply driven
# nets, also in logic that no output reads (portable); the clock gate wrapper stays a black box
ELAB_TOOL ?= gatesyn
ELAB = $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches --portable --blackbox idl_clock_gate -f $(2)

# synthesis of the full-size design with the settings of syn/synth.mk; the log goes to
# $(SYNTH_DIR)/synth.log and the summary by unit to $(SYNTH_DIR)/summary.txt
SYNTH_TOOL ?= gatesyn
SYNTH_CMD = $(SYNTH_TOOL) tools/synth.tcl $(SYNTH_DIR) $(TOP) $(SYNTH_SDC) $(SYNTH_FILES) $(SYNTH_THREADS) \
  "$(SYNTH_UNITS)" "$(SYNTH_CELL_LIBS)" "$(SYNTH_MACRO_LIBS)" "$(SYNTH_LEFS)"
SYNTH_REPORT = python3 tools/synth_report.py $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/summary.txt $(TOP) $(SYNTH_UNITS)
